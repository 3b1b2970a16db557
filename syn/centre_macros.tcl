# =============================================================================
# centre_macros.tcl : SRAM macros stacked at the core centre
# =============================================================================

# Macros at the core edge leave the block pins behind them with no way in
# below Metal5, so the macros are stacked at the centre instead. The lower
# half face their pins down and the upper half up, towards the cells.

set gap 20.0

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]

# Stack height
set total [expr {-$gap}]
foreach entry $macros {
  set master [[lindex $entry 1] getMaster]
  set total [expr {$total + [$master getHeight] / double($dbu) + $gap}]
}
set y [expr {($core_ly + $core_uy - $total) / 2}]
if {$y < $core_ly + 100.0} {
  utl::error FLW 4 "macro stack of $total um leaves less than 100 um above and below"
}

# Lower half pins down, upper half pins up
set index 0
foreach entry $macros {
  lassign $entry name inst
  set master [$inst getMaster]
  set width [expr {[$master getWidth] / double($dbu)}]
  set x [expr {($core_lx + $core_ux - $width) / 2}]
  if {2 * $index < [llength $macros]} {
    set orient R0
  } else {
    set orient MX
  }
  place_macro -macro_name $name -location [list $x $y] -orientation $orient
  set y [expr {$y + [$master getHeight] / double($dbu) + $gap}]
  incr index
}
