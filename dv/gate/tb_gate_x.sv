// Synthesized netlist started from unknown state, checked for known control outputs after reset.
`timescale 1ns / 1ps

module tb_gate_x;

  // Icarus does not read plt_pkg, so the port widths are repeated here.
  localparam integer NumRegions = 8;
  localparam integer HitW = 27;
  localparam integer BinW = 8;
  localparam integer NumCols = 256;
  localparam integer ColW = 5;
  localparam integer ChainW = 8;
  localparam integer NumLayers = 16;
  localparam integer WordW = 32;
  localparam integer ApbAddrW = 12;
  localparam integer ApbDataW = 32;

  localparam integer ResetCycles = 4;
  localparam integer SettleCycles = 8;  // reset synchronizer and output registers
  localparam integer OpenCycles = 400;  // mask initialization is 256 cycles
  localparam integer ApbWaitLimit = 100;

  // Reset values of the configuration registers, from the register map.
  localparam integer NumCfgRegs = 6;
  reg [ApbAddrW-1:0] cfg_addr[0:NumCfgRegs-1];
  reg [ApbDataW-1:0] cfg_reset[0:NumCfgRegs-1];

  initial begin
    cfg_addr[0] = 12'h000;
    cfg_reset[0] = 32'hFFFF0002;  // CTRL
    cfg_addr[1] = 12'h004;
    cfg_reset[1] = 32'h00320432;  // TRIGGER
    cfg_addr[2] = 12'h008;
    cfg_reset[2] = 32'h00100308;  // COINC
    cfg_addr[3] = 12'h00C;
    cfg_reset[3] = 32'h00C80FA0;  // THROTTLE
    cfg_addr[4] = 12'h010;
    cfg_reset[4] = 32'h00141388;  // CENSUS
    cfg_addr[5] = 12'h014;
    cfg_reset[5] = 32'h00000000;  // IRQ_ENABLE
  end

  // CHIP PORTS
  reg clk = 1'b0;
  reg rst_n;
  always #1.25 clk = ~clk;

  // Reset falls from unknown just after time 0, so that every flop sees the edge.
  initial #0.1 rst_n = 1'b0;

  wire [        NumRegions-1:0] hit_ready;
  wire [              BinW-1:0] bin_gray;
  wire [   NumRegions*ColW-1:0] cfg_col;
  wire [        NumRegions-1:0] cfg_capture;
  wire [        NumRegions-1:0] cfg_shift;
  wire [        NumRegions-1:0] cfg_update;
  wire [ NumRegions*ChainW-1:0] cfg_to_matrix;
  wire                          fast_or;
  wire                          accept_out;
  wire                          busy;
  wire [             WordW-1:0] link_data;
  wire                          link_valid;
  wire [          ApbDataW-1:0] prdata;
  wire                          pready;
  wire                          pslverr;
  wire                          irq;
  reg  [          ApbAddrW-1:0] paddr = '0;
  reg                           psel = 1'b0;
  reg                           penable = 1'b0;
  reg                           pwrite = 1'b0;

  plt_top u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .hit_valid_i  ({NumRegions{1'b0}}),
      .hit_ready_o  (hit_ready),
      .hit_i        ({NumRegions * HitW{1'b0}}),
      .bin_gray_o   (bin_gray),
      .col_or_i     ({NumCols{1'b0}}),
      .cfg_col_o    (cfg_col),
      .cfg_capture_o(cfg_capture),
      .cfg_shift_o  (cfg_shift),
      .cfg_update_o (cfg_update),
      .cfg_data_o   (cfg_to_matrix),
      .cfg_data_i   ({NumRegions * ChainW{1'b0}}),
      .fast_or_o    (fast_or),
      .layer_or_i   ({NumLayers{1'b0}}),
      .accept_i     (1'b0),
      .accept_o     (accept_out),
      .busy_o       (busy),
      .ext_busy_i   (1'b0),
      .sync_i       (1'b0),
      .chip_id_i    (8'h5C),
      .link_data_o  (link_data),
      .link_valid_o (link_valid),
      .link_ready_i (1'b1),
      .paddr_i      (paddr),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .pwdata_i     ({ApbDataW{1'b0}}),
      .pstrb_i      (4'h0),
      .pprot_i      (3'h0),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .irq_o        (irq)
  );

  // CONTROL OUTPUTS
  wire [NumRegions*(ColW+4)+BinW+6:0] control = {
    hit_ready,
    link_valid,
    busy,
    accept_out,
    fast_or,
    irq,
    pready,
    pslverr,
    cfg_capture,
    cfg_shift,
    cfg_update,
    cfg_col,
    bin_gray
  };

  integer errors = 0;
  integer cycle = 0;
  reg checking = 1'b0;

  task fail(input [8*80-1:0] what);
    begin
      errors = errors + 1;
      if (errors <= 20) $display("ERROR cycle %0d: %0s", cycle, what);
    end
  endtask

  task show_control;
    begin
      $display("  hit_ready %b link_valid %b busy %b accept_o %b fast_or %b irq %b", hit_ready,
               link_valid, busy, accept_out, fast_or, irq);
      $display("  pready %b pslverr %b cfg_capture %b cfg_shift %b cfg_update %b", pready, pslverr,
               cfg_capture, cfg_shift, cfg_update);
      $display("  cfg_col %b bin_gray %b", cfg_col, bin_gray);
    end
  endtask

  always @(negedge clk) begin
    cycle = cycle + 1;
    if (checking && ^control === 1'bx) begin
      fail("control output unknown");
      if (errors == 1) show_control;
    end
  end

  // APB READ
  task apb_read(input [ApbAddrW-1:0] addr, output [ApbDataW-1:0] data);
    integer waited;
    begin
      @(negedge clk);
      paddr = addr;
      psel = 1'b1;
      penable = 1'b0;
      @(negedge clk);
      penable = 1'b1;
      waited = 0;
      while (pready !== 1'b1 && waited < ApbWaitLimit) begin
        @(negedge clk);
        waited = waited + 1;
      end
      if (pready !== 1'b1) fail("no pready");
      if (pslverr !== 1'b0) fail("pslverr on a configuration register");
      data = prdata;
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  // SEQUENCE
  reg [ApbDataW-1:0] value;
  integer k;

  initial begin
    $display("TEST gate_x: netlist from unknown state, reset for %0d cycles", ResetCycles);
    repeat (ResetCycles) @(negedge clk);

    // Ports closed in reset
    if (hit_ready !== {NumRegions{1'b0}}) fail("hit_ready_o not low in reset");
    if (pready !== 1'b0) fail("pready_o not low in reset");
    if (link_valid !== 1'b0) fail("link_valid_o not low in reset");
    if ({cfg_capture, cfg_shift, cfg_update, cfg_col, cfg_to_matrix} !== 0)
      fail("configuration chain outputs not low in reset");
    if (errors != 0) show_control;

    rst_n = 1'b1;
    repeat (SettleCycles) @(negedge clk);
    $display("  checking control outputs from cycle %0d after reset", SettleCycles);
    checking = 1'b1;
    repeat (OpenCycles) @(negedge clk);

    // Idle chip after initialization
    if (hit_ready !== {NumRegions{1'b1}}) fail("region ports not open after mask initialization");
    if ({link_valid, busy, accept_out, fast_or, irq} !== 5'b0)
      fail("link_valid_o, busy_o, accept_o, fast_or_o or irq_o not low on an idle chip");

    for (k = 0; k < NumCfgRegs; k = k + 1) begin
      apb_read(cfg_addr[k], value);
      if (value !== cfg_reset[k]) begin
        fail("configuration register differs from its reset value");
        $display("  register %03x reads %08x, reset value %08x", cfg_addr[k], value, cfg_reset[k]);
      end
    end

    repeat (SettleCycles) @(negedge clk);
    if (errors != 0) $fatal(1, "FAIL gate_x: %0d errors", errors);
    $display("PASS gate_x: control outputs known for %0d cycles after reset", cycle - ResetCycles
                                                                           - SettleCycles);
    $finish;
  end

endmodule
