// Behavioural models of the ASAP7 RAM macros, with the pin names of their platform views.
module tb_ram_macro #(
    parameter integer Depth = 256,
    parameter integer Width = 32,
    parameter integer AddrW = 8
) (
    output reg  [Width-1:0] rd_out,
    input  wire [AddrW-1:0] addr_in,
    input  wire             we_in,
    input  wire [Width-1:0] wd_in,
    input  wire             clk,
    input  wire             ce_in
);

  reg [Width-1:0] mem[0:Depth-1];
  integer i;

  // An unknown enable, write enable or address wipes the whole array, as a real macro could lose
  // any word. A write leaves rd_out unknown because the macro abstract does not say what it
  // shows, and a disabled cycle holds it.
  always @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if ((ce_in !== 1'b1) || (^we_in === 1'bx) || (^addr_in === 1'bx)) begin
        for (i = 0; i < Depth; i = i + 1) mem[i] <= {Width{1'bx}};
        rd_out <= {Width{1'bx}};
      end else if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= {Width{1'bx}};
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

module fakeram7_256x32 (
    output wire [31:0] rd_out,
    input  wire [ 7:0] addr_in,
    input  wire        we_in,
    input  wire [31:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);
  tb_ram_macro #(
      .Depth(256),
      .Width(32),
      .AddrW(8)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );
endmodule

module fakeram_256x64 (
    output wire [63:0] rd_out,
    input  wire [ 7:0] addr_in,
    input  wire        we_in,
    input  wire [63:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);
  tb_ram_macro #(
      .Depth(256),
      .Width(64),
      .AddrW(8)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );
endmodule

module fakeram7_2048x39 (
    output wire [38:0] rd_out,
    input  wire [10:0] addr_in,
    input  wire        we_in,
    input  wire [38:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);
  tb_ram_macro #(
      .Depth(2048),
      .Width(39),
      .AddrW(11)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );
endmodule
