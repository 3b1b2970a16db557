# =============================================================================
# sta.tcl : slack summary and worst paths at every corner
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

# STA_STAGE is synth (default) or layout
if { [info exists ::env(STA_STAGE)] && $::env(STA_STAGE) != "" } {
  set stage $::env(STA_STAGE)
} else {
  set stage synth
}

if { $stage == "synth" } {
  load_design 1_synth.odb 1_synth.sdc

  # i_rst_n reaches every control flop with no buffer tree until placement,
  # so its paths are cut here and timed in the layout run instead.
  set_false_path -from [get_ports i_rst_n]
} elseif { $stage == "layout" } {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  error "sta: unknown STA_STAGE $stage"
}

# -----------------------------------------------------------------------------
# Path listing
# -----------------------------------------------------------------------------

set endpoint_count_max 1000000
set path_count_shown   200
set path_count_max     20000
set detail_count       10

# Unit of a pin is its instance below u_core, else u_core, u_apb, top or port
proc unit_of { name } {
  set parts [split $name "/"]
  set depth [llength $parts]
  if { $depth == 1 } {
    return "port"
  }
  if { $depth == 2 } {
    return "top"
  }
  if { [lindex $parts 0] == "u_core" && $depth > 3 } {
    return "u_core/[lindex $parts 1]"
  }
  return [lindex $parts 0]
}

# Worst path to every endpoint, one pass per check
proc write_checks { channel scene delay } {
  set paths [find_timing_paths -path_delay $delay -scenes $scene -sort_by_slack \
    -group_path_count $::endpoint_count_max -endpoint_path_count 1]
  set failing 0
  set listed 0
  set units [dict create]
  foreach path $paths {
    set slack [get_property $path slack]
    set start [get_full_name [get_property $path startpoint]]
    set end   [get_full_name [get_property $path endpoint]]
    if { $slack < 0 } {
      incr failing
    }
    if { $listed < $::path_count_shown || ($slack < 0 && $listed < $::path_count_max) } {
      lappend listing [format "path %s %.3f %s %s" $delay $slack $start $end]
      incr listed
    }
    set unit [unit_of $end]
    if { ![dict exists $units $unit] } {
      dict set units $unit [list $slack 0 0 $start $end]
    }
    lassign [dict get $units $unit] worst count unit_failing worst_start worst_end
    dict set units $unit [list $worst [expr { $count + 1 }] \
      [expr { $unit_failing + ($slack < 0) }] $worst_start $worst_end]
  }

  if { [llength $paths] == 0 } {
    puts $channel "worst_$delay none"
  } else {
    puts $channel [format "worst_%s %.3f" $delay [get_property [lindex $paths 0] slack]]
  }
  puts $channel "endpoints_$delay [llength $paths]"
  puts $channel "violators_$delay $failing"
  dict for {unit values} $units {
    lassign $values worst count unit_failing worst_start worst_end
    puts $channel [format "unit %s %s %.3f %d %d %s %s" $delay $unit $worst $count \
      $unit_failing $worst_start $worst_end]
  }
  if { $listed > 0 } {
    puts $channel [join $listing "\n"]
  }
}

# -----------------------------------------------------------------------------
# Layout contents
# -----------------------------------------------------------------------------

# Fill cells are left out of the cell count and area. A signal net with two
# or more pins and no wire is unrouted.
proc write_layout { channel } {
  set block [ord::get_db_block]
  set dbu2 [expr { double([$block getDbUnitsPerMicron]) ** 2 }]
  set cells 0
  set cell_area 0.0
  set macros 0
  set macro_area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if { [string match "sg13g2_fill_*" [$master getName]] } {
      continue
    }
    set area [expr { [$master getWidth] * [$master getHeight] / $dbu2 }]
    if { [$master isBlock] } {
      incr macros
      set macro_area [expr { $macro_area + $area }]
    } else {
      incr cells
      set cell_area [expr { $cell_area + $area }]
    }
  }
  set unrouted 0
  foreach net [$block getNets] {
    if { [$net getSigType] in {POWER GROUND} } {
      continue
    }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
      continue
    }
    if { [$net getWire] == "NULL" } {
      incr unrouted
    }
  }
  set die [$block getDieArea]
  puts $channel "cells $cells"
  puts $channel [format "cell_area %.1f" $cell_area]
  puts $channel "macros $macros"
  puts $channel [format "macro_area %.1f" $macro_area]
  puts $channel [format "die_area %.1f" [expr { [$die dx] * [$die dy] / $dbu2 }]]
  puts $channel "unrouted_nets $unrouted"
}

# -----------------------------------------------------------------------------
# One report per corner
# -----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  set scene  [get_scenes $corner]
  set report $::env(REPORTS_DIR)/sta_${stage}_$corner.rpt
  set channel [open $report w]

  puts $channel "== summary"
  puts $channel "stage $stage"
  puts $channel "corner $corner"
  puts $channel "clock_period [get_property [get_clocks clk] period]"
  if { $stage == "layout" } {
    write_layout $channel
  }
  foreach delay {max min} {
    write_checks $channel $scene $delay
  }

  puts $channel "== detail"
  close $channel

  foreach delay {max min} {
    report_checks -path_delay $delay -scenes $scene -group_path_count $detail_count \
      -endpoint_path_count 1 -fields {fanout capacitance slew} -digits 3 \
      >> $report
  }

  set channel [open $report a]
  puts $channel "== end"
  close $channel
  puts "sta: wrote $report"
}
