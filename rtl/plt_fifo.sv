// Synchronous FIFO with valid/ready on both sides.
`include "plt_assert.svh"

module plt_fifo #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned PtrW   = (Depth > 1) ? unsigned'($clog2(Depth)) : 1,
    localparam int unsigned LevelW = unsigned'($clog2(Depth + 1))
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  logic [ Width-1:0] in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [ Width-1:0] out_data_o,
    output logic [LevelW-1:0] level_o
);

  logic [Depth-1:0][Width-1:0] store_q;
  logic [PtrW-1:0] rd_ptr_q, rd_ptr_d;
  logic [PtrW-1:0] wr_ptr_q, wr_ptr_d;
  logic [LevelW-1:0] level_q, level_d;
  logic push, pop;

  assign in_ready_o = (level_q != LevelW'(Depth));
  assign out_valid_o = (level_q != '0);
  assign out_data_o = store_q[rd_ptr_q];
  assign level_o = level_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    rd_ptr_d = pop ? next_ptr(rd_ptr_q) : rd_ptr_q;
    wr_ptr_d = push ? next_ptr(wr_ptr_q) : wr_ptr_q;
    level_d  = level_q + LevelW'(push) - LevelW'(pop);
    if (flush_i) begin
      rd_ptr_d = '0;
      wr_ptr_d = '0;
      level_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      level_q  <= '0;
    end else begin
      rd_ptr_q <= rd_ptr_d;
      wr_ptr_q <= wr_ptr_d;
      level_q  <= level_d;
    end
  end

  // Payload needs no reset: a slot is read only after it was written.
  always_ff @(posedge clk_i) begin
    if (push) begin
      store_q[wr_ptr_q] <= in_data_i;
    end
  end

  // verilog_format: off
  `PLT_ASSERT(level_in_range, level_q <= LevelW'(Depth))
  `PLT_ASSERT(pointers_match_level, 32'(wr_ptr_q) == (32'(rd_ptr_q) + 32'(level_q)) % Depth)
  `PLT_ASSERT(level_tracks,
              $past(rst_ni) && !$past(flush_i)
              |-> level_q == $past(level_q) + LevelW'($past(push)) - LevelW'($past(pop)))
  `PLT_ASSERT_KNOWN(out_valid_known, out_valid_o)
  // verilog_format: on

endmodule
