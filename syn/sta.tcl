source $::env(SCRIPTS_DIR)/load.tcl

set design $::env(DESIGN_NAME)
set stage $::env(PLT_STAGE)
set failures {}

if {$stage ni {synth route}} {
  puts "FAIL $design: unknown stage $stage"
  exit 1
}

proc fail {text} {
  lappend ::failures $text
}

proc to_ps {slack} {
  return [format %+.0f $slack]
}

# OpenSTA answers in seconds, the flow's reports in picoseconds.
proc worst_slack {corner min_max} {
  return [expr {[sta::worst_slack_scene $corner $min_max] * 1e12}]
}

proc read_lines {path} {
  if {![file exists $path]} {
    fail "missing report $path"
    return {}
  }
  set handle [open $path]
  set lines [split [read $handle] \n]
  close $handle
  return $lines
}

# FLOW METRICS
# The flow writes one "key": value pair per line.
proc read_metrics {path} {
  set metrics [dict create]
  foreach line [read_lines $path] {
    set line [string trim $line]
    if {$line in {"{" "}" ""}} {
      continue
    }
    if {[regexp {^"([^"]+)": *(-?[0-9.eE+-]+|"[^"]*"),?$} $line -> key value]} {
      dict set metrics $key [string trim $value \"]
    } else {
      fail "unparsed line in $path: $line"
    }
  }
  return $metrics
}

proc metric {metrics key} {
  if {![dict exists $metrics $key] || ![string is double -strict [dict get $metrics $key]]} {
    fail "no metric $key"
    return 0
  }
  return [dict get $metrics $key]
}

# One line of a text report, found exactly once
proc report_value {lines pattern what} {
  set values {}
  foreach line $lines {
    if {[regexp $pattern $line -> value]} {
      lappend values $value
    }
  }
  if {[llength $values] != 1} {
    fail "found $what [llength $values] times instead of once"
    return 0
  }
  return [lindex $values 0]
}

# Every violation of the router starts with a "violation type" line and goes on in indented lines.
proc drc_count {path} {
  set count 0
  foreach line [read_lines $path] {
    if {[string match "violation type:*" $line]} {
      incr count
    } elseif {$line ne "" && ![string is space [string index $line 0]]} {
      fail "unparsed line in $path: $line"
    }
  }
  return $count
}

proc unrouted_nets {} {
  set count 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] in {POWER GROUND} || [$net getWire] ne "NULL"} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1} {
      incr count
    }
  }
  return $count
}

# CONFIGURATION TRIPLICATION
# Every configuration bit must keep three flops, three voters and three reload paths. The width
# comes from the elaborated design, before optimization could remove a bit. The database escapes
# the brackets of a bit select.
proc reload_nets {flop} {
  set names {}
  set net [[$flop findITerm D] getNet]
  while {$net ne "NULL" && [$net getName] ni $names} {
    lappend names [$net getName]
    set inputs {}
    foreach iterm [$net getITerms] {
      if {[$iterm isOutputSignal] && ![[[$iterm getInst] getMaster] isSequential]} {
        foreach input [[$iterm getInst] getITerms] {
          if {[$input isInputSignal]} {
            lappend inputs [$input getNet]
          }
        }
      }
    }
    # Buffers and inverters are followed up to the first gate with more inputs.
    if {[llength $inputs] != 1} {
      break
    }
    set net [lindex $inputs 0]
  }
  return $names
}

proc check_triplication {tmr_path} {
  set module "plt_tmr_reg\$$::env(DESIGN_NAME).$tmr_path"
  set width 0
  set inside 0
  foreach line [read_lines $::env(RESULTS_DIR)/1_1_yosys_canonicalize.rtlil] {
    if {[string match "module *" $line]} {
      set inside [expr {$line eq "module \\$module"}]
    } elseif {$inside && [regexp {^\s*wire width (\d+) \\copy0_q$} $line -> width]} {
      break
    }
  }
  if {$width == 0} {
    fail "no copy0_q in $module"
    return
  }

  set prefix "^[string map {. {\.}} $tmr_path]\\."
  set flop_pattern [format {%scopy([012])_q\\?\[(\d+)\\?\]} $prefix]
  set vote_pattern [format {%svote[012]\\?\[(\d+)\\?\]} $prefix]
  set flops [dict create]
  set drivers [dict create]
  foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] isSequential] && [regexp $flop_pattern [$inst getName] -> copy bit]} {
      dict set flops $bit $copy $inst
    }
  }
  # A kept vote net that drives nothing is no voter.
  foreach net [[ord::get_db_block] getNets] {
    if {[regexp $vote_pattern [$net getName] -> bit]} {
      set driver {}
      set loads [llength [$net getBTerms]]
      foreach iterm [$net getITerms] {
        if {[$iterm isOutputSignal]} {
          set driver [[$iterm getInst] getName]
        } else {
          incr loads
        }
      }
      if {$driver ne {} && $loads > 0} {
        dict lappend drivers $bit $driver
      }
    }
  }

  # A net on the reload path of two copies lets one transient write all three.
  set short_flops 0
  set short_voters 0
  set shared_reload 0
  for {set bit 0} {$bit < $width} {incr bit} {
    if {![dict exists $flops $bit] || [lsort [dict keys [dict get $flops $bit]]] ne {0 1 2}} {
      incr short_flops
      continue
    }
    if {![dict exists $drivers $bit] || [llength [lsort -unique [dict get $drivers $bit]]] != 3} {
      incr short_voters
    }
    set nets {}
    foreach copy {0 1 2} {
      lappend nets {*}[reload_nets [dict get $flops $bit $copy]]
    }
    if {[llength [lsort -unique $nets]] != [llength $nets]} {
      incr shared_reload
    }
  }
  puts "configuration bits: $width, with fewer than three flops: $short_flops, with fewer than\
    three voters: $short_voters, with a reload net shared by two copies: $shared_reload"
  if {$short_flops > 0 || $short_voters > 0 || $shared_reload > 0} {
    fail "configuration triplication lost in $short_flops flops, $short_voters voters and\
      $shared_reload reload paths"
  }
}

# SYNTHESIZED NETLIST
# Hold is left to the layout, which repairs it after the clock tree is built, and resets are
# unbuffered before placement, so only setup to data pins is timed here.
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
  sta::set_recovery_removal_checks_enabled 0

  set stat [read_lines $::env(REPORTS_DIR)/synth_stat.txt]
  set cells [report_value $stat {^\s+(\d+)\s+[0-9.]+\s+cells$} "the cell count"]
  set area [format %.0f [report_value $stat {^\s+\d+\s+([0-9.]+)\s+cells$} "the cell area"]]
  set macros 0
  foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] isBlock]} {
      incr macros
    }
  }
  set slack(WC,max) [worst_slack WC max]
  set slack(BC,max) [worst_slack BC max]
  set slack(WC,min) "-"
  set slack(BC,min) "-"
  set drc "-"
  set unrouted "-"

  foreach corner {WC BC} {
    if {$slack($corner,max) < 0} {
      fail "negative setup slack at $corner"
    }
  }
  if {$design eq "plt_top"} {
    check_triplication u_ctl.u_cfg_tmr
  }
}

# ROUTED LAYOUT
# The flow's final report gives the worst slack over both corners. The corners are split here,
# from the same database and parasitics, and must agree with it.
if {$stage eq "route"} {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]

  set finish [read_metrics $::env(LOG_DIR)/6_report.json]
  set route [read_metrics $::env(LOG_DIR)/5_2_route.json]
  set report [read_lines $::env(REPORTS_DIR)/6_finish.rpt]

  set cells [expr {int([metric $finish finish__design__instance__count__stdcell]
                       - [metric $finish finish__design__instance__count__class:tap_cell])}]
  set macros [expr {int([metric $finish finish__design__instance__count__macros])}]
  set area [format %.0f [expr {[metric $finish finish__design__instance__area__stdcell]
                               + [metric $finish finish__design__instance__area__macros]}]]

  foreach check {setup hold} min_max {max min} {
    foreach corner {WC BC} {
      set slack($corner,$min_max) [worst_slack $corner $min_max]
      if {$slack($corner,$min_max) < 0} {
        fail "negative $check slack at $corner"
      }
    }
    set worst [expr {min($slack(WC,$min_max), $slack(BC,$min_max))}]
    set flow_worst [metric $finish finish__timing__${check}__ws]
    if {abs($worst - $flow_worst) > 1} {
      fail "worst $check slack [to_ps $worst] ps differs from the flow's [to_ps $flow_worst] ps"
    }
    set violations [report_value $report "^$check violation count (\\d+)$" \
      "the $check violation count"]
    if {$violations > 0} {
      fail "$violations $check violations in 6_finish.rpt"
    }
  }

  set drc [drc_count $::env(REPORTS_DIR)/5_route_drc.rpt]
  if {$drc != [metric $route detailedroute__route__drc_errors]} {
    fail "5_route_drc.rpt lists $drc violations, the router counted\
      [metric $route detailedroute__route__drc_errors]"
  }
  if {$drc > 0} {
    fail "$drc router DRC violations"
  }
  set unrouted [unrouted_nets]
  if {$unrouted > 0} {
    fail "$unrouted unrouted nets"
  }
  if {$design eq "plt_ctl"} {
    check_triplication u_cfg_tmr
  }
}

# RESULTS ROW
foreach key [array names slack] {
  if {$slack($key) ne "-"} {
    set slack($key) [to_ps $slack($key)]
  }
}
set columns {%-13s %-6s %8s %6s %9s %9s %8s %9s %8s %5s %9s %s}
puts "HEAD [format $columns unit stage cells macros area/um2 "WC setup" "WC hold" \
  "BC setup" "BC hold" DRC unrouted result]"
puts "ROW [format $columns $design $stage $cells $macros $area $slack(WC,max) $slack(WC,min) \
  $slack(BC,max) $slack(BC,min) $drc $unrouted [expr {[llength $failures] ? "FAIL" : "PASS"}]]"
foreach text $failures {
  puts "FAIL $design: $text"
}
if {[llength $failures] > 0} {
  exit 1
}
