// Layer coincidence, dead time and the fixed-latency accept delay line.
`include "plt_assert.svh"

module plt_coinc
  import plt_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  trig_mode_e                 mode_i,
    input  logic       [ LatencyW-1:0] latency_i,       // already limited to LatencyMin..LatencyMax
    input  logic       [ StretchW-1:0] stretch_i,
    input  logic       [          2:0] coinc_layers_i,
    input  logic       [NumLayers-1:0] layer_enable_i,
    input  logic       [DeadTimeW-1:0] dead_time_i,
    input  logic       [NumLayers-1:0] layer_or_i,
    input  logic                       busy_i,
    input  logic                       ext_busy_i,      // synchronized
    input  logic                       room_i,          // the trigger queue can hold an accept
    output logic                       accept_o,
    output logic                       start_o,         // first cycle of accept_o
    output logic       [ LatencyW-1:0] latency_o,       // latency of the accept in start_o
    output trig_mode_e                 mode_o,          // mode in force
    output logic                       pending_o,       // master-mode change waiting
    output logic                       veto_o,
    output logic                       drop_o           // accept at the head vetoed, no room
);

  localparam int unsigned StretchMax = 32;
  // Cycles from the sample of the completing layer edge to the decision on its coincidence.
  localparam int unsigned CoincCycles = 4;
  localparam int unsigned DelayMax = BinCycles * LatencyMax;
  localparam int unsigned TimeW = $clog2(DelayMax + 1);
  localparam int unsigned DelayDepth = (DelayMax + DeadTimeMin - 1) / DeadTimeMin;
  localparam int unsigned LevelW = $clog2(DelayDepth + 1);
  localparam int unsigned PulseW = $clog2(AcceptPulseCycles);
  localparam logic [DeadTimeW-1:0] ShortestDead = DeadTimeW'(DeadTimeMin);
  localparam int unsigned EchoQuietCycles = 16;
  localparam int unsigned EchoW = $clog2(AcceptPulseCycles + EchoQuietCycles);

  logic [NumLayers-1:0] layer_sync;
  logic [NumLayers-1:0] layer_last_q;
  logic [NumLayers-1:0] layer_rise;
  logic [NumLayers-1:0] fresh_q;  // stretch started by an edge in the cycle before
  logic [StretchW-1:0] stretch_cycles;
  logic [NumLayers-1:0][StretchW-1:0] stretch_count_q;
  logic [NumLayers-1:0] stretched;

  logic [NumLayers-2:0] pair;
  logic [NumLayers-3:0] triple;
  logic [NumLayers-4:0] quad;
  logic [NumLayers-2:0] pair_fresh;
  logic [NumLayers-3:0] triple_fresh;
  logic [NumLayers-4:0] quad_fresh;
  logic group_any;
  logic group_fresh;
  logic group_last_q;
  logic coinc_q;

  logic [DeadTimeW-1:0] dead_cycles;
  logic [DeadTimeW-1:0] dead_count_q;
  logic change_pending;
  logic line_empty;
  logic [EchoW-1:0] echo_wait_q;  // cycles until accept_o has been low for EchoQuietCycles
  logic settle;
  logic take;
  logic veto_q;

  trig_mode_e mode_q;
  logic [LatencyW-1:0] latency_q;
  logic [TimeW-1:0] delay_q;  // 8L less the cycles spent outside the delay line
  logic [TimeW-1:0] now_q;
  logic delay_ready;
  logic head_valid;
  logic [TimeW-1:0] head_time;
  logic head_due;
  logic [LevelW-1:0] delay_level;

  logic accept_q;
  logic [PulseW-1:0] pulse_left_q;
  logic start_q;
  logic drop_q;
  logic [LatencyW-1:0] accept_latency_q;

  `PLT_ASSERT_STATIC(latency_covers_pipeline, BinCycles * LatencyMin > CoincCycles + 1)
  `PLT_ASSERT_STATIC(dead_time_covers_pulse, DeadTimeMin > AcceptPulseCycles)

  // LAYER INPUTS
  plt_sync #(
      .Width(NumLayers)
  ) u_layer_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (layer_or_i),
      .q_o   (layer_sync)
  );

  // The edge is taken on the raw line, so enabling a layer whose line is already high starts no
  // stretch.
  assign layer_rise = layer_sync & ~layer_last_q & layer_enable_i;

  // STRETCH
  always_comb begin
    stretch_cycles = stretch_i;
    if (stretch_i == '0) begin
      stretch_cycles = StretchW'(1);
    end else if (stretch_i > StretchW'(StretchMax)) begin
      stretch_cycles = StretchW'(StretchMax);
    end
  end

  // A new edge on a stretched layer restarts its stretch.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layer_last_q <= '0;
      fresh_q <= '0;
      stretch_count_q <= '0;
    end else begin
      layer_last_q <= layer_sync;
      fresh_q <= layer_rise;
      for (int unsigned l = 0; l < NumLayers; l++) begin
        if (layer_rise[l]) begin
          stretch_count_q[l] <= stretch_cycles;
        end else if (stretch_count_q[l] != '0) begin
          stretch_count_q[l] <= stretch_count_q[l] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NumLayers; l++) begin
      stretched[l] = (stretch_count_q[l] != '0) && layer_enable_i[l];
    end
  end

  // COINCIDENCE
  // A group counts only when one of its layers has just started its stretch from an edge. A group
  // completed by a write of the group size, the stretch or the layer enables has no such layer,
  // so a register write never makes a coincidence.
  always_comb begin
    for (int unsigned l = 0; l < NumLayers - 1; l++) begin
      pair[l] = stretched[l] && stretched[l+1];
      pair_fresh[l] = pair[l] && (fresh_q[l] || fresh_q[l+1]);
    end
    for (int unsigned l = 0; l < NumLayers - 2; l++) begin
      triple[l] = pair[l] && stretched[l+2];
      triple_fresh[l] = triple[l] && (fresh_q[l] || fresh_q[l+1] || fresh_q[l+2]);
    end
    for (int unsigned l = 0; l < NumLayers - 3; l++) begin
      quad[l] = triple[l] && stretched[l+3];
      quad_fresh[l] = quad[l] && (fresh_q[l] || fresh_q[l+1] || fresh_q[l+2] || fresh_q[l+3]);
    end
  end

  always_comb begin
    if (coinc_layers_i <= 3'd2) begin
      group_any   = |pair;
      group_fresh = |pair_fresh;
    end else if (coinc_layers_i == 3'd3) begin
      group_any   = |triple;
      group_fresh = |triple_fresh;
    end else begin
      group_any   = |quad;
      group_fresh = |quad_fresh;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_last_q <= 1'b0;
      coinc_q <= 1'b0;
    end else begin
      group_last_q <= group_any;
      coinc_q <= group_fresh && !group_last_q;
    end
  end

  // DECISION
  assign dead_cycles = (dead_time_i < ShortestDead) ? ShortestDead : dead_time_i;
  assign change_pending = (latency_i != latency_q) || (mode_i != mode_q);
  assign line_empty = (delay_level == '0);

  assign take = coinc_q && (mode_i == ModeMaster) && !change_pending && (dead_count_q == '0)
      && !busy_i && !ext_busy_i && delay_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_count_q <= '0;
      veto_q <= 1'b0;
    end else begin
      if (take) begin
        dead_count_q <= dead_cycles - 1'b1;
      end else if (dead_count_q != '0) begin
        dead_count_q <= dead_count_q - 1'b1;
      end
      veto_q <= coinc_q && ((mode_i == ModeMaster) || (mode_q == ModeMaster)) && !take;
    end
  end

  assign veto_o = veto_q;

  // ECHO GUARD
  // The tower may loop accept_o back to accept_i, so a change to slave mode also waits until
  // accept_o has been low for EchoQuietCycles. Otherwise the echo of the last accept would reach
  // the slave logic after the change and be numbered as a new accept.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      echo_wait_q <= '0;
    end else if (head_due && room_i) begin
      echo_wait_q <= EchoW'(AcceptPulseCycles + EchoQuietCycles - 1);
    end else if (echo_wait_q != '0) begin
      echo_wait_q <= echo_wait_q - 1'b1;
    end
  end

  // LATENCY AND MODE IN FORCE
  // A new latency or mode is applied only with the delay line empty. Entries in flight keep the
  // latency they were timed with, so their accepts leave at the old 8L.
  assign settle = change_pending && line_empty && ((mode_i == ModeMaster) || (echo_wait_q == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= ModeSlave;
      latency_q <= LatencyW'(LatencyMin);
      delay_q <= TimeW'(BinCycles * LatencyMin - CoincCycles - 1);
    end else if (settle) begin
      mode_q <= mode_i;
      latency_q <= latency_i;
      delay_q <= TimeW'(latency_i) * TimeW'(BinCycles) - TimeW'(CoincCycles + 1);
    end
  end

  assign mode_o = mode_q;

  // In slave mode the delay line is empty, so a change there is never pending.
  assign pending_o = change_pending && (mode_q == ModeMaster);

  // DELAY LINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  plt_fifo #(
      .Width(TimeW),
      .Depth(DelayDepth)
  ) u_delay_line (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (take),
      .in_ready_o (delay_ready),
      .in_data_i  (now_q + delay_q),
      .out_valid_o(head_valid),
      .out_ready_i(head_due),
      .out_data_o (head_time),
      .level_o    (delay_level)
  );

  assign head_due = head_valid && (head_time == now_q);

  // ACCEPT PULSE
  // An accept that is due while the trigger queue has no room never leaves the chip. It is
  // vetoed at the head of the line, still at its exact time.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= 1'b0;
      pulse_left_q <= '0;
      start_q <= 1'b0;
      drop_q <= 1'b0;
      accept_latency_q <= '0;
    end else begin
      start_q <= head_due && room_i;
      drop_q  <= head_due && !room_i;
      if (head_due && room_i) begin
        accept_q <= 1'b1;
        pulse_left_q <= PulseW'(AcceptPulseCycles - 1);
        accept_latency_q <= latency_q;
      end else if (pulse_left_q != '0) begin
        pulse_left_q <= pulse_left_q - 1'b1;
      end else begin
        accept_q <= 1'b0;
      end
    end
  end

  assign accept_o  = accept_q;
  assign start_o   = start_q;
  assign drop_o    = drop_q;
  assign latency_o = accept_latency_q;

  // ASSERTIONS
  `PLT_ASSERT(accept_pulse_width, $rose(accept_q) |-> accept_q [* AcceptPulseCycles] ##1 !accept_q)
  `PLT_ASSERT(delay_line_no_overflow, coinc_q |-> delay_ready)
  `PLT_ASSERT(head_not_missed, head_valid |-> head_time - now_q <= delay_q)
  `PLT_ASSERT(pop_in_master_mode, head_due |-> mode_q == ModeMaster)
  `PLT_ASSERT(settings_held_in_flight, !line_empty |=> $stable(latency_q) && $stable(mode_q))
  `PLT_ASSERT_KNOWN(accept_known, accept_q)
  `PLT_ASSERT_KNOWN(veto_known, veto_q)

`ifndef SYNTHESIS
  // EXACT LATENCY CHECKER
  // Every taken coincidence must follow a raw layer edge sampled CoincCycles earlier, and its
  // accept must rise exactly 8L cycles after that sample.
  typedef struct {
    longint edge_cycle;
    longint delay;
  } flight_t;

  localparam longint EdgeToDecision = longint'(CoincCycles);

  longint sim_cycle;
  logic [NumLayers-1:0] raw_last;
  logic [CoincCycles-1:0] raw_rise_history;
  flight_t flight[$];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sim_cycle <= 0;
      raw_last <= '0;
      raw_rise_history <= '0;
      flight.delete();
    end else begin
      sim_cycle <= sim_cycle + 1;
      raw_last <= layer_or_i;
      raw_rise_history <= {
        raw_rise_history[CoincCycles-2:0], |(layer_or_i & ~raw_last & layer_enable_i)
      };
      if (take) begin
        if (!raw_rise_history[CoincCycles-1]) begin
          $error("coincidence taken without a layer edge %0d cycles earlier", CoincCycles);
        end
        flight.push_back('{edge_cycle: sim_cycle - EdgeToDecision,
                         delay: longint'(BinCycles) * longint'(latency_q)});
      end
      if (start_q || drop_q) begin
        if (flight.size() == 0) begin
          $error("accept without a recorded coincidence");
        end else begin
          if (sim_cycle != flight[0].edge_cycle + flight[0].delay) begin
            $error("accept %0d cycles after its edge, expected %0d",
                   sim_cycle - flight[0].edge_cycle, flight[0].delay);
          end
          void'(flight.pop_front());
        end
      end
    end
  end
`endif

endmodule
