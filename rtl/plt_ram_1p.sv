// Single-port RAM: flops up to 4,096 bits, a platform macro above.
`include "plt_assert.svh"

module plt_ram_1p #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = unsigned'($clog2(Depth))
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // Behavioral array. The synthesis flow maps arrays over 4,096 bits onto the ASAP7
  // fakeram macros (256 x 32, 256 x 64, 2048 x 39); smaller ones become flops.
  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

  `PLT_ASSERT(addr_in_range, req_i |-> 32'(addr_i) < Depth, clk_i, 1'b1)

endmodule
