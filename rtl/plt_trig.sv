// Trigger unit: chip fast-OR, master-mode coincidence and slave accepts.
`include "plt_assert.svh"

module plt_trig
  import plt_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  timebase_t                 tb_i,
    input  cfg_t                      cfg_i,
    input  logic      [  NumCols-1:0] col_or_i,
    output logic                      fast_or_o,
    input  logic      [NumLayers-1:0] layer_or_i,
    input  logic                      accept_i,
    output logic                      accept_o,
    input  logic                      ext_busy_i,
    input  logic                      derand_high_i,
    input  logic                      queue_high_i,
    input  logic                      accept_room_i,
    output logic                      busy_o,
    output accept_t                   accept_int_o,
    output logic      [  NumCols-1:0] throttled_o,
    output logic                      veto_o,
    output logic                      accept_vetoed_o  // accept_i edge vetoed in slave mode
);

  localparam int unsigned SyncStages = 2;
  localparam int unsigned VetoW = 3;
  localparam logic [LatencyW-1:0] LowestLatency = LatencyW'(LatencyMin);
  localparam logic [LatencyW-1:0] HighestLatency = LatencyW'(LatencyMax);
  localparam logic [WindowW-1:0] ShortestWindow = WindowW'(1);
  localparam logic [WindowW-1:0] LongestWindow = WindowW'(WindowMax);

  logic [LatencyW-1:0] latency;
  logic [WindowW-1:0] window;
  logic ext_busy_sync;
  logic busy_q;

  logic master_start;
  logic [LatencyW-1:0] master_latency;
  logic [WindowW-1:0] master_window_q;
  logic [LateLimitW-1:0] master_late_limit_q;
  trig_mode_e mode;
  logic change_pending;
  logic coinc_veto;
  logic head_veto;
  logic accept_veto_q;
  logic accept_numbered_q;
  logic edge_without_room;
  logic [VetoW-1:0] veto_total;
  logic [VetoW-1:0] veto_backlog_q;

  logic accept_sync;
  logic accept_last_q;
  logic accept_rise;
  logic [SyncStages-1:0][BinW-1:0] bin_history_q;
  accept_t slave_accept_q;

  logic unused_inputs;

  // LATENCY IN RANGE
  always_comb begin
    latency = cfg_i.latency;
    if (cfg_i.latency < LowestLatency) begin
      latency = LowestLatency;
    end else if (cfg_i.latency > HighestLatency) begin
      latency = HighestLatency;
    end
  end

  // WINDOW IN RANGE
  always_comb begin
    window = cfg_i.window;
    if (cfg_i.window == '0) begin
      window = ShortestWindow;
    end else if (cfg_i.window > LongestWindow) begin
      window = LongestWindow;
    end
  end

  // FAST-OR
  plt_fastor u_fastor (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .col_or_i           (col_or_i),
      .col_mask_i         (cfg_i.col_mask),
      .throttle_enable_i  (cfg_i.throttle_enable),
      .throttle_interval_i(cfg_i.throttle_interval),
      .throttle_count_i   (cfg_i.throttle_count),
      .fast_or_o          (fast_or_o),
      .throttled_o        (throttled_o)
  );

  // BUSY
  plt_sync u_ext_busy_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (ext_busy_i),
      .q_o   (ext_busy_sync)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= derand_high_i || queue_high_i;
    end
  end

  assign busy_o = busy_q;

  // MASTER MODE
  plt_coinc u_coinc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .mode_i        (cfg_i.mode),
      .latency_i     (latency),
      .stretch_i     (cfg_i.stretch),
      .coinc_layers_i(cfg_i.coinc_layers),
      .layer_enable_i(cfg_i.layer_enable),
      .dead_time_i   (cfg_i.dead_time),
      .layer_or_i    (layer_or_i),
      .busy_i        (busy_q),
      .ext_busy_i    (ext_busy_sync),
      .room_i        (accept_room_i),
      .accept_o      (accept_o),
      .start_o       (master_start),
      .latency_o     (master_latency),
      .mode_o        (mode),
      .pending_o     (change_pending),
      .veto_o        (coinc_veto),
      .drop_o        (head_veto)
  );

  // W and the late limit are sampled in every cycle, so master_start finds those of the cycle in
  // which accept_o was issued.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      master_window_q <= ShortestWindow;
      master_late_limit_q <= '0;
    end else begin
      master_window_q <= window;
      master_late_limit_q <= cfg_i.late_limit;
    end
  end

  // SLAVE MODE
  // The bin history runs as deep as the synchronizer, so a slave accept carries the bin of the cycle
  // in which accept_i was first sampled high.
  plt_sync u_accept_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (accept_i),
      .q_o   (accept_sync)
  );

  assign accept_rise = accept_sync && !accept_last_q;
  assign edge_without_room = accept_rise && (mode == ModeSlave) && !accept_room_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_last_q  <= 1'b0;
      bin_history_q  <= '0;
      slave_accept_q <= '0;
      accept_veto_q  <= 1'b0;
      accept_numbered_q <= 1'b0;
    end else begin
      accept_last_q <= accept_sync;
      bin_history_q[0] <= tb_i.bin;
      for (int unsigned s = 1; s < SyncStages; s++) begin
        bin_history_q[s] <= bin_history_q[s-1];
      end
      slave_accept_q.valid <= accept_rise && (mode == ModeSlave) && accept_room_i;
      slave_accept_q.bin <= bin_history_q[SyncStages-1];
      slave_accept_q.latency <= latency;
      slave_accept_q.window <= window;
      slave_accept_q.late_limit <= cfg_i.late_limit;
      accept_veto_q <= (accept_rise && change_pending) || edge_without_room;
      accept_numbered_q <= edge_without_room;
    end
  end

  // VETO COUNT
  // Up to three vetoes can fall in one cycle, and the counter takes one event per cycle, so the
  // others are held back. Together they come at less than one per cycle.
  assign veto_total = veto_backlog_q + VetoW'(coinc_veto) + VetoW'(head_veto)
      + VetoW'(accept_veto_q);
  assign veto_o = (veto_total != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      veto_backlog_q <= '0;
    end else begin
      veto_backlog_q <= veto_total - VetoW'(veto_o);
    end
  end

  // ACCEPT TO MATCH
  // A master accept takes tb_i.bin combinationally, because its bin is that of the first cycle of
  // accept_o and cannot be registered ahead.
  always_comb begin
    accept_int_o = slave_accept_q;
    if (master_start) begin
      accept_int_o.valid = 1'b1;
      accept_int_o.bin = tb_i.bin;
      accept_int_o.latency = master_latency;
      accept_int_o.window = master_window_q;
      accept_int_o.late_limit = master_late_limit_q;
    end
  end

  // An accept_i edge vetoed in slave mode still takes an event number in plt_match, in the cycle its
  // accept would have taken, so it is numbered in order with the accepts around it. An edge met by
  // a pending change to slave mode is counted only, because it may be the echo of our own accept_o.
  assign accept_vetoed_o = accept_numbered_q;

  assign unused_inputs = ^{tb_i.tick, tb_i.word_tick, tb_i.sync, tb_i.live_any, tb_i.live_max,
                           cfg_i.sweep_enable, cfg_i.census_enable, cfg_i.census_dwell,
                           cfg_i.census_threshold, cfg_i.irq_enable};

  // ASSERTIONS
  `PLT_ASSERT(one_accept_source, !(master_start && slave_accept_q.valid))
  `PLT_ASSERT(edge_taken_or_vetoed, !(slave_accept_q.valid && accept_veto_q))
  `PLT_ASSERT(slave_edge_accepted_or_vetoed,
              accept_rise && (mode == ModeSlave) |=> slave_accept_q.valid || accept_vetoed_o)
  `PLT_ASSERT(pending_edge_vetoed, accept_rise && change_pending |=> accept_veto_q && !accept_vetoed_o)
  `PLT_ASSERT(numbered_edge_vetoed, accept_vetoed_o |-> accept_veto_q)
  `PLT_ASSERT(vetoed_edge_single_pulse, accept_vetoed_o |=> !accept_vetoed_o)
  `PLT_ASSERT(vetoed_edge_after_rise, accept_vetoed_o |-> $past(accept_rise))
  `PLT_ASSERT(veto_backlog_bound, veto_backlog_q <= VetoW'(4))
  `PLT_ASSERT(accept_int_single_pulse, accept_int_o.valid |=> !accept_int_o.valid)
  `PLT_ASSERT(accept_int_with_accept_rise, master_start == $rose(accept_o))
  `PLT_ASSERT(accept_latency_in_range,
              accept_int_o.valid |-> accept_int_o.latency inside {[LowestLatency : HighestLatency]})
  `PLT_ASSERT(accept_window_in_range,
              accept_int_o.valid |-> accept_int_o.window inside {[ShortestWindow : LongestWindow]})
  `PLT_ASSERT_KNOWN(accept_int_known, accept_int_o.valid)
  `PLT_ASSERT_KNOWN(busy_known, busy_q)

endmodule
