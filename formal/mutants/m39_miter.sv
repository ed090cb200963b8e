// Equivalence of mutant M39 in plt_census.
module m39_miter
  import plt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input timebase_t tb_i,
    input cfg_t cfg_i,
    input logic init_done_i,
    input census_tap_t [NumRegions-1:0] tap_i,
    input logic [NumSlots-1:0] coverage_i,
    input logic write_ready_i,
    input logic write_done_i,
    input logic census_log_pop_i
);

  logic gold_write_valid_o, gate_write_valid_o;
  logic [RegionW-1:0] gold_write_region_o, gate_write_region_o;
  logic [MaskAddrW-1:0] gold_write_addr_o, gate_write_addr_o;
  logic [MaskDataW-1:0] gold_write_set_o, gate_write_set_o;
  census_log_t gold_census_log_o, gate_census_log_o;
  logic gold_census_log_overflow_o, gate_census_log_overflow_o;
  logic [GlobalColW-1:0] gold_census_col_o, gate_census_col_o;
  logic gold_census_mask_o, gate_census_mask_o;
  logic [CensusDropW-1:0] gold_census_drops_o, gate_census_drops_o;

  plt_census u_gold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tb_i(tb_i),
      .cfg_i(cfg_i),
      .init_done_i(init_done_i),
      .tap_i(tap_i),
      .coverage_i(coverage_i),
      .write_valid_o(gold_write_valid_o),
      .write_region_o(gold_write_region_o),
      .write_addr_o(gold_write_addr_o),
      .write_set_o(gold_write_set_o),
      .write_ready_i(write_ready_i),
      .write_done_i(write_done_i),
      .census_log_o(gold_census_log_o),
      .census_log_pop_i(census_log_pop_i),
      .census_log_overflow_o(gold_census_log_overflow_o),
      .census_col_o(gold_census_col_o),
      .census_mask_o(gold_census_mask_o),
      .census_drops_o(gold_census_drops_o)
  );

  plt_census_mutant u_gate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tb_i(tb_i),
      .cfg_i(cfg_i),
      .init_done_i(init_done_i),
      .tap_i(tap_i),
      .coverage_i(coverage_i),
      .write_valid_o(gate_write_valid_o),
      .write_region_o(gate_write_region_o),
      .write_addr_o(gate_write_addr_o),
      .write_set_o(gate_write_set_o),
      .write_ready_i(write_ready_i),
      .write_done_i(write_done_i),
      .census_log_o(gate_census_log_o),
      .census_log_pop_i(census_log_pop_i),
      .census_log_overflow_o(gate_census_log_overflow_o),
      .census_col_o(gate_census_col_o),
      .census_mask_o(gate_census_mask_o),
      .census_drops_o(gate_census_drops_o)
  );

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

  // STATE
  // Every register of the two copies is equal, which makes the proof one step of induction.
  always_comb begin
    assert (u_gold.col_q == u_gate.col_q);
    assert (u_gold.count_row_q == u_gate.count_row_q);
    assert (u_gold.count_valid_q == u_gate.count_valid_q);
    assert (u_gold.counts_q == u_gate.counts_q);
    assert (u_gold.drop_inc_q == u_gate.drop_inc_q);
    assert (u_gold.drops_q == u_gate.drops_q);
    assert (u_gold.dwell_q == u_gate.dwell_q);
    assert (u_gold.entry_q == u_gate.entry_q);
    assert (u_gold.entry_valid_q == u_gate.entry_valid_q);
    assert (u_gold.hot_q == u_gate.hot_q);
    assert (u_gold.overflow_q == u_gate.overflow_q);
    assert (u_gold.set_q == u_gate.set_q);
    assert (u_gold.state_q == u_gate.state_q);
    assert (u_gold.word_q == u_gate.word_q);
    assert (u_gold.u_log_fifo.store_q == u_gate.u_log_fifo.store_q);
    assert (u_gold.u_log_fifo.rd_ptr_q == u_gate.u_log_fifo.rd_ptr_q);
    assert (u_gold.u_log_fifo.wr_ptr_q == u_gate.u_log_fifo.wr_ptr_q);
    assert (u_gold.u_log_fifo.level_q == u_gate.u_log_fifo.level_q);
  end

  // OUTPUTS
  always_comb begin
    if (rst_ni) begin
      assert (gold_write_valid_o == gate_write_valid_o);
      assert (gold_write_region_o == gate_write_region_o);
      assert (gold_write_addr_o == gate_write_addr_o);
      assert (gold_write_set_o == gate_write_set_o);
      assert (gold_census_log_o == gate_census_log_o);
      assert (gold_census_log_overflow_o == gate_census_log_overflow_o);
      assert (gold_census_col_o == gate_census_col_o);
      assert (gold_census_mask_o == gate_census_mask_o);
      assert (gold_census_drops_o == gate_census_drops_o);
    end
  end

endmodule
