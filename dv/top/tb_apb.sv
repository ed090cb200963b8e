// APB4 host, driven and sampled on the falling clock edge.
module tb_apb
  import plt_pkg::*;
  import tb_top_pkg::*;
(
    input  logic                clk_i,
    output logic [ApbAddrW-1:0] paddr_o,
    output logic                psel_o,
    output logic                penable_o,
    output logic                pwrite_o,
    output logic [ApbDataW-1:0] pwdata_o,
    output logic [         3:0] pstrb_o,
    output logic [         2:0] pprot_o,
    input  logic [ApbDataW-1:0] prdata_i,
    input  logic                pready_i,
    input  logic                pslverr_i
);

  localparam int WaitLimit = 2000;  // covers the mask initialization after a reset

  longint accesses;
  longint waits;
  int last_waited;
  bit in_transfer;
  tb_random rng;

  initial begin
    rng = new(4);
    paddr_o = '0;
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  function automatic void seed(longint value);
    rng = new(value);
  endfunction

  // IDLE BUS
  // Between transfers every signal but psel_o and penable_o carries random values, which the slave
  // must ignore.
  always @(negedge clk_i) begin
    if (!in_transfer && !psel_o) begin
      paddr_o  = ApbAddrW'(rng.next());
      pwrite_o = rng.below(2) == 1;
      pwdata_o = ApbDataW'(rng.next());
      pstrb_o  = 4'(rng.below(16));
      pprot_o  = 3'(rng.below(8));
    end
  end

  // The setup phase is the cycle in which the task is called, at a falling edge. A chained transfer
  // leaves psel_o high so that the next one starts without an idle cycle.
  task automatic transfer(input bit write, input logic [ApbAddrW-1:0] addr,
                          input logic [ApbDataW-1:0] wdata, input logic [3:0] strobe,
                          input logic [2:0] prot, input bit chained,
                          output logic [ApbDataW-1:0] rdata, output bit error, output int waited);
    waited = 0;
    in_transfer = 1'b1;
    paddr_o = addr;
    pwrite_o = write;
    pwdata_o = write ? wdata : ApbDataW'(rng.next());
    pstrb_o = write ? strobe : 4'h0;
    pprot_o = prot;
    psel_o = 1'b1;
    penable_o = 1'b0;
    @(negedge clk_i);
    penable_o = 1'b1;
    while (!pready_i) begin
      @(negedge clk_i);
      waited++;
      if (waited > WaitLimit)
        $fatal(1, "APB access to %03x got no pready in %0d cycles", addr, WaitLimit);
    end
    rdata = prdata_i;
    error = pslverr_i;
    @(negedge clk_i);
    penable_o = 1'b0;
    if (!chained) psel_o = 1'b0;
    in_transfer = 1'b0;
    accesses++;
    waits += waited;
    last_waited = waited;
  endtask

  // The protection type is ignored by the chip, so every access draws one.
  task automatic access (input bit write, input logic [ApbAddrW-1:0] addr,
                         input logic [ApbDataW-1:0] wdata, input logic [3:0] strobe,
                         output logic [ApbDataW-1:0] rdata, output bit error);
    int waited;
    transfer(write, addr, wdata, strobe, 3'(rng.below(8)), 1'b0, rdata, error, waited);
  endtask

  task automatic write(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data,
                       output bit error, input logic [3:0] strobe = 4'hF);
    logic [ApbDataW-1:0] unused;
    access (1'b1, addr, data, strobe, unused, error);
  endtask

  task automatic read(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data,
                      output bit error);
    access (1'b0, addr, '0, 4'h0, data, error);
  endtask

endmodule
