# =============================================================================
# edge_macros.tcl : SRAM macros side by side along the core bottom
# =============================================================================

# A block with thousands of port nets and macros at its centre routes those
# nets over the macros, where only Metal5 is free. The macros are therefore
# set in one row along the bottom of the core, pins up (MX), and
# pins_off_bottom.tcl keeps the block pins off the edge behind them.
#
# The Metal1 rails of the rows between two macros reach the grid only
# through the TopMetal1 stripes over that gap, because the macros cut them
# off from the core ring. The stripes of each net repeat every 75.6 um
# (pdn.tcl), so a gap under that may hold a stripe of one net only and leave
# the rails of the other unconnected (PSM-0069). At 84 um the rows beside
# the 2 um halos hold a stripe of each net wherever the gap falls.

set gap  84.0
set edge 10.0

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]

# Row width
set total [expr {-$gap}]
foreach entry $macros {
  set master [[lindex $entry 1] getMaster]
  set total [expr {$total + [$master getWidth] / double($dbu) + $gap}]
}
set x [expr {($core_lx + $core_ux - $total) / 2}]
if {$x < $core_lx + 20.0} {
  utl::error FLW 5 "macro row of $total um does not fit the core width"
}

foreach entry $macros {
  lassign $entry name inst
  set master [$inst getMaster]
  place_macro -macro_name $name -location [list $x [expr {$core_ly + $edge}]] -orientation MX
  set x [expr {$x + [$master getWidth] / double($dbu) + $gap}]
}
