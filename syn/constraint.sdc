# CLOCK
# One clock at 400 MHz. ASAP7 units are picoseconds.
set clk_period 2500
set clk_port [get_ports clk_i]
create_clock -name clk -period $clk_period $clk_port

# The ports of a unit run are timed against a virtual clock of the same period. In the assembled
# block the unit on the far side of a port hangs on a tree as deep as this unit's own, so the
# clock-tree step sets this clock's source latency to the insertion delay it has just built (see
# cts.tcl), and the sign-off sets it again in each corner from the routed tree (see sta.tcl).
# Ports timed from the ideal clk_i edge would look 400 ps early at WC and get hold buffers for it.
# Before the tree exists both clocks are ideal and without latency.
create_clock -name clk_ports -period $clk_period

# Margin for jitter and the tree of the assembled block, on every clock.
set setup_uncertainty 100
set_clock_uncertainty -setup $setup_uncertainty [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

# ASYNCHRONOUS INPUTS
# These ports enter two-flop synchronizers, and which of them exist depends on the unit. A unit
# run takes its rst_ni from the reset synchronizer of plt_top, so there the reset is timed like
# any other input.
set async_names {
    plt_top      {rst_ni col_or_i* layer_or_i* accept_i sync_i ext_busy_i}
    plt_trig     {col_or_i* layer_or_i* accept_i ext_busy_i}
    plt_timebase {sync_i}
}
set async_inputs {}
if {[dict exists $async_names [current_design]]} {
  set async_inputs [get_ports [dict get $async_names [current_design]]]
}

# PORT DELAYS
# The matrix, the link, the host and the neighboring units all share the chip clock. The delays of
# the asynchronous inputs are given on clk, which has no source latency, because OpenSTA adds the
# source latency of the delay's clock to the arrival of a max delay from a port, even one that
# ignores clock latency. On clk_ports the port clock latency would shorten their bound below by a
# different amount in each corner.
set input_max 600
set async_ports [lmap port $async_inputs {get_full_name $port}]
set sync_inputs [lmap port [all_inputs -no_clocks] {
  expr {[get_full_name $port] in $async_ports ? [continue] : $port}
}]
foreach {clock inputs} [list clk_ports $sync_inputs clk $async_inputs] {
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock -max $input_max $inputs
    set_input_delay -clock $clock -min 50 $inputs
  }
}
set_output_delay -clock clk_ports -max 600 [all_outputs]
set_output_delay -clock clk_ports -min 50 [all_outputs]

# ASYNCHRONOUS BOUNDS
# Each asynchronous input is bounded to its first synchronizer flop, so that every layer and column
# line is sampled within one period less the setup uncertainty of its pin edge. The accept bin,
# the 8L accept and the fast-OR count from the cycle in which a pin is first sampled, so they stay
# tied to the pin. At the top the bound on the reset ends at the reset synchronizer.
# OpenSTA counts the input delay in the arrival and the setup time in the required time, and with
# -ignore_clock_latency (its form of -datapath_only) neither clock tree. The bound is therefore the
# period less the setup uncertainty plus the input delay, and it limits the delay from the pin to
# the flop, setup time included, to 2,400 ps.
# Hold on these paths is cut, because a hold miss at the first flop only makes it metastable, which
# the second flop absorbs.
if {[llength $async_inputs] > 0} {
  set async_bound [expr {$clk_period - $setup_uncertainty + $input_max}]
  set_max_delay -ignore_clock_latency $async_bound -from $async_inputs
  set_false_path -hold -from $async_inputs
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2 [all_outputs]
