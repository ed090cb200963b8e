// Equivalence of mutant M90 in plt_trig.
module m90_miter
  import plt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input timebase_t tb_i,
    input cfg_t cfg_i,
    input logic [NumCols-1:0] col_or_i,
    input logic [NumLayers-1:0] layer_or_i,
    input logic accept_i,
    input logic ext_busy_i,
    input logic derand_high_i,
    input logic queue_high_i,
    input logic accept_room_i
);

  logic gold_fast_or_o, gate_fast_or_o;
  logic gold_accept_o, gate_accept_o;
  logic gold_busy_o, gate_busy_o;
  accept_t gold_accept_int_o, gate_accept_int_o;
  logic [NumCols-1:0] gold_throttled_o, gate_throttled_o;
  logic gold_veto_o, gate_veto_o;
  logic gold_accept_vetoed_o, gate_accept_vetoed_o;

  plt_trig u_gold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tb_i(tb_i),
      .cfg_i(cfg_i),
      .col_or_i(col_or_i),
      .fast_or_o(gold_fast_or_o),
      .layer_or_i(layer_or_i),
      .accept_i(accept_i),
      .accept_o(gold_accept_o),
      .ext_busy_i(ext_busy_i),
      .derand_high_i(derand_high_i),
      .queue_high_i(queue_high_i),
      .accept_room_i(accept_room_i),
      .busy_o(gold_busy_o),
      .accept_int_o(gold_accept_int_o),
      .throttled_o(gold_throttled_o),
      .veto_o(gold_veto_o),
      .accept_vetoed_o(gold_accept_vetoed_o)
  );

  plt_trig_mutant u_gate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tb_i(tb_i),
      .cfg_i(cfg_i),
      .col_or_i(col_or_i),
      .fast_or_o(gate_fast_or_o),
      .layer_or_i(layer_or_i),
      .accept_i(accept_i),
      .accept_o(gate_accept_o),
      .ext_busy_i(ext_busy_i),
      .derand_high_i(derand_high_i),
      .queue_high_i(queue_high_i),
      .accept_room_i(accept_room_i),
      .busy_o(gate_busy_o),
      .accept_int_o(gate_accept_int_o),
      .throttled_o(gate_throttled_o),
      .veto_o(gate_veto_o),
      .accept_vetoed_o(gate_accept_vetoed_o)
  );

  // STATE
  // Every register of the two copies is equal, apart from the late limit of master accepts in the
  // first cycle out of reset, when no master accept can start. That makes the proof a few steps of
  // induction.
  logic since_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_reset_q <= 1'b0;
    end else begin
      since_reset_q <= 1'b1;
    end
  end

  always_comb begin
    assert (u_gold.accept_last_q == u_gate.accept_last_q);
    assert (u_gold.accept_numbered_q == u_gate.accept_numbered_q);
    assert (u_gold.accept_veto_q == u_gate.accept_veto_q);
    assert (u_gold.bin_history_q == u_gate.bin_history_q);
    assert (u_gold.busy_q == u_gate.busy_q);
    assert (u_gold.master_window_q == u_gate.master_window_q);
    assert (u_gold.slave_accept_q == u_gate.slave_accept_q);
    assert (u_gold.veto_backlog_q == u_gate.veto_backlog_q);
    assert (u_gold.u_coinc.accept_latency_q == u_gate.u_coinc.accept_latency_q);
    assert (u_gold.u_coinc.accept_q == u_gate.u_coinc.accept_q);
    assert (u_gold.u_coinc.coinc_q == u_gate.u_coinc.coinc_q);
    assert (u_gold.u_coinc.dead_count_q == u_gate.u_coinc.dead_count_q);
    assert (u_gold.u_coinc.delay_q == u_gate.u_coinc.delay_q);
    assert (u_gold.u_coinc.drop_q == u_gate.u_coinc.drop_q);
    assert (u_gold.u_coinc.echo_wait_q == u_gate.u_coinc.echo_wait_q);
    assert (u_gold.u_coinc.group_last_q == u_gate.u_coinc.group_last_q);
    assert (u_gold.u_coinc.latency_q == u_gate.u_coinc.latency_q);
    assert (u_gold.u_coinc.layer_last_q == u_gate.u_coinc.layer_last_q);
    assert (u_gold.u_coinc.mode_q == u_gate.u_coinc.mode_q);
    assert (u_gold.u_coinc.now_q == u_gate.u_coinc.now_q);
    assert (u_gold.u_coinc.pulse_left_q == u_gate.u_coinc.pulse_left_q);
    assert (u_gold.u_coinc.start_q == u_gate.u_coinc.start_q);
    assert (u_gold.u_coinc.stretch_count_q == u_gate.u_coinc.stretch_count_q);
    assert (u_gold.u_coinc.veto_q == u_gate.u_coinc.veto_q);
    assert (u_gold.u_fastor.budget_q == u_gate.u_fastor.budget_q);
    assert (u_gold.u_fastor.col_last_q == u_gate.u_fastor.col_last_q);
    assert (u_gold.u_fastor.fast_or_q == u_gate.u_fastor.fast_or_q);
    assert (u_gold.u_fastor.group_or_q == u_gate.u_fastor.group_or_q);
    assert (u_gold.u_fastor.hot_q == u_gate.u_fastor.hot_q);
    assert (u_gold.u_fastor.interval_count_q == u_gate.u_fastor.interval_count_q);
    assert (u_gold.u_fastor.restart_q == u_gate.u_fastor.restart_q);
    assert (u_gold.u_fastor.throttled_q == u_gate.u_fastor.throttled_q);
    assert (u_gold.u_ext_busy_sync.meta_q == u_gate.u_ext_busy_sync.meta_q);
    assert (u_gold.u_ext_busy_sync.sync_q == u_gate.u_ext_busy_sync.sync_q);
    assert (u_gold.u_accept_sync.meta_q == u_gate.u_accept_sync.meta_q);
    assert (u_gold.u_accept_sync.sync_q == u_gate.u_accept_sync.sync_q);
    assert (u_gold.u_coinc.u_layer_sync.meta_q == u_gate.u_coinc.u_layer_sync.meta_q);
    assert (u_gold.u_coinc.u_layer_sync.sync_q == u_gate.u_coinc.u_layer_sync.sync_q);
    assert (u_gold.u_fastor.u_col_sync.meta_q == u_gate.u_fastor.u_col_sync.meta_q);
    assert (u_gold.u_fastor.u_col_sync.sync_q == u_gate.u_fastor.u_col_sync.sync_q);
    assert (u_gold.u_coinc.u_delay_line.store_q == u_gate.u_coinc.u_delay_line.store_q);
    assert (u_gold.u_coinc.u_delay_line.rd_ptr_q == u_gate.u_coinc.u_delay_line.rd_ptr_q);
    assert (u_gold.u_coinc.u_delay_line.wr_ptr_q == u_gate.u_coinc.u_delay_line.wr_ptr_q);
    assert (u_gold.u_coinc.u_delay_line.level_q == u_gate.u_coinc.u_delay_line.level_q);
    if (since_reset_q) begin
      assert (u_gold.master_late_limit_q == u_gate.master_late_limit_q);
    end else begin
      assert (!u_gold.u_coinc.start_q);
    end
  end

  // START IN RESET
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // OUTPUTS
  always_comb begin
    if (rst_ni) begin
      assert (gold_fast_or_o == gate_fast_or_o);
      assert (gold_accept_o == gate_accept_o);
      assert (gold_busy_o == gate_busy_o);
      assert (gold_accept_int_o == gate_accept_int_o);
      assert (gold_throttled_o == gate_throttled_o);
      assert (gold_veto_o == gate_veto_o);
      assert (gold_accept_vetoed_o == gate_accept_vetoed_o);
    end
  end

endmodule
