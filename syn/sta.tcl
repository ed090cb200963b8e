source $::env(SCRIPTS_DIR)/load.tcl

set design $::env(DESIGN_NAME)
set stage $::env(PLT_STAGE)
set failures {}

proc fail {text} {
  lappend ::failures $text
}

# FLOW REPORTS
# A missing report, or a figure found other than exactly once, fails and is printed as "?".
proc read_report {path} {
  if {[catch {open $path} handle]} {
    fail "missing report $path"
    return ""
  }
  set text [read $handle]
  close $handle
  return $text
}

proc figure {text pattern what} {
  set found [regexp -all -inline -line $pattern $text]
  if {[llength $found] != 2} {
    fail "found $what [expr {[llength $found] / 2}] times instead of once"
    return ?
  }
  return [lindex $found 1]
}

proc metrics {name args} {
  set json [read_report $::env(LOG_DIR)/$name]
  return [lmap key $args {figure $json "^\\s*\"$key\": (-?\[0-9.eE+-\]+),?$" $key}]
}

# The flow gives the worst slack over both corners only. OpenSTA answers in seconds, and with
# 1e30 when no path is timed, which must fail rather than pass as a huge slack.
proc slack {corner min_max} {
  set check [dict get {max setup min hold} $min_max]
  set ps [expr {[sta::worst_slack_scene $corner $min_max] * 1e12}]
  if {$ps > 1e6} {
    fail "no timed $check path at $corner"
    return ?
  }
  if {$ps < 0} {
    fail "negative $check slack at $corner"
  }
  return [format %+.0f $ps]
}

# CONFIGURATION TRIPLICATION
# The D input of each copy must be driven, through buffers and inverters only, by a gate of the
# voter instance of that copy, and the three paths must share no net. The width comes from the
# elaborated design, so a bit that optimization removed counts as lost.
proc source_net {net} {
  set gates [lmap pin [$net getITerms] {expr {[$pin isOutputSignal] ? [$pin getInst] : [continue]}}]
  if {[llength $gates] != 1} {
    return {NULL {}}
  }
  set inputs [lmap pin [$gates getITerms] {
    expr {[$pin isInputSignal] && [$pin getNet] ne "NULL" ? [$pin getNet] : [continue]}}]
  return [list [expr {[llength $inputs] == 1 ? $inputs : "NULL"}] [$gates getName]]
}

proc check_triplication {prefix} {
  set rtlil [read_report $::env(RESULTS_DIR)/1_1_yosys_canonicalize.rtlil]
  set width [figure $rtlil {^  wire width (\d+) \\copy0_q$} "the width of copy0_q"]
  set pattern "^${prefix}copy(\[012\])_q\\\\?\\\[(\\d+)\\\\?\\\]"
  set flops [dict create]
  foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] isSequential] && [regexp $pattern [$inst getName] -> copy bit]} {
      dict set flops $bit $copy $inst
    }
  }

  set lost 0
  for {set bit 0} {$width ne "?" && $bit < $width} {incr bit} {
    set copies [expr {[dict exists $flops $bit] ? [dict get $flops $bit] : {}}]
    set separate [expr {[lsort [dict keys $copies]] eq {0 1 2}}]
    set nets {}
    dict for {copy flop} $copies {
      set net [[$flop findITerm D] getNet]
      while {$net ne "NULL"} {
        lappend nets $net
        lassign [source_net $net] net gate
      }
      set separate [expr {$separate && [string first "${prefix}u_vote$copy/" $gate] == 0}]
    }
    if {!$separate || [llength [lsort -unique $nets]] != [llength $nets]} {
      incr lost
    }
  }
  if {$width eq "?"} {
    set lost ?
  }
  puts "configuration bits: $width, without three flops, voters and reload paths: $lost"
  if {$lost ne "?" && $lost > 0} {
    fail "configuration triplication lost in $lost bits"
  }
}

# SYNTHESIZED NETLIST
# Hold is left to the layout, which repairs it after the clock tree is built, and resets are
# unbuffered before placement, so only setup to data pins is timed here.
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
  sta::set_recovery_removal_checks_enabled 0
  set stat [read_report $::env(REPORTS_DIR)/synth_stat.txt]
  set stat [string range $stat [expr {max([string first "=== design hierarchy" $stat], 0)}] end]
  set cells [figure $stat {^\s+(\d+)\s+\S+\s+cells$} "the cell count"]
  set area [figure $stat "^\\s+Chip area for (?:top )?module '\\\\$design': (\[0-9.\]+)$" "the area"]
  set macros [llength [lsearch -all [lmap inst [[ord::get_db_block] getInsts] {
    [$inst getMaster] isBlock}] 1]]
  set row [list $cells $macros [expr {$area eq "?" ? "?" : round($area)}] [slack WC max] - \
    [slack BC max] - - -]
}

# ROUTED LAYOUT
if {$stage eq "route"} {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]
  set figures [metrics 6_report.json finish__design__instance__count__stdcell \
    finish__design__instance__count__class:tap_cell finish__design__instance__count__macros \
    finish__design__instance__area__stdcell finish__design__instance__area__macros]
  lassign $figures stdcells taps macros stdcell_area macro_area
  set row [list ? $macros ?]
  if {"?" ni $figures} {
    set row [list [expr {int($stdcells - $taps)}] [expr {int($macros)}] \
      [expr {round($stdcell_area + $macro_area)}]]
  }
  lappend row [slack WC max] [slack WC min] [slack BC max] [slack BC min]
  set flow [metrics 6_report.json finish__timing__setup__ws finish__timing__hold__ws]
  foreach check {setup hold} worst $flow column {3 4} {
    set pair [list [lindex $row $column] [lindex $row $column+2]]
    if {$worst eq "?" || "?" in $pair} {
      continue
    }
    set corners [expr {min([lindex $pair 0], [lindex $pair 1])}]
    if {abs($corners - $worst) > 1} {
      fail "worst $check slack $corners ps differs from the flow's $worst ps"
    }
  }

  set drc [metrics 5_2_route.json detailedroute__route__drc_errors]
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] ni {POWER GROUND} && [$net getWire] eq "NULL"
        && [llength [$net getITerms]] + [llength [$net getBTerms]] > 1} {
      incr unrouted
    }
  }
  foreach count [list $drc $unrouted] what {"router DRC violations" "unrouted nets"} {
    if {$count ne "?" && $count > 0} {
      fail "$count $what"
    }
  }
  lappend row $drc $unrouted
}

# RESULTS ROW
if {$stage ni {synth route}} {
  fail "unknown stage $stage"
  set row [lrepeat 9 ?]
} elseif {$design in {plt_top plt_ctl}} {
  check_triplication [dict get {plt_top u_ctl.u_cfg_tmr. plt_ctl u_cfg_tmr.} $design]
}
set columns {%-13s %-6s %8s %6s %9s %9s %8s %9s %8s %5s %9s %s}
puts "HEAD [format $columns unit stage cells macros area/um2 "WC setup" "WC hold" "BC setup" \
  "BC hold" DRC unrouted result]"
puts "ROW [format $columns $design $stage {*}$row [expr {[llength $failures] ? "FAIL" : "PASS"}]]"
foreach text $failures {
  puts "FAIL $design: $text"
}
exit [expr {[llength $failures] > 0}]
