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

  `PLT_ASSERT(two_cycle_delay, $past(rst_ni, 2) && $past(rst_ni) |-> q_o == $past(d_i, 2))
  `PLT_ASSERT(reset_value_after_reset, $rose(rst_ni) |-> q_o == ResetValue ##1 q_o == ResetValue)

endmodule
