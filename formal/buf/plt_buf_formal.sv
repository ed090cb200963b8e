// Formal harness for the hit buffer at 16 entries and 8 bins.
module plt_buf_formal
  import plt_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input timebase_t                      tb_i,
    input logic          [LateLimitW-1:0] late_limit_i,
    input buf_append_t                    append_i,
    input logic                           hold_need_i,
    input logic                           walk_req_valid_i,
    input walk_request_t                  walk_req_i,
    input logic                           walk_ready_i
);

  append_status_t status;
  logic expire_late;
  logic walk_req_ready;
  logic walk_valid;
  walk_beat_t walk_beat;

  plt_buf #(
      .Depth(16),
      .Slots(8),
      .Holds(8)
  ) u_buf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tb_i            (tb_i),
      .late_limit_i    (late_limit_i),
      .append_i        (append_i),
      .status_o        (status),
      .hold_need_i     (hold_need_i),
      .expire_late_o   (expire_late),
      .walk_req_valid_i(walk_req_valid_i),
      .walk_req_i      (walk_req_i),
      .walk_req_ready_o(walk_req_ready),
      .walk_valid_o    (walk_valid),
      .walk_beat_o     (walk_beat),
      .walk_ready_i    (walk_ready_i)
  );

  // Start from reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

endmodule
