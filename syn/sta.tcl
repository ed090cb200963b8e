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
proc slack {corner min_max {signoff 1}} {
  set check [dict get {max setup min hold} $min_max]
  set ps [expr {[sta::worst_slack_scene $corner $min_max] * 1e12}]
  if {$ps > 1e6} {
    fail "no timed $check path at $corner"
    return ?
  }
  if {$signoff && $ps < 0} {
    fail "negative $check slack at $corner"
  }
  return [format %+.0f $ps]
}

# CONSTRAINTS
# Floors of the project, read back from the SDC that the stage loaded. The uncertainty may be
# raised above its floor. The port delays are the unit budgets that the boundary check relies
# on, so they must be exact.
set max_period 2500
set uncertainty_floors {setup 100 hold 20}
set port_budgets {max 600 min 50}

# inputs bounded to their first synchronizer flops by constraint.sdc
set async_names {
  plt_top      {rst_ni col_or_i* layer_or_i* accept_i sync_i ext_busy_i}
  plt_trig     {col_or_i* layer_or_i* accept_i ext_busy_i}
  plt_timebase {sync_i}
}

proc async_inputs {} {
  set ports [lmap port [all_inputs -no_clocks] {get_full_name $port}]
  set cut {}
  if {[dict exists $::async_names $::design]} {
    foreach pattern [dict get $::async_names $::design] {
      set matched [lsearch -all -inline -glob $ports $pattern]
      if {[llength $matched] == 0} {
        fail "no input matches the asynchronous input $pattern"
      }
      lappend cut {*}$matched
    }
  }
  return [lsort -unique $cut]
}

# Returns the period and the setup uncertainty, each "?" unless both clocks agree, because a unit
# run captures its outputs on clk_ports and its inputs on clk.
proc check_constraints {name} {
  set sdc [string map [list "\\\n" ""] [read_report $::env(RESULTS_DIR)/$name]]
  set result {}
  foreach key {period setup hold} {
    set values {}
    foreach clock {clk clk_ports} {
      if {$key eq "period"} {
        set pattern "^create_clock -name $clock -period (\[0-9.\]+)"
        set value [figure $sdc $pattern "the period of $clock"]
        set over [expr {$value ne "?" && $value > $::max_period}]
        set what period
        set limit "above $::max_period ps"
      } else {
        set value [figure $sdc "^set_clock_uncertainty -$key (\[0-9.\]+) $clock$" \
          "the $key uncertainty of $clock"]
        set floor [dict get $::uncertainty_floors $key]
        set over [expr {$value ne "?" && $value < $floor}]
        set what "$key uncertainty"
        set limit "below $floor ps"
      }
      if {$over} {
        fail "the $what of $clock in $name is $value ps, $limit"
      }
      lappend values $value
    }
    lassign $values value other
    if {$key ne "hold" && "?" ni $values && $value != $other} {
      fail "the $what of clk_ports, $other ps, differs from $value ps of clk"
      set value ?
    }
    dict set result $key [expr {"?" in $values ? "?" : $value}]
  }

  # port delays, one of each kind for every port but the clock, on clk for the asynchronous inputs
  # and on clk_ports for the others
  set pattern {^set_(input|output)_delay ([0-9.]+) -clock \[get_clocks \{(clk|clk_ports)\}\] }
  append pattern {-(min|max) -add_delay \[get_ports \{([^\}]+)\}\]$}
  set delays [dict create]
  foreach {line kind value clock min_max port} [regexp -all -inline -line $pattern $sdc] {
    set expected [expr {$kind eq "input" && $port in $::cut_inputs ? "clk" : "clk_ports"}]
    dict lappend delays "$kind $min_max $port" [expr {$clock eq $expected ? $value : "?"}]
  }
  set wrong [expr {[regexp -all -line {^set_(input|output)_delay } $sdc] \
    - [llength [concat {*}[dict values $delays]]]}]
  foreach kind {input output} ports [list [all_inputs -no_clocks] [all_outputs]] {
    foreach port $ports {
      dict for {min_max budget} $::port_budgets {
        set key "$kind $min_max [get_full_name $port]"
        if {![dict exists $delays $key] || [dict get $delays $key] != $budget} {
          incr wrong
        }
      }
    }
  }
  if {$wrong > 0} {
    fail "$wrong port delays in $name missing, doubled, on another clock or off their budgets"
  }

  # The bounds from the asynchronous inputs, one period less the setup uncertainty after the input
  # delay, their hold cuts, and no other exception. A source latency on clk would count in the
  # arrival of the bounded paths.
  set bound [expr {"?" in [list [dict get $result period] [dict get $result setup]] ? "?" \
    : [dict get $result period] - [dict get $result setup] + [dict get $::port_budgets max]}]
  set exceptions {bound {} "hold cut" {}}
  foreach line [regexp -all -inline -line {^set_(?:false_path|max_delay)\M.*$} $sdc] {
    set rest [regsub -all {\[get_ports \{[^\}]+\}\]|\s} $line {}]
    if {[regexp {^set_max_delay-ignore_clock_latency-from(?:\[list\])?([0-9.]+)$} $rest -> value]} {
      set kind bound
      if {$bound eq "?" || abs($value - $bound) > 0.01} {
        fail "an asynchronous bound of $value ps in $name instead of $bound ps"
      }
    } elseif {$rest in {set_false_path-hold-from set_false_path-hold-from[list]}} {
      set kind "hold cut"
    } else {
      fail "a timing exception other than an asynchronous bound or hold cut in $name:\
        [string range $line 0 60]"
      continue
    }
    foreach {match port} [regexp -all -inline {\[get_ports \{([^\}]+)\}\]} $line] {
      dict lappend exceptions $kind $port
    }
  }
  dict for {kind ports} $exceptions {
    set missing [lmap port $::cut_inputs {expr {$port in $ports ? [continue] : $port}}]
    set extra [lmap port [lsort -unique $ports] {expr {$port in $::cut_inputs ? [continue] : $port}}]
    if {[llength $missing] + [llength $extra] > 0} {
      fail "$name leaves [llength $missing] asynchronous inputs without a $kind and gives one to\
        [llength $extra] other inputs: [join [lrange [concat $missing $extra] 0 4] {, }]"
    }
  }
  set pattern {^(set_multicycle_path|set_min_delay|set_disable_timing|set_case_analysis}
  append pattern {|set_clock_groups)\M}
  foreach {line command} [regexp -all -inline -line $pattern $sdc] {
    fail "$command in $name"
  }

  # Any other command (a derate, a logic value, an uncertainty between two clocks) can move the
  # slack past the checks above and fails, as does a clock, uncertainty or latency in another form.
  set forms {}
  foreach command {current_design set_propagated_clock set_input_delay set_output_delay
      set_max_delay set_false_path set_driving_cell set_load set_multicycle_path set_min_delay
      set_disable_timing set_case_analysis set_clock_groups} {
    dict set forms $command {}
  }
  dict set forms create_clock \
    {^create_clock -name (clk -period [0-9.]+ \[get_ports \{clk_i\}\]|clk_ports -period [0-9.]+ ?)$}
  dict set forms set_clock_uncertainty \
    {^set_clock_uncertainty -(setup|hold) [0-9.]+ (clk|clk_ports)$}
  dict set forms set_clock_latency \
    {^set_clock_latency -source -?[0-9.]+ \[get_clocks \{clk_ports\}\]$}
  foreach line [split $sdc \n] {
    if {[regexp {^\w+} $line command]
        && !([dict exists $forms $command] && [regexp [dict get $forms $command] $line])} {
      fail "a command that the sign-off does not read in $name: [string range $line 0 60]"
    }
  }
  if {[regexp -line {^set_clock_latency\M.*-source.*\[get_clocks \{clk\}\]$} $sdc]} {
    fail "a source latency of clk in $name"
  }
  puts "constraints of $name: period [dict get $result period] ps, setup / hold uncertainty\
    [dict get $result setup] / [dict get $result hold] ps, port delays\
    [join [dict values $::port_budgets] { / }] ps, [llength $::cut_inputs] asynchronous inputs\
    bounded to $bound ps with hold cut"
  return $result
}

# UNTIMED ENDPOINTS
# check_setup may report only unconstrained endpoints, and of those only pins behind a constant,
# which are counted. Anything else fails.
proc checked_by {pin roles} {
  foreach edge [get_timing_edges -to $pin] {
    if {[$edge role] in $roles} {
      return 1
    }
  }
  return 0
}

# A pin is behind a constant when OpenSTA holds it constant or a constant disables every arc
# out of it, as at a gate whose other input is held.
proc constant {pin} {
  if {[sta::pin_sim_logic_value $pin] in {0 1}} {
    return 1
  }
  set edges [get_timing_edges -from $pin]
  foreach edge $edges {
    if {![$edge is_disabled_constant]} {
      return 0
    }
  }
  return [expr {[llength $edges] > 0}]
}

proc check_untimed {} {
  sta::redirect_string_begin
  set error [catch {check_setup -verbose} message]
  set text [sta::redirect_string_end]
  if {$error} {
    fail "check_setup did not run: $message"
    return
  }

  # findings, each a heading with its pins
  set heading "check_setup output without heading"
  set findings [dict create]
  foreach line [split $text \n] {
    if {[string match "  *" $line]} {
      dict lappend findings $heading [string trim $line]
    } elseif {[string trim $line] ne ""} {
      set heading $line
      dict set findings $heading {}
    }
  }

  set constants 0
  set others {}
  dict for {heading names} $findings {
    set pattern {^Warning: There (?:is|are) (\d+) unconstrained endpoints?\.$}
    if {![regexp $pattern $heading -> count] || $count != [llength $names]} {
      fail "check_setup: $heading"
      continue
    }
    foreach name $names {
      if {[constant [sta::find_pin $name]]} {
        incr constants
      } else {
        lappend others $name
      }
    }
  }
  if {[llength $others] > 0} {
    fail "[llength $others] unconstrained endpoints not behind a constant:\
      [join [lrange $others 0 4] {, }]"
  }
  puts "check_setup: unconstrained endpoints behind a constant $constants, other [llength $others]"
}

# CONFIGURATION TRIPLICATION
# The D input of each copy must be driven, through buffers and inverters only, by a gate of the
# voter instance of that copy, and the three paths must share no net. The width comes from the
# elaborated design in 1_1_yosys_canonicalize.rtlil, so a bit that optimization removed counts as
# lost. The flops, gates and nets come from the loaded database.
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
  set doubled 0
  foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] isSequential] && [regexp $pattern [$inst getName] -> copy bit]} {
      if {[dict exists $flops $bit $copy]} {
        incr doubled
      }
      dict set flops $bit $copy $inst
    }
  }
  if {$doubled > 0} {
    fail "$doubled configuration flops repeat the bit and copy of another flop"
  }

  set lost 0
  for {set bit 0} {$width ne "?" && $bit < $width} {incr bit} {
    set copies [expr {[dict exists $flops $bit] ? [dict get $flops $bit] : {}}]
    set separate [expr {[lsort [dict keys $copies]] eq {0 1 2}}]
    set nets {}
    dict for {copy flop} $copies {
      set net [[$flop findITerm D] getNet]
      set gate ""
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

# PORT CLOCK LATENCY
# cts.tcl prints the latency it gives clk_ports into the CTS log, and the final SDC must still
# carry it, because the flow repaired timing and took the slack of 6_report.json at it.
proc port_latency {} {
  set log [read_report $::env(LOG_DIR)/4_1_cts.log]
  set pattern {^port clock latency: (-?[0-9.]+) ps over \d+ clock pins$}
  set latency [figure $log $pattern "the port clock latency in the CTS log"]
  set sdc [read_report $::env(RESULTS_DIR)/6_final.sdc]
  set pattern {^set_clock_latency -source (-?[0-9.]+) \[get_clocks \{clk_ports\}\]$}
  set final [figure $sdc $pattern "the port clock latency in 6_final.sdc"]
  if {"?" ni [list $latency $final] && abs($latency - $final) > 0.05} {
    fail "port clock latency $final ps in 6_final.sdc differs from $latency ps in the CTS log"
  }
  if {$latency ne "?" && $latency <= 0} {
    fail "port clock latency $latency ps in the CTS log"
  }
  return $latency
}

# One SDC holds one latency for every corner, so the sign-off sets the latency of each corner
# before it reports that corner. OpenSTA gives the arrival at a pin over all corners only, so the
# arrival in one corner is read from report_arrival. Early and late arrivals are averaged apart,
# so that a port path launches and captures on the same edge as a register of the far unit.
proc tree_arrival {corner} {
  set pins [all_registers -clock_pins]
  sta::redirect_string_begin
  set error [catch {
    foreach pin $pins {
      report_arrival -scene $corner -digits 3 $pin
    }
  } message]
  set text [sta::redirect_string_end]
  if {$error} {
    fail "no clock arrival at $corner: $message"
    return {? ?}
  }

  set found [regexp -all -inline -line {^\(clk \^\) r (-?[0-9.]+):(-?[0-9.]+) f } $text]
  set count [llength $pins]
  if {$count == 0 || [llength $found] != 3 * $count} {
    fail "found the clock arrival at $corner on [expr {[llength $found] / 3}] of $count clock pins"
    return {? ?}
  }
  set early 0.0
  set late 0.0
  foreach {line min max} $found {
    set early [expr {$early + $min}]
    set late [expr {$late + $max}]
  }
  set early [expr {$early / $count}]
  set late [expr {$late / $count}]
  if {min($early, $late) <= 0} {
    fail "port clock latency at $corner of [format %.1f $early] / [format %.1f $late] ps"
    return {? ?}
  }
  puts "port clock latency at $corner: early [format %.1f $early] ps, late [format %.1f $late] ps,\
    mean clock arrival over $count register clock pins"
  return [list $early $late]
}

# worst path of each check, overall, from the inputs and to the outputs
proc worst_paths {corner} {
  set filters [list {} [list -from [all_inputs -no_clocks]] [list -to [all_outputs]]]
  foreach min_max {max min} {
    set check [dict get {max setup min hold} $min_max]
    foreach kind {any inputs outputs} filter $filters {
      set ends [find_timing_paths -path_delay $min_max -scenes $corner -sort_by_slack {*}$filter]
      if {[llength $ends] == 0} {
        fail "no timed $check path from $kind at $corner"
        continue
      }
      set end [lindex $ends 0]
      puts [format "path %s %-5s %-7s %+6.0f ps %s -> %s" $corner $check $kind \
        [get_property $end slack] [get_full_name [get_property $end startpoint]] \
        [get_full_name [get_property $end endpoint]]]
    }
  }
}

# ASYNCHRONOUS BOUNDS
# Every asynchronous input must start a path timed by its bound.
proc async_slack {corner} {
  set ports [lmap port [all_inputs -no_clocks] {
    expr {[get_full_name $port] in $::cut_inputs ? $port : [continue]}}]
  if {[llength $ports] == 0} {
    return
  }
  set ends [find_timing_paths -from $ports -path_delay max -scenes $corner -sort_by_slack \
    -group_path_count 1000000 -endpoint_path_count 1]
  set starts [lmap end $ends {get_full_name [get_property $end startpoint]}]
  set untimed [lmap port $::cut_inputs {expr {$port in $starts ? [continue] : $port}}]
  set unbounded [lmap end $ends {expr {[$end is_path_delay] ? [continue] : $end}}]
  if {[llength $untimed] > 0} {
    fail "no timed path from [llength $untimed] asynchronous inputs at $corner:\
      [join [lrange $untimed 0 4] {, }]"
  }
  if {[llength $unbounded] > 0} {
    fail "[llength $unbounded] paths from the asynchronous inputs not timed by their bound at $corner"
  }
  if {[llength $untimed] + [llength $unbounded] > 0} {
    return
  }
  set end [lindex $ends 0]
  set worst [get_property $end slack]
  puts [format "asynchronous bounds at %s: worst slack %+.0f ps over %d paths, %s -> %s" $corner \
    $worst [llength $ends] [get_full_name [get_property $end startpoint]] \
    [get_full_name [get_property $end endpoint]]]
  if {$worst < 0} {
    fail "negative slack of the asynchronous bounds at $corner"
  }
}

# UNIT BOUNDARIES
# A unit run times each port against a budget, the input and output delays of clk_ports. A path
# from a flop in unit A to a flop in unit B has a part in A (clock to output included) and a part
# in B (setup included). B's run timed B's part after an arrival at B's input delay, and A's run
# timed A's part against a capture at A's output delay before the edge. So B's run bounds the
# whole path when A's part is at most B's input delay, and A's run bounds it when B's part is at
# most A's output delay; a path that meets neither is bounded by no unit run. Before placement the
# clocks are ideal, and here the whole path is timed once against T - U, where T is the period and
# U the setup uncertainty. At the first pin past the boundary, A's part is the arrival and B's part
# is T - U less the required time. U is taken once on each side and must not be subtracted again.
# A's run timed the cell that drives the port against the set_load of the SDC, not against the
# loads past the boundary, which here can make it several times slower. Its delay at the loads of
# the netlist is therefore counted in B's part as well, the largest over its arcs.
# The rule covers a path through several units as well. Along the path the arrival grows and the
# part behind shrinks, so every boundary that passes by its arrival comes before every boundary
# that passes by the part behind. The unit between the two kinds, or the first or last unit where
# one kind is missing, bounds the path, because its run timed its part against T - U less the
# delays of its ports on the path.
# A net is over when the worst arrival at one of its loads exceeds the input delay and the worst
# part behind that load exceeds the output delay. The two worst figures may come from different
# paths, so the check can flag a net whose every path is bounded. For the figures of this netlist,
# and apart from the input slew named below, it never passes a net with a path that no unit run
# bounds.
#
# The unit is the instance name in front of the first "/" of a cell name, because every unit is a
# kept module. The glue of plt_top forms the group "top", which has no budgets of its own and no
# unit run. At a net from the glue into a unit the arrival alone must be within the input delay,
# and at a net from a unit into the glue the part behind the load alone must be within the output
# delay, a chip port delay included. A path from one unit through the glue into another must meet
# both, which is more than it needs. A chip port that meets a unit without glue is timed by that
# unit's run with the same delay and is only counted here. Where its net also reaches another
# group, the port sees another drive or load than in the unit run, which is not checked.
#
# This covers setup to data pins at both corners, with the figures of the synthesized netlist,
# before placement, without wire delay and with ideal clocks. It holds for the layouts only while
# the part that passed here stays within its budget there, and a unit layout holds that part only
# to T - U less the delay of its own port. It does not cover hold, the skew between the trees of
# two units, the wire between them, the input slew at the receiving unit (its run assumes the
# driving cell of the SDC), the resets or the asynchronous inputs. The netlist is linked flat, so a
# net that leaves a unit and comes back into the same unit looks internal and is not checked. The
# check covers the budgets, not the whole path, whose slack is in the row.
#
# A boundary load without a timed path is counted when it is an asynchronous set or reset, whose
# recovery and removal are not timed before placement, or when it is behind a constant. Any other
# such load is a data pin that has lost its timing and fails.
#
# Every instance in the design of a module in PLT_KEEP_MODULES must be a group with cells,
# because a unit that hierarchy.tcl could not keep would be flattened into the glue.

# instance names of the kept modules in the top module of 1_1_yosys_canonicalize.rtlil
proc kept_units {} {
  set rtlil [read_report $::env(RESULTS_DIR)/1_1_yosys_canonicalize.rtlil]
  set start [string first "\nmodule \\$::design\n" $rtlil]
  set body [string range $rtlil $start [string first "\nend\n" $rtlil $start]]
  set units {}
  foreach {line module inst} [regexp -all -inline -line {^  cell \\(\S+) \\(\S+)$} $body] {
    if {[lindex [split $module \$] 0] in $::env(PLT_KEEP_MODULES)} {
      lappend units $inst
    }
  }
  return $units
}

proc unit_of {inst} {
  return [expr {[regexp {^([^/]+)/} [$inst getName] -> unit] ? [string map {\\ ""} $unit] : "top"}]
}

# Worst arrival and earliest required time at a pin in ps from OpenSTA, over both corners and the
# paths that end at a timed check, or nothing when none does. OpenSTA gives a path that ends at no
# check a required time of 1e30 s.
proc pin_times {pin} {
  set arrival -1e30
  set required 1e30
  foreach vertex [[sta::find_pin $pin] vertices] {
    foreach rf {rise fall} {
      set paths [$vertex path_iterator $rf max]
      while {[$paths has_next]} {
        set path [$paths next]
        if {abs([$path required]) < 1} {
          set arrival [expr {max($arrival, [$path arrival] * 1e12)}]
          set required [expr {min($required, [$path required] * 1e12)}]
        }
      }
      $paths finish
    }
  }
  return [expr {$required < 1e29 ? [list $arrival $required] : {}}]
}

# Largest delay in ps of the cell that drives a net, over its arcs, both transitions and both
# corners, or "?" when it has none.
proc driver_delay {iterm} {
  set inst [[$iterm getInst] getName]
  set output [sta::find_pin "$inst/[[$iterm getMTerm] getName]"]
  set delays {}
  foreach input [[$iterm getInst] getITerms] {
    if {![$input isInputSignal]} {
      continue
    }
    set from [sta::find_pin "$inst/[[$input getMTerm] getName]"]
    foreach edge [get_timing_edges -from $from -to $output] {
      foreach key {delay_max_rise delay_max_fall} {
        set value [get_property $edge $key]
        if {[string is double -strict $value]} {
          lappend delays $value
        }
      }
    }
  }
  return [expr {[llength $delays] ? [tcl::mathfunc::max 0 {*}$delays] : "?"}]
}

proc check_boundaries {constraints} {
  set period [dict get $constraints period]
  set uncertainty [dict get $constraints setup]
  if {"?" in [list $period $uncertainty]} {
    fail "no boundary check without the period and setup uncertainty"
    return
  }
  set input [dict get $::port_budgets max]
  set output $input
  sta::find_requireds

  # kept units, each with cells
  set cells [dict create]
  foreach inst [[ord::get_db_block] getInsts] {
    dict incr cells [unit_of $inst]
  }
  set units [kept_units]
  set missing [lmap unit $units {expr {[dict exists $cells $unit] ? [continue] : $unit}}]
  puts "kept units with cells: [expr {[llength $units] - [llength $missing]}] of [llength $units]"
  if {[llength $units] == 0} {
    fail "no instance of a kept module in $::design"
  } elseif {[llength $missing] > 0} {
    fail "kept units without cells, flattened into the glue: [join $missing {, }]"
  }

  # every load pin in another group than the driver of its net
  set nets 0
  set over 0
  set over_units 0
  set over_pins {}
  set untimed [dict create]
  set port_nets 0
  set shared_ports {}
  array set worst {all -1e30 units -1e30}
  foreach net [[ord::get_db_block] getNets] {
    set driver ""
    set loads {}
    foreach iterm [$net getITerms] {
      if {[$iterm isOutputSignal]} {
        set driver [unit_of [$iterm getInst]]
        set source $iterm
      } elseif {[$iterm isInputSignal]} {
        lappend loads $iterm
      }
    }
    set crossed {}
    set excess {all -1e30 units -1e30}
    set delay ""
    set ports [lmap bterm [$net getBTerms] {$bterm getName}]
    set groups [lsort -unique [lmap iterm $loads {unit_of [$iterm getInst]}]]
    foreach iterm $loads {
      set receiver [unit_of [$iterm getInst]]
      set pin "[[$iterm getInst] getName]/[[$iterm getMTerm] getName]"
      if {$driver in [list "" $receiver]} {
        continue
      }
      set times [pin_times $pin]
      if {$times eq ""} {
        set load [sta::find_pin $pin]
        set kind [expr {[checked_by $load {recovery removal}] ? "reset" \
          : [constant $load] ? "constant" : "data"}]
        set cell [[[$iterm getInst] getMaster] getName]
        dict incr untimed [list $kind $cell/[[$iterm getMTerm] getName]]
        continue
      }
      if {$delay eq ""} {
        set delay [driver_delay $source]
      }
      if {$delay eq "?"} {
        fail "no timing arc into the driver of boundary net [$net getName]"
        break
      }
      lassign $times arrival required
      set beyond [expr {$period - $uncertainty - $required + $delay}]
      set driving [expr {$receiver eq "top" ? -1e30 : $arrival}]
      set receiving [expr {$driver eq "top" ? -1e30 : $beyond}]
      if {"top" in [list $driver $receiver]} {
        set pin_excess [expr {max($driving - $input, $receiving - $output)}]
      } else {
        set pin_excess [expr {min($driving - $input, $receiving - $output)}]
      }
      if {$pin_excess > 0} {
        lappend over_pins [list $pin_excess $driver $receiver [$net getName] $arrival $beyond]
      }
      foreach kind [list all [expr {"top" in [list $driver $receiver] ? "all" : "units"}]] {
        dict set excess $kind [expr {max([dict get $excess $kind], $pin_excess)}]
        if {$pin_excess > [lindex $worst($kind) 0]} {
          set worst($kind) [list $pin_excess $driver $receiver $pin $arrival $beyond]
        }
      }

      set pair [regsub -all {\[\d+\]} "$driver -> $receiver" {[*]}]
      if {![info exists count($pair)]} {
        set count($pair) 0
        set most($pair,driving) -1e30
        set most($pair,receiving) -1e30
      }
      set most($pair,driving) [expr {max($most($pair,driving), $driving)}]
      set most($pair,receiving) [expr {max($most($pair,receiving), $receiving)}]
      lappend crossed $pair
    }

    # chip ports that meet a unit without glue, the clock aside
    set reached $groups
    if {$driver ne ""} {
      set reached [lsort -unique [concat $reached [list $driver]]]
    }
    if {[llength $ports] > 0 && $driver ne "top" && $reached ni {{} top}
        && !($driver eq "" && [sta::is_clock_src [sta::find_pin [lindex $ports 0]]])} {
      if {[llength $reached] > 1} {
        lappend shared_ports {*}$ports
      } else {
        incr port_nets
      }
    }
    if {[llength $crossed] > 0} {
      incr nets
      foreach pair [lsort -unique $crossed] {
        incr count($pair)
      }
      incr over [expr {[dict get $excess all] > 0}]
      incr over_units [expr {[dict get $excess units] > 0}]
    }
  }

  # per pair table and counts
  foreach pair [lsort [array names count]] {
    set parts [lmap key {driving receiving} {
      expr {$most($pair,$key) < -1e29 ? "-" : round($most($pair,$key))}}]
    puts "boundary [format {%-40s %5d nets, driving %5s ps, receiving %5s ps} $pair $count($pair) \
      {*}$parts]"
  }
  set titles {reset "asynchronous set or reset" constant "behind a constant" data other}
  dict for {kind title} $titles {
    set loads [lmap {key number} $untimed {
      expr {[lindex $key 0] eq $kind ? "$number on [lindex $key 1]" : [continue]}}]
    puts "boundary loads without a timed path, $title:\
      [expr {[llength $loads] ? [join $loads {, }] : "none"}]"
  }
  if {[llength $loads] > 0} {
    fail "boundary loads without a timed path, neither resets nor constant: [join $loads {, }]"
  }
  puts "chip ports on a net of one unit, left to its run: $port_nets, on a net shared with another\
    group, not checked: [expr {[llength $shared_ports] ? [join $shared_ports {, }] : "none"}]"

  # the 20 worst nets, each once
  set listed {}
  foreach item [lsort -real -decreasing -index 0 $over_pins] {
    lassign $item pin_excess driver receiver name driving receiving
    if {$name in $listed || [llength $listed] == 20} {
      continue
    }
    lappend listed $name
    puts "over budget: $driver -> $receiver net $name, driving part [format %.0f $driving] ps,\
      receiving part [format %.0f $receiving] ps"
  }
  puts "boundary budgets: input [format %.0f $input] ps, output [format %.0f $output] ps,\
    nets checked: $nets, over budget: $over, of which between two units: $over_units"
  if {$nets == 0} {
    fail "no boundary net checked"
    return
  }

  # worst paths, with both parts given at the pin past the boundary
  foreach kind {all units} title {"" " between two units"} {
    if {[llength $worst($kind)] > 1} {
      lassign $worst($kind) pin_excess driver receiver pin driving receiving
      puts "worst boundary path$title: $driver -> $receiver at $pin,\
        driving part [format %.0f $driving] ps, receiving part [format %.0f $receiving] ps"
      report_checks -through [sta::find_pin $pin] -path_delay max -format full
    }
  }
  if {$over > 0} {
    fail "$over boundary nets over their port budgets"
  }
}

# ROUTING
# The router's count of DRC violations in 5_2_route.json must match the list in 5_route_drc.rpt,
# and the power grid must be connected as 6_report.log says. Opens are read from the parasitics
# that OpenRCX extracted from this database into 6_final.spef. OpenSTA walks the resistors from
# each driver and reports the loads it cannot reach, and the drivers without parasitics, which
# pass only where the net has no load (an unused input or a dummy load of the clock tree). This
# finds a wire that misses a pin or falls apart between pins, as the extraction joins the shapes.
# It cannot find an open that the extraction bridges, nor a short, which the DRC count covers. Nets
# without any wire are counted from the database as well.
proc check_routing {} {
  set drc [metrics 5_2_route.json detailedroute__route__drc_errors]
  set listed [regexp -all -line {^violation type: } \
    [read_report $::env(REPORTS_DIR)/5_route_drc.rpt]]
  if {$drc ne "?" && $listed != $drc} {
    fail "5_route_drc.rpt lists $listed violations, 5_2_route.json counts $drc"
  }
  set log [read_report $::env(LOG_DIR)/6_report.log]
  foreach net {VDD VSS} {
    figure $log "^\\\[INFO PSM-0040\\\] All shapes on net ($net) are connected\\.$" \
      "the connected $net grid in 6_report.log"
  }

  sta::redirect_string_begin
  report_parasitic_annotation -report_unannotated
  set text [sta::redirect_string_end]
  set counts [dict create]
  set opens {}
  set unloaded 0
  set kind ""
  set pattern {^Found (\d+) (unannotated|partially unannotated) drivers\.$}
  foreach line [split $text \n] {
    if {[regexp $pattern $line -> count kind]} {
      dict set counts $kind $count
    } elseif {[regexp {^ (\S+)$} $line -> name]} {
      set pins [[sta::find_pin $name] connected_pin_iterator]
      set terminals 0
      while {[$pins has_next]} {
        $pins next
        incr terminals
      }
      $pins finish
      if {$kind eq "unannotated" && $terminals == 1} {
        incr unloaded
      } else {
        lappend opens $name
      }
    }
  }
  if {[dict size $counts] != 2
      || [tcl::mathop::+ {*}[dict values $counts]] != $unloaded + [llength $opens]} {
    fail "report_parasitic_annotation gave no figures that add up"
    return {? ? ?}
  }
  if {[llength $opens] > 0} {
    fail "[llength $opens] drivers whose extracted wire misses a load:\
      [join [lrange $opens 0 4] {, }]"
  }
  puts "drivers whose extracted wire misses a load: [llength $opens], unloaded drivers without\
    parasitics: $unloaded"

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
  return [list $drc [llength $opens] $unrouted]
}

# SYNTHESIZED NETLIST
# Hold is left to the layout, which repairs it after the clock tree is built, and resets are
# unbuffered before placement, so only setup to data pins is timed here.
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
  sta::set_recovery_removal_checks_enabled 0
  set cut_inputs [async_inputs]
  set constraints [check_constraints 1_synth.sdc]
  check_untimed

  # cells and area from synth_stat.txt
  set stat [read_report $::env(REPORTS_DIR)/synth_stat.txt]
  set stat [string range $stat [expr {max([string first "=== design hierarchy" $stat], 0)}] end]
  set cells [figure $stat {^\s+(\d+)\s+\S+\s+cells$} "the cell count"]
  set area [figure $stat "^\\s+Chip area for (?:top )?module '\\\\$design': (\[0-9.\]+)$" "the area"]

  # macros from the database, slack from OpenSTA
  set macros [llength [lsearch -all [lmap inst [[ord::get_db_block] getInsts] {
    [$inst getMaster] isBlock}] 1]]
  set row [list $cells $macros [expr {$area eq "?" ? "?" : round($area)}] [slack WC max] - \
    [slack BC max] - - - - -]

  check_boundaries $constraints
}

# ROUTED LAYOUT
if {$stage eq "route"} {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]
  set cut_inputs [async_inputs]
  check_constraints 6_final.sdc
  check_untimed

  # cells, macros and area from 6_report.json
  set figures [metrics 6_report.json finish__design__instance__count__stdcell \
    finish__design__instance__count__class:tap_cell finish__design__instance__count__macros \
    finish__design__instance__area__stdcell finish__design__instance__area__macros]
  lassign $figures stdcells taps macros stdcell_area macro_area
  set row [list ? $macros ?]
  if {"?" ni $figures} {
    set row [list [expr {int($stdcells - $taps)}] [expr {int($macros)}] \
      [expr {round($stdcell_area + $macro_area)}]]
  }

  # slack at the latency of the CTS log, checked against 6_report.json
  set cts_latency [port_latency]
  set cts_slacks [list [slack WC max 0] [slack WC min 0] [slack BC max 0] [slack BC min 0]]
  puts "slack at the CTS latency of $cts_latency ps, WC setup / hold, BC setup / hold:\
    [join $cts_slacks { / }] ps"
  set flow [metrics 6_report.json finish__timing__setup__ws finish__timing__hold__ws]
  foreach check {setup hold} worst $flow column {0 1} {
    set pair [list [lindex $cts_slacks $column] [lindex $cts_slacks $column+2]]
    if {$worst eq "?" || "?" in $pair} {
      continue
    }
    set corners [expr {min([lindex $pair 0], [lindex $pair 1])}]
    if {abs($corners - $worst) > 1} {
      fail "worst $check slack $corners ps differs from the flow's $worst ps"
    }
  }

  # sign-off slack, each corner at the latency of its own tree
  set latencies {}
  foreach corner {WC BC} {
    lassign [tree_arrival $corner] early late
    if {$late eq "?"} {
      lappend row ? ?
      lappend latencies ?
      continue
    }
    set_clock_latency -source -early $early [get_clocks clk_ports]
    set_clock_latency -source -late $late [get_clocks clk_ports]
    lappend row [slack $corner max] [slack $corner min]
    lappend latencies [format %.1f $late]
    worst_paths $corner
    async_slack $corner
  }
  lappend row [join $latencies /]

  # DRC, opens and unrouted nets
  lappend row {*}[check_routing]
}

# RESULTS ROW
if {$stage ni {synth route}} {
  fail "unknown stage $stage"
  set row [lrepeat 11 ?]
} elseif {$design in {plt_top plt_ctl}} {
  check_triplication [dict get {plt_top u_ctl/u_cfg_tmr. plt_ctl u_cfg_tmr.} $design]
}
set columns {%-13s %-6s %8s %6s %9s %9s %8s %9s %8s %12s %5s %5s %9s %s}
puts "HEAD [format $columns unit stage cells macros area/um2 "WC setup" "WC hold" "BC setup" \
  "BC hold" "WC/BC lat" DRC open unrouted result]"
puts "ROW [format $columns $design $stage {*}$row [expr {[llength $failures] ? "FAIL" : "PASS"}]]"
foreach text $failures {
  puts "FAIL $design: $text"
}
exit [expr {[llength $failures] > 0}]
