# =============================================================================
# hist_macros.tcl : SRAM macro placement of the hist block
# =============================================================================

# The macro pins all sit on one long edge. Each bank is one column, its
# first row at the bottom edge with the pins up and its second row at the
# top edge with the pins down, so that every pin faces the one channel
# between the rows and the two rows of a bank share their nets across it.

set edge 40.0

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

# Macros by bank and row
set banks {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {^(.*)/g_row\\\[([0-9]+)\\\]} $name -> bank row]} {
    utl::error FLW 1 "macro $name has no bank row in its name"
  }
  if {$row > 1} {
    utl::error FLW 3 "macro $name is in a third row, which has no place"
  }
  dict lappend banks $bank [list $row $inst]
}

set columns [llength [dict keys $banks]]
set master [[lindex [lindex [dict get $banks [lindex [dict keys $banks] 0]] 0] 1] getMaster]
set width [expr {[$master getWidth] / double($dbu)}]
set height [expr {[$master getHeight] / double($dbu)}]
set gap [expr {($core_ux - $core_lx - 2 * $edge - $columns * $width) / max($columns - 1, 1)}]
if {$gap < 2 * $edge || $core_uy - $core_ly < 2 * (2 * $edge + $height)} {
  utl::error FLW 2 "core of [expr {$core_ux - $core_lx}] by [expr {$core_uy - $core_ly}] um is too small for $columns macro columns"
}

# Bottom row pins up, top row pins down
set column 0
foreach bank [lsort [dict keys $banks]] {
  set x [expr {$core_lx + $edge + $column * ($width + $gap)}]
  foreach entry [dict get $banks $bank] {
    lassign $entry row inst
    if {$row == 0} {
      place_macro -macro_name [$inst getName] -location [list $x [expr {$core_ly + $edge}]] \
        -orientation MX
    } else {
      place_macro -macro_name [$inst getName] -location [list $x [expr {$core_uy - $edge - $height}]] \
        -orientation R0
    }
  }
  incr column
}
