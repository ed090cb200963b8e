// Two-flop synchronizer for asynchronous inputs.
`include "plt_assert.svh"

module plt_sync #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  logic [Width-1:0] meta_q;
  logic [Width-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= ResetValue;
      sync_q <= ResetValue;
    end else begin
      meta_q <= d_i;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

`ifndef SYNTHESIS
  localparam int unsigned Stages = 2;
  localparam int unsigned EdgeCountW = $clog2(Stages + 1);

  // The edges since the release are counted by a flop on the same asynchronous reset, because a
  // reset pulse between two edges clears the stages although no edge samples rst_ni low.
  logic [EdgeCountW-1:0] release_edges_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_edges_q <= '0;
    end else if (release_edges_q != EdgeCountW'(Stages)) begin
      release_edges_q <= release_edges_q + 1'b1;
    end
  end

  `PLT_ASSERT(two_cycle_delay, release_edges_q == EdgeCountW'(Stages) |-> q_o == $past(d_i, Stages))
  `PLT_ASSERT(reset_value_after_reset, release_edges_q != EdgeCountW'(Stages) |-> q_o == ResetValue)
`endif

endmodule
