// Region port capture: Gray decode, golden-mask check and append to the hit buffer.
`include "plt_assert.svh"

// The time base port is unused because plt_buf makes every late decision.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on

module plt_cap
  import plt_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input  timebase_t                    tb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         init_done_i,
    input  logic                         hit_valid_i,
    output logic                         hit_ready_o,
    input  port_hit_t                    hit_i,
    output mask_lookup_t                 lookup_o,
    input  logic         [MaskDataW-1:0] lookup_word_i,
    output col_request_t                 reload_o,
    output buf_append_t                  append_o,
    output census_tap_t                  tap_o,
    output logic                         masked_o
);

  localparam int unsigned MaskBitW = $clog2(MaskDataW);

  `PLT_ASSERT_STATIC(lookup_latency_fits, CapLatency == MaskLookupLatency + 2)
  `PLT_ASSERT_STATIC(word_covers_row_group, MaskAddrW == ColW + RowW - MaskBitW)

  // PORT
  // Ready drops for the cycle after every transfer, which holds the matrix to one hit per
  // two cycles, so the mask bank sees at most one lookup per two cycles.
  logic ready_q;
  logic transfer;

  assign hit_ready_o = ready_q && init_done_i;
  assign transfer    = hit_valid_i && hit_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= init_done_i && !transfer;
    end
  end

  // LOOKUP STAGE
  logic lookup_valid_q;
  port_hit_t lookup_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= transfer;
    end
  end

  always_ff @(posedge clk_i) begin
    if (transfer) begin
      lookup_hit_q <= hit_i;
    end
  end

  assign lookup_o.valid = lookup_valid_q;
  assign lookup_o.addr  = {lookup_hit_q.col, lookup_hit_q.row[RowW-1:MaskBitW]};

  // WAIT STAGE
  logic wait_valid_q;
  buf_hit_t wait_hit_q;
  logic [BinW-1:0] wait_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q <= 1'b0;
    end else begin
      wait_valid_q <= lookup_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_q) begin
      wait_hit_q.col <= lookup_hit_q.col;
      wait_hit_q.row <= lookup_hit_q.row;
      wait_hit_q.tot <= lookup_hit_q.tot;
      wait_bin_q     <= gray_decode(lookup_hit_q.bin_gray);
    end
  end

  // CHECK STAGE
  logic check_valid_q;
  buf_hit_t check_hit_q;
  logic [BinW-1:0] check_bin_q;
  logic mask_bit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= wait_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wait_valid_q) begin
      check_hit_q <= wait_hit_q;
      check_bin_q <= wait_bin_q;
    end
  end

  assign mask_bit = lookup_word_i[check_hit_q.row[MaskBitW-1:0]];

  // APPEND OR DROP
  logic append_valid_q;
  logic masked_q;
  buf_hit_t out_hit_q;
  logic [BinW-1:0] out_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      append_valid_q <= 1'b0;
      masked_q       <= 1'b0;
    end else begin
      append_valid_q <= check_valid_q && !mask_bit;
      masked_q       <= check_valid_q && mask_bit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_valid_q) begin
      out_hit_q <= check_hit_q;
      out_bin_q <= check_bin_q;
    end
  end

  assign append_o.valid = append_valid_q;
  assign append_o.bin   = out_bin_q;
  assign append_o.hit   = out_hit_q;

  assign tap_o.valid    = append_valid_q;
  assign tap_o.col      = out_hit_q.col;
  assign tap_o.row      = out_hit_q.row;
  assign tap_o.bin      = out_bin_q;

  assign reload_o.valid = masked_q;
  assign reload_o.col   = out_hit_q.col;
  assign masked_o       = masked_q;

  // ASSERTIONS
  // verilog_format: off
  `PLT_ASSERT(ready_needs_init, hit_ready_o |-> init_done_i)
  `PLT_ASSERT(ready_low_after_transfer, transfer |=> !hit_ready_o)
  `PLT_ASSERT(ready_closed_after_reset, $rose(rst_ni) |-> !hit_ready_o)
  `PLT_ASSERT(lookup_per_transfer, lookup_o.valid == $past(transfer))
  `PLT_ASSERT(lookup_address,
              transfer |=> lookup_o.addr == {$past(hit_i.col), $past(hit_i.row[RowW-1:MaskBitW])})
  `PLT_ASSERT(lookup_spacing, lookup_o.valid |=> !lookup_o.valid)
  `PLT_ASSERT(one_outcome, transfer |-> ##CapLatency (append_o.valid != masked_o))
  `PLT_ASSERT(outcome_cause, append_o.valid || masked_o |-> $past(transfer, CapLatency))
  `PLT_ASSERT(append_contents,
              append_o.valid
              |-> append_o.bin == gray_decode($past(hit_i.bin_gray, CapLatency))
                  && append_o.hit.col == $past(hit_i.col, CapLatency)
                  && append_o.hit.row == $past(hit_i.row, CapLatency)
                  && append_o.hit.tot == $past(hit_i.tot, CapLatency))
  `PLT_ASSERT(append_spacing, append_o.valid |=> !append_o.valid)
  `PLT_ASSERT(tap_follows_append,
              tap_o.valid == append_o.valid
              && (!tap_o.valid || (tap_o.col == append_o.hit.col && tap_o.row == append_o.hit.row
                                   && tap_o.bin == append_o.bin)))
  `PLT_ASSERT(reload_per_masked_hit,
              reload_o.valid == masked_o
              && (!masked_o || reload_o.col == $past(hit_i.col, CapLatency)))
  `PLT_ASSERT_KNOWN(ready_known, hit_ready_o)
  `PLT_ASSERT_KNOWN(lookup_valid_known, lookup_o.valid)
  `PLT_ASSERT_KNOWN(append_valid_known, append_o.valid)
  `PLT_ASSERT_KNOWN(masked_known, masked_o)
  `PLT_ASSERT(mask_bit_known, check_valid_q |-> !$isunknown(mask_bit))
  // verilog_format: on

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
