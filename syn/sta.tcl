source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(PLT_STAGE)
set report_dir $::env(PLT_REPORT_DIR)
set failures 0
file mkdir $report_dir
set summary [open $report_dir/${stage}_summary.txt w]

proc note {text} {
  puts $text
  puts $::summary $text
}

proc fail {text} {
  note "FAIL: $text"
  incr ::failures
}

proc to_ps {seconds} {
  return [format %.0f [expr {$seconds * 1e12}]]
}

# Cell outputs between the launching flop, or input port, and the endpoint
proc logic_depth {path_end} {
  set points [get_property $path_end points]
  set depth 0
  foreach point $points {
    set pin [get_property $point pin]
    if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
      incr depth
    }
  }
  if {![get_property [get_property [lindex $points 0] pin] is_port]} {
    incr depth -1
  }
  return $depth
}

# Instance path of a flop, macro pin or port, which names the unit it sits in
proc owner {pin} {
  if {[get_property $pin is_port]} {
    return "(port)"
  }
  regsub {/[^/]*$} [get_full_name $pin] {} name
  regsub {\.[^.]*$} $name {} name
  return $name
}

proc worst_paths {scene count file} {
  report_checks -path_delay max -scenes $scene -group_path_count $count -endpoint_path_count 1 \
    -fields {fanout} > $file
  note [format "%9s %6s  %-50s %s" "slack/ps" "depth" "start" "end"]
  set path_ends [find_timing_paths -path_delay max -scenes $scene -group_path_count $count \
                   -endpoint_path_count 1 -sort_by_slack]
  foreach path_end [lrange $path_ends 0 [expr {$count - 1}]] {
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    note [format "%9.0f %6d  %-50s %s" [get_property $path_end slack] [logic_depth $path_end] \
      $start $end]
  }
}

# Worst setup slack and failing endpoints of each unit and its subunits, with the copies in
# generate loops counted together
proc slack_by_unit {scene} {
  set units [dict create]
  foreach path_end [find_timing_paths -path_delay max -scenes $scene -group_path_count 1000000 \
                      -endpoint_path_count 1 -unique_paths_to_endpoint] {
    set unit [owner [get_property $path_end endpoint]]
    regsub -all {g_[a-z_]+\\?\[\d+\\?\]\.?} $unit {} unit
    set unit [join [lrange [split $unit .] 0 1] .]
    set slack [get_property $path_end slack]
    set failing [expr {$slack < 0}]
    if {[dict exists $units $unit]} {
      lassign [dict get $units $unit] worst count
      dict set units $unit [list [expr {min($worst, $slack)}] [expr {$count + $failing}]]
    } else {
      dict set units $unit [list $slack $failing]
    }
  }
  note [format "%9s %9s  %s" "worst/ps" "failing" "endpoint instance"]
  foreach {unit figures} [lsort -stride 2 -index {1 0} -real $units] {
    lassign $figures worst count
    note [format "%9.0f %9d  %s" $worst $count $unit]
  }
}

# Flops are grouped by the unit in their name, with the eight regions counted together.
proc cell_counts {} {
  set block [ord::get_db_block]
  set microns [$block getDbUnitsPerMicron]
  set cells 0
  set area 0.0
  set macros 0
  set flops [dict create]
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[is_physical_only_master $master]} {
      continue
    }
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $microns / $microns}]
    if {[$master isBlock]} {
      incr macros
      continue
    }
    incr cells
    if {[$master isSequential]} {
      regsub {^g_region\\?\[\d+\\?\]\.} [$inst getName] {} name
      set unit "(top)"
      regexp {^([^./]+)[./]} $name -> unit
      dict incr flops $unit
    }
  }
  note [format "standard cells: %d, RAM macros: %d, area with macros: %.0f um2" $cells $macros \
    $area]
  set total 0
  dict for {unit count} $flops {
    incr total $count
  }
  note "flops: $total"
  foreach {unit count} [lsort -stride 2 -index 1 -integer -decreasing $flops] {
    note [format "%9d  %s" $count $unit]
  }
}

# CONFIGURATION TRIPLICATION
# Every bit of the configuration register must keep three flops after synthesis. The register
# width is read from the elaborated design, before any optimization could remove a bit.
proc check_triplication {tmr_path} {
  set module_name "plt_tmr_reg\$$::env(DESIGN_NAME).$tmr_path"
  set rtlil [open $::env(RESULTS_DIR)/1_1_yosys_canonicalize.rtlil]
  set width 0
  set inside 0
  while {[gets $rtlil line] >= 0} {
    if {[string match "module *" $line]} {
      set inside [expr {$line eq "module \\$module_name"}]
    } elseif {$inside && [regexp {^\s*wire width (\d+) \\copy0_q$} $line -> width]} {
      break
    }
  }
  close $rtlil
  if {$width == 0} {
    fail "no copy0_q found in $module_name"
    return
  }

  # A kept module joins the hierarchy with a slash, a flattened one with a dot, and the database
  # escapes the brackets of a bit select.
  set prefix "^[string map {. {[./]}} $tmr_path]\[./\]"
  set flops [dict create]
  set pattern [format {%scopy([012])_q\\?\[(\d+)\\?\]} $prefix]
  foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] isSequential] && [regexp $pattern [$inst getName] -> copy bit]} {
      dict lappend flops $bit $copy
    }
  }

  set short 0
  foreach copy {0 1 2} {
    set count($copy) 0
  }
  for {set bit 0} {$bit < $width} {incr bit} {
    set copies {}
    if {[dict exists $flops $bit]} {
      set copies [dict get $flops $bit]
    }
    foreach copy $copies {
      incr count($copy)
    }
    if {[lsort -unique $copies] ne {0 1 2}} {
      incr short
      note "configuration bit $bit has flops in copies {$copies} only"
    }
  }
  note "configuration bits: $width, flops in copy0_q $count(0), copy1_q $count(1),\
    copy2_q $count(2)"
  if {$short > 0} {
    fail "$short configuration bits have fewer than three flops"
  }

  # The vote nets are kept, so a bit has separate voters when its three vote nets have three
  # different drivers. This is reported and does not fail the run.
  set drivers [dict create]
  set pattern [format {%svote[012]\\?\[(\d+)\\?\]} $prefix]
  foreach net [[ord::get_db_block] getNets] {
    if {[regexp $pattern [$net getName] -> bit]} {
      foreach iterm [$net getITerms] {
        if {[$iterm isOutputSignal]} {
          dict lappend drivers $bit [[$iterm getInst] getName]
        }
      }
    }
  }
  set separate 0
  dict for {bit names} $drivers {
    if {[llength [lsort -unique $names]] == 3} {
      incr separate
    }
  }
  note "configuration bits with three separate voters: $separate of $width"
}

# SYNTHESIZED NETLIST
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc

  # Resets are unbuffered before placement, so only data pins are timed.
  sta::set_recovery_removal_checks_enabled 0

  note "plt_top synthesized for ASAP7, timed at corner WC with a 2,500 ps clock"
  cell_counts
  note "worst setup slack: [to_ps [sta::worst_slack_scene WC max]] ps"
  note "setup TNS: [to_ps [sta::total_negative_slack_scene_cmd WC max]] ps"
  note ""
  worst_paths WC 10 $report_dir/synth_paths_wc.rpt
  note ""
  slack_by_unit WC
  note ""
  check_triplication u_ctl.u_cfg_tmr
}

# ROUTED LAYOUT
if {$stage eq "route"} {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]

  note "$::env(DESIGN_NAME) routed for ASAP7 with a 2,500 ps clock"
  cell_counts

  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] in {POWER GROUND} || [$net getWire] ne "NULL"} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1} {
      incr unrouted
    }
  }
  note "unrouted signal nets: $unrouted"
  if {$unrouted > 0} {
    fail "$unrouted signal nets are not routed"
  }

  set metrics [open $::env(LOG_DIR)/5_2_route.json]
  set text [read $metrics]
  close $metrics
  if {![regexp {"detailedroute__route__drc_errors": *(\d+)} $text -> violations]} {
    fail "the detailed router left no DRC count"
  } elseif {$violations > 0} {
    fail "$violations router DRC violations"
  } else {
    note "router DRC violations: 0"
  }

  note [format "%6s %13s %13s %13s %13s" "corner" "setup WNS/ps" "setup TNS/ps" "hold WNS/ps" \
    "hold TNS/ps"]
  foreach scene {WC BC} {
    set setup [to_ps [sta::worst_slack_scene $scene max]]
    set hold [to_ps [sta::worst_slack_scene $scene min]]
    note [format "%6s %13s %13s %13s %13s" $scene $setup \
      [to_ps [sta::total_negative_slack_scene_cmd $scene max]] $hold \
      [to_ps [sta::total_negative_slack_scene_cmd $scene min]]]
    if {$setup < 0 || $hold < 0} {
      fail "negative slack at corner $scene"
    }
  }
  note ""
  worst_paths WC 10 $report_dir/route_paths_wc.rpt
}

close $summary
if {$failures > 0} {
  exit 1
}
