module tb_buf;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned WatchdogCycles = 600000;

  logic clk;
  logic full_done;
  logic small_done;
  int unsigned cycles;

  initial begin
    clk = 1'b0;
    cycles = 0;
    forever #1.25 clk = ~clk;
  end

  buf_env #(
      .Depth  (256),
      .Slots  (128),
      .Holds  (8),
      .Seed   (11),
      .Cycles (300000),
      .Figures(1'b1),
      .Name   ("full")
  ) u_full (
      .clk_i (clk),
      .done_o(full_done)
  );

  buf_env #(
      .Depth  (16),
      .Slots  (8),
      .Holds  (2),
      .Seed   (23),
      .Cycles (300000),
      .Figures(1'b0),
      .Name   ("small")
  ) u_small (
      .clk_i (clk),
      .done_o(small_done)
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycles);
    end
  end

  initial begin
    wait (full_done && small_done);
    $display("PASS tb_buf");
    $finish;
  end

endmodule
