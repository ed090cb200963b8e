# PORT CLOCK LATENCY
# Runs after the clock tree is built, with the flow's own timing repair skipped, so that the
# repair sees the port clock at the depth of the new tree. The latency is the mean clock arrival
# at the register clock pins, at WC, which is the setup corner. At BC the tree is faster than
# this figure, so the repair sees output hold pessimistic and input hold optimistic there. The
# placement parasitics also put the tree later than the routed one does. The sign-off in sta.tcl
# therefore measures the routed tree again and times each corner at its own figure.
set sinks [all_registers -clock_pins]
if {[llength $sinks] == 0} {
  error "no register clock pins to measure the tree on"
}
set total 0.0
foreach pin $sinks {
  set total [expr {$total + [get_property $pin arrival_max_rise]}]
}
set latency [expr {$total / [llength $sinks]}]
puts "port clock latency: [format %.1f $latency] ps over [llength $sinks] clock pins"
set_clock_latency -source $latency [get_clocks clk_ports]

# TIMING REPAIR
# The same steps as the flow's cts.tcl.
repair_timing_helper
if {[catch {detailed_placement} message]} {
  error "detailed placement failed after the clock tree: $message"
}
check_placement -verbose
