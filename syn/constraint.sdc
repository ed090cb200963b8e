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
set_clock_uncertainty -setup 100 [all_clocks]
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
# The matrix, the link, the host and the neighboring units all share the chip clock.
set_input_delay -clock clk_ports -max 600 [all_inputs -no_clocks]
set_input_delay -clock clk_ports -min 50 [all_inputs -no_clocks]
set_output_delay -clock clk_ports -max 600 [all_outputs]
set_output_delay -clock clk_ports -min 50 [all_outputs]

# The asynchronous inputs keep their delays but are cut at the first synchronizer flop, whose
# metastability the second flop absorbs, so no path from them is timed.
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2 [all_outputs]
