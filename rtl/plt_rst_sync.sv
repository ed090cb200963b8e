// Reset synchronizer, asserted asynchronously and released on the clock.
`include "plt_assert.svh"

module plt_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[0], 1'b1};
    end
  end

  assign rst_no = stage_q[1];

  `PLT_ASSERT(low_in_reset, !rst_ni |-> !rst_no, clk_i, 1'b1)
  `PLT_ASSERT(release_after_two_edges, $rose(rst_ni) |-> !rst_no ##1 !rst_no ##1 rst_no)

endmodule
