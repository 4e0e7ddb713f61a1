# ============================================================================
# report.tcl : timing, cell and routing summary of one build
# ============================================================================
source $::env(SCRIPTS_DIR)/load.tcl

set stage   $::env(NMT_STAGE)
set summary [open $::env(NMT_SUMMARY) w]
set failed  0
set timed   0

proc line {text} {
  global summary
  puts $summary $text
}

proc field {name value} {
  line [format "%-28s %s" $name $value]
}

# ----------------------------------------------------------------------------
# Cell counts
# ----------------------------------------------------------------------------
proc count_cells {} {
  set block      [ord::get_db_block]
  set dbu        [$block getDbUnitsPerMicron]
  set cells      0
  set macros     0
  set physical   0
  set cell_area  0.0
  set macro_area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
    if {[$master isBlock]} {
      incr macros
      set macro_area [expr {$macro_area + $area}]
    } elseif {[$master isFiller] || [$master isEndCap] || [string match "TAPCELL*" [$master getName]]} {
      incr physical
    } else {
      incr cells
      set cell_area [expr {$cell_area + $area}]
    }
  }

  set flops 0
  foreach register [all_registers -cells -edge_triggered] {
    if {![string match "fakeregfile*" [get_property $register ref_name]]} {
      incr flops
    }
  }

  return [dict create cells $cells flops $flops macros $macros physical $physical \
            cell_area $cell_area macro_area $macro_area]
}

# ----------------------------------------------------------------------------
# Design and parasitics
# ----------------------------------------------------------------------------
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
  set cell_counts [count_cells]

  # Synthesis leaves the ports and the high-fanout nets, such as the reset and
  # the macro addresses, unbuffered, which would put nanoseconds of slew on
  # them. Ports are buffered and the nets get buffer trees here, as the flow
  # does at global placement, but without placement.
  buffer_ports
  repair_design -pre_placement -buffer_gain 4
  set scenes      {WC}
  set checks      {setup max}
  set stage_title "after synthesis, port buffers and buffer trees, no wire load"
} elseif {$stage eq "final"} {
  load_design 6_final.odb 6_final.sdc
  set cell_counts [count_cells]
  set_propagated_clock [all_clocks]
  set spef $::env(RESULTS_DIR)/6_final.spef
  if {[file exists $spef]} {
    read_spef $spef
    set stage_title "after routing, extracted parasitics"
  } else {
    estimate_parasitics -global_routing
    set stage_title "after routing, global routing parasitics"
  }
  set scenes {WC BC}
  set checks {setup max hold min}
} else {
  error "unknown stage $stage"
}

# ----------------------------------------------------------------------------
# Path helpers
# ----------------------------------------------------------------------------
# Cells between launch and capture: every instance output on the path, less
# the launching register or macro.
proc logic_depth {path_end} {
  set outputs 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
      incr outputs
    }
  }
  if {![get_property [get_property $path_end startpoint] is_port]} {
    incr outputs -1
  }
  return $outputs
}

# Worst slack, total negative slack and failing endpoints of one check
proc slack_figures {scene delay} {
  set worst ""
  set total 0.0
  set failing 0
  set path_ends [find_timing_paths -path_delay $delay -scenes $scene \
                   -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
  foreach path_end $path_ends {
    set slack [get_property $path_end slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
    if {$slack < 0} {
      set total [expr {$total + $slack}]
      incr failing
    }
  }
  if {$worst eq ""} {
    return [list "none" 0.0 0]
  }
  return [list $worst $total $failing]
}

# ----------------------------------------------------------------------------
# Header
# ----------------------------------------------------------------------------
set clock [lindex [all_clocks] 0]
field "Design"       $::env(DESIGN_NAME)
set parameters [env_var_or_empty VERILOG_TOP_PARAMS]
field "Parameters"   [expr {[llength $parameters] ? $parameters : "defaults"}]
field "Stage"        $stage_title
field "Clock period" [format "%.0f ps" [get_property $clock period]]
line ""

# ----------------------------------------------------------------------------
# Slack per corner
# ----------------------------------------------------------------------------
line [format "%-8s %-6s %12s %14s %10s" "Corner" "Check" "WNS (ps)" "TNS (ps)" "Failing"]
foreach scene $scenes {
  foreach {check delay} $checks {
    lassign [slack_figures $scene $delay] worst total failing
    set worst_text [expr {$worst eq "none" ? "none" : [format "%.1f" $worst]}]
    line [format "%-8s %-6s %12s %14.1f %10d" $scene $check $worst_text $total $failing]
    if {$worst ne "none"} {
      set timed 1
      if {$worst < 0} {
        set failed 1
      }
    }
  }
}
line ""

# ----------------------------------------------------------------------------
# Ten worst setup paths at the slow corner
# ----------------------------------------------------------------------------
line [format "%-10s %-6s %-48s %s" "Slack" "Depth" "Start" "End"]
set path_ends [find_timing_paths -path_delay max -scenes WC \
                 -group_path_count 10 -endpoint_path_count 1 -sort_by_slack]
foreach path_end $path_ends {
  line [format "%-10.1f %-6d %-48s %s" \
          [get_property $path_end slack] \
          [logic_depth $path_end] \
          [get_full_name [get_property $path_end startpoint]] \
          [get_full_name [get_property $path_end endpoint]]]
}
line ""

# ----------------------------------------------------------------------------
# Failing endpoints by register or macro pin group
# ----------------------------------------------------------------------------
# Bus and generate indices are dropped, so that one table row stands for one
# group of paths with the same source and target in the RTL.
set groups [dict create]
foreach path_end [find_timing_paths -path_delay max -scenes WC -slack_max 0 \
                    -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack] {
  set from [regsub -all {\[[0-9]+\]} [get_full_name [get_property $path_end startpoint]] {[*]}]
  set to   [regsub -all {\[[0-9]+\]} [get_full_name [get_property $path_end endpoint]] {[*]}]
  set key  [list $from $to]
  if {![dict exists $groups $key]} {
    dict set groups $key [list [get_property $path_end slack] 0]
  }
  lassign [dict get $groups $key] worst count
  dict set groups $key [list $worst [incr count]]
}
if {[dict size $groups] > 0} {
  line [format "%-10s %-8s %s" "Slack" "Count" "Failing group (start, end)"]
  set shown 0
  dict for {key value} $groups {
    if {[incr shown] > 10} {
      break
    }
    line [format "%-10.1f %-8d %s" [lindex $value 0] [lindex $value 1] [lindex $key 0]]
    line [format "%-10s %-8s %s" "" "" [lindex $key 1]]
  }
  line ""
}

# ----------------------------------------------------------------------------
# Cells
# ----------------------------------------------------------------------------
field "Standard cells"           [dict get $cell_counts cells]
field "Flip-flops"               [dict get $cell_counts flops]
field "RAM macros"               [dict get $cell_counts macros]
field "Standard cell area (um2)" [format "%.1f" [dict get $cell_counts cell_area]]
field "Macro area (um2)"         [format "%.1f" [dict get $cell_counts macro_area]]
if {$stage eq "final"} {
  field "Fill and tap cells"     [dict get $cell_counts physical]
}

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
if {$stage eq "final"} {
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    set terminals [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$terminals > 1 && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }

  set violations 0
  set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
  if {[file exists $drc_report]} {
    set report_file [open $drc_report r]
    foreach report_line [split [read $report_file] "\n"] {
      if {[string match "violation type:*" [string trim $report_line]]} {
        incr violations
      }
    }
    close $report_file
  } else {
    set violations "no report"
  }

  field "Unrouted nets"         $unrouted
  field "Router DRC violations" $violations
  if {$unrouted != 0 || $violations ne "0"} {
    set failed 1
  }
}

# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------
line ""
if {!$timed} {
  set verdict "no timed paths"
  set failed  1
} else {
  set verdict [expr {$failed ? "violated" : "met"}]
}
if {$stage eq "final"} {
  field "Sign-off" $verdict
} else {
  field "Slow corner timing" $verdict
}
close $summary

if {$failed} {
  exit 1
}
