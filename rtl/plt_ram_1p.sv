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

`ifdef SYNTHESIS
  // ASAP7 MACROS
  // The macros have no write mask, so narrow words are padded with zeros and the spare output
  // bits are dropped. A macro also drives rd_out on a write, and every user takes rdata_o only
  // in the cycle after its own read.
  localparam int unsigned MacroW =
      ((Depth == 256) && (Width <= 32)) ? 32 :
      ((Depth == 256) && (Width <= 64)) ? 64 :
      ((Depth == 2048) && (Width <= 39)) ? 39 : 0;

  if (MacroW != 0) begin : g_macro
    logic [MacroW-1:0] macro_wdata;
    logic [MacroW-1:0] macro_rdata;
    logic unused_rdata;

    always_comb begin
      macro_wdata = '0;
      macro_wdata[Width-1:0] = wdata_i;
    end

    if (MacroW == 32) begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (macro_wdata),
          .rd_out (macro_rdata)
      );
    end else if (MacroW == 64) begin : g_256x64
      fakeram_256x64 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (macro_wdata),
          .rd_out (macro_rdata)
      );
    end else begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (macro_wdata),
          .rd_out (macro_rdata)
      );
    end

    assign rdata_o = macro_rdata[Width-1:0];
    assign unused_rdata = ^macro_rdata;
  end else begin : g_flops
    // Small arrays, and the reduced sizes of the formal runs, stay in flops. An array that
    // fits no macro and exceeds the flow's memory limit stops synthesis there.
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
  end
`else
  // Behavioral array. Testbenches reach mem_q by name to inject errors.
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
`endif

  `PLT_ASSERT(addr_in_range, req_i |-> 32'(addr_i) < Depth, clk_i, 1'b1)

endmodule
