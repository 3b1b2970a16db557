# =============================================================================
# post_route_repair.tcl : timing repair on extracted parasitics after routing
# =============================================================================

# The repair after global routing works on estimated wires. The hold time of
# an SRAM data pin falls from about 0.9 ns to 0.4 ns as its data slew grows,
# so a path that the estimate passes with its margin can fail once the real
# wires give it a sharper edge. This step extracts the routed block as the
# final report does, repairs setup and hold again, and routes the nets that
# the repair touched.

set repair_passes 2

# the block's buffer limit, as in the repairs before routing
source [file join [file dirname [info script]] repair_limits.tcl]

# -----------------------------------------------------------------------------
# Snapshot of connectivity and placement
# -----------------------------------------------------------------------------

proc inst_key { inst } {
  return "[[$inst getMaster] getName] [$inst getLocation] [$inst getOrient]"
}

proc net_key { net } {
  set pins {}
  foreach iterm [$net getITerms] {
    lappend pins "[[$iterm getInst] getName]/[[$iterm getMTerm] getName]"
  }
  return [lsort $pins]
}

proc take_snapshot { } {
  set block [ord::get_db_block]
  set insts [dict create]
  foreach inst [$block getInsts] {
    dict set insts [$inst getName] [inst_key $inst]
  }
  set nets [dict create]
  foreach net [$block getNets] {
    if { [$net getSigType] in {POWER GROUND} } {
      continue
    }
    dict set nets [$net getName] [net_key $net]
  }
  return [list $insts $nets]
}

# A net is routed again when its pins changed or one of its cells moved or
# changed size, because its wire no longer reaches the pins.
proc unroute_touched { snapshot } {
  lassign $snapshot insts nets
  set block [ord::get_db_block]
  set touched 0
  foreach net [$block getNets] {
    if { [$net getSigType] in {POWER GROUND} } {
      continue
    }
    set changed [expr { ![dict exists $nets [$net getName]]
      || [dict get $nets [$net getName]] != [net_key $net] }]
    if { !$changed } {
      foreach iterm [$net getITerms] {
        set inst [$iterm getInst]
        if { ![dict exists $insts [$inst getName]]
             || [dict get $insts [$inst getName]] != [inst_key $inst] } {
          set changed 1
          break
        }
      }
    }
    if { $changed } {
      set wire [$net getWire]
      if { $wire != "NULL" } {
        odb::dbWire_destroy $wire
      }
      incr touched
    }
  }
  return $touched
}

# -----------------------------------------------------------------------------
# Extraction
# -----------------------------------------------------------------------------

proc extract_routed { name } {
  set spef $::env(RESULTS_DIR)/$name.spef
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $spef
  read_spef $spef
  est::set_parasitics_src detailed_routing
}

# worst setup and hold slack over every corner, in ns
proc worst_slacks { } {
  return [list [expr { [sta::worst_slack_cmd max] * 1e9 }] \
    [expr { [sta::worst_slack_cmd min] * 1e9 }]]
}

# -----------------------------------------------------------------------------
# Repair passes
# -----------------------------------------------------------------------------

# The flow clears HOLD_SLACK_MARGIN before detailed routing, so the repair
# aims at 0 ns unless the block's row sets POST_ROUTE_HOLD_MARGIN (ns).
if { [info exists ::env(POST_ROUTE_HOLD_MARGIN)] } {
  set ::env(HOLD_SLACK_MARGIN) $::env(POST_ROUTE_HOLD_MARGIN)
}

define_process_corner -ext_model_index 0 X

for { set pass 1 } { $pass <= $repair_passes } { incr pass } {
  extract_routed 5_2_route_pass$pass
  lassign [worst_slacks] setup hold
  puts [format "post_route_repair: pass %d, worst setup %.3f ns, hold %.3f ns" \
    $pass $setup $hold]
  if { $setup >= 0 && $hold >= 0 } {
    break
  }

  set snapshot [take_snapshot]
  repair_timing_helper

  global_route -start_incremental
  detailed_placement
  global_route -end_incremental \
    -congestion_report_file $::env(REPORTS_DIR)/congestion_post_route_repair.rpt

  set touched [unroute_touched $snapshot]
  puts "post_route_repair: pass $pass routes $touched nets again"
  detailed_route {*}$::all_args
}
