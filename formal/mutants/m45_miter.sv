// Equivalence of mutant M45 in plt_ctl.
module m45_miter
  import plt_pkg::*;
  import plt_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [ApbAddrW-1:0] paddr_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [ApbDataW-1:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
    input count_event_t events_i,
    input status_t status_i,
    input logic mask_ack_i,
    input logic [MaskDataW-1:0] mask_rdata_i,
    input census_log_t census_log_i
);

  logic [ApbDataW-1:0] gold_prdata_o, gate_prdata_o;
  logic gold_pready_o, gate_pready_o;
  logic gold_pslverr_o, gate_pslverr_o;
  cfg_t gold_cfg_o, gate_cfg_o;
  mask_host_req_t gold_mask_req_o, gate_mask_req_o;
  logic gold_census_log_pop_o, gate_census_log_pop_o;
  logic gold_irq_o, gate_irq_o;

  plt_ctl u_gold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .paddr_i(paddr_i),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .prdata_o(gold_prdata_o),
      .pready_o(gold_pready_o),
      .pslverr_o(gold_pslverr_o),
      .cfg_o(gold_cfg_o),
      .events_i(events_i),
      .status_i(status_i),
      .mask_req_o(gold_mask_req_o),
      .mask_ack_i(mask_ack_i),
      .mask_rdata_i(mask_rdata_i),
      .census_log_i(census_log_i),
      .census_log_pop_o(gold_census_log_pop_o),
      .irq_o(gold_irq_o)
  );

  plt_ctl_mutant u_gate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .paddr_i(paddr_i),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .prdata_o(gate_prdata_o),
      .pready_o(gate_pready_o),
      .pslverr_o(gate_pslverr_o),
      .cfg_o(gate_cfg_o),
      .events_i(events_i),
      .status_i(status_i),
      .mask_req_o(gate_mask_req_o),
      .mask_ack_i(mask_ack_i),
      .mask_rdata_i(mask_rdata_i),
      .census_log_i(census_log_i),
      .census_log_pop_o(gate_census_log_pop_o),
      .irq_o(gate_irq_o)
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

  // APB4 HOST
  // The host holds a transfer from its setup phase until pready_o, as APB4 requires.
  logic held_q;
  logic psel_q;
  logic penable_q;
  logic pready_q;
  logic [ApbAddrW-1:0] paddr_q;
  logic pwrite_q;
  logic [ApbDataW-1:0] pwdata_q;
  logic [3:0] pstrb_q;

  always_ff @(posedge clk_i) begin
    held_q <= rst_ni && !first_q;
    psel_q <= psel_i;
    penable_q <= penable_i;
    pready_q <= gold_pready_o;
    paddr_q <= paddr_i;
    pwrite_q <= pwrite_i;
    pwdata_q <= pwdata_i;
    pstrb_q <= pstrb_i;
  end

  always_comb begin
    if (rst_ni) begin
      assume (!penable_i || psel_i);
    end
    if (rst_ni && held_q) begin
      if (!psel_q) begin
        assume (!penable_i);
      end
      if (psel_q && !(penable_q && pready_q)) begin
        assume (psel_i && penable_i);
        assume (paddr_i == paddr_q && pwrite_i == pwrite_q && pwdata_i == pwdata_q);
        assume (pstrb_i == pstrb_q);
      end
      if (psel_q && penable_q && pready_q) begin
        assume (!penable_i);
      end
    end
  end

  // STATE
  // Every register of the two copies is equal, and the host is inside a transfer whenever the
  // slave waits for the bank or responds. That makes the proof a few steps of induction.
  always_comb begin
    assert (u_gold.addr_q == u_gate.addr_q);
    assert (u_gold.busy_prev_q == u_gate.busy_prev_q);
    assert (u_gold.ecc_double_q == u_gate.ecc_double_q);
    assert (u_gold.error_q == u_gate.error_q);
    assert (u_gold.init_done_prev_q == u_gate.init_done_prev_q);
    assert (u_gold.irq_q == u_gate.irq_q);
    assert (u_gold.mask_req_q == u_gate.mask_req_q);
    assert (u_gold.mask_select_q == u_gate.mask_select_q);
    assert (u_gold.overflow_prev_q == u_gate.overflow_prev_q);
    assert (u_gold.pop_q == u_gate.pop_q);
    assert (u_gold.rdata_q == u_gate.rdata_q);
    assert (u_gold.source_q == u_gate.source_q);
    assert (u_gold.state_q == u_gate.state_q);
    assert (u_gold.sticky_q == u_gate.sticky_q);
    assert (u_gold.strb_q == u_gate.strb_q);
    assert (u_gold.wdata_q == u_gate.wdata_q);
    assert (u_gold.write_q == u_gate.write_q);
    assert (u_gold.u_cfg_tmr.copy0_q == u_gate.u_cfg_tmr.copy0_q);
    assert (u_gold.u_cfg_tmr.copy1_q == u_gate.u_cfg_tmr.copy1_q);
    assert (u_gold.u_cfg_tmr.copy2_q == u_gate.u_cfg_tmr.copy2_q);
    assert (u_gold.u_cfg_tmr.error_q == u_gate.u_cfg_tmr.error_q);
    assert (u_gold.u_counters.count_q == u_gate.u_counters.count_q);
    assert (u_gold.u_counters.events_q == u_gate.u_counters.events_q);
    assert (u_gold.u_counters.inc_q == u_gate.u_counters.inc_q);
    if (held_q && ((u_gold.state_q == ApbMask) || (u_gold.state_q == ApbRespond))) begin
      assert (psel_q && !(penable_q && pready_q));
    end
  end

  // OUTPUTS
  always_comb begin
    if (rst_ni) begin
      assert (!gold_pready_o || (gold_prdata_o == gate_prdata_o));
      assert (gold_pready_o == gate_pready_o);
      assert (gold_pslverr_o == gate_pslverr_o);
      assert (gold_cfg_o == gate_cfg_o);
      assert (gold_mask_req_o == gate_mask_req_o);
      assert (gold_census_log_pop_o == gate_census_log_pop_o);
      assert (gold_irq_o == gate_irq_o);
    end
  end

endmodule
