module tb_sync;

  localparam int unsigned Width = 3;
  localparam logic [Width-1:0] ResetValue = 3'b101;
  localparam int unsigned Steps = 20_000;
  localparam int unsigned Resets = 200;
  localparam int unsigned WatchdogCycles = 1_000_000;

  logic clk;
  logic rst_n;
  logic rst_sync_n;
  logic [Width-1:0] data;
  logic [Width-1:0] data_sync;

  int unsigned cycles;
  int unsigned errors;
  int unsigned releases_checked;
  int unsigned short_pulses;
  int unsigned words_checked;

  plt_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  plt_sync #(
      .Width     (Width),
      .ResetValue(ResetValue)
  ) u_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (data),
      .q_o   (data_sync)
  );

  // CLOCK AND WATCHDOG
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) $fatal(1, "watchdog expired");
  end

  function automatic void fail(string what);
    errors++;
    $error("%0t: %s", $time, what);
  endfunction

  // TWO-FLOP REFERENCE
  // Both outputs follow their input after exactly two rising edges out of reset, and take their
  // reset value as soon as rst_n falls, without an edge.
  logic [1:0] release_seen;
  logic [Width-1:0] data_seen[2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_seen <= '0;
      data_seen[0] <= ResetValue;
      data_seen[1] <= ResetValue;
    end else begin
      release_seen <= {release_seen[0], 1'b1};
      data_seen[0] <= data;
      data_seen[1] <= data_seen[0];
    end
  end

  // Sampled away from both edges, so the comparison never races the flops
  always @(negedge clk) begin
    if (rst_sync_n !== release_seen[1])
      fail($sformatf("rst_no %b, two edges after the release it is %b", rst_sync_n, release_seen[1]
           ));
    if (data_sync !== data_seen[1]) fail($sformatf("q_o %b, expected %b", data_sync, data_seen[1]));
    words_checked++;
  end

  // ASYNCHRONOUS ASSERTION
  // A pulse between edges is asserted and released within one clock period, so no rising edge sees
  // rst_n low. The flops must still take their reset values and restart the two-edge release.
  task automatic reset_pulse(bit between_edges);
    int unsigned offset;
    int unsigned width;
    logic [Width-1:0] first_sample;
    @(posedge clk);
    offset = between_edges ? $urandom_range(1, 7) : $urandom_range(1, 9);
    #(offset);
    rst_n = 1'b0;
    #0;
    #1;
    if (rst_sync_n !== 1'b0) fail("rst_no not low one time unit after rst_ni fell");
    if (data_sync !== ResetValue)
      fail($sformatf("q_o %b in reset, expected %b", data_sync, ResetValue));

    if (between_edges) begin
      width = $urandom_range(1, 8 - offset);
      #(width);
      if (rst_sync_n !== 1'b0) fail("rst_no high before the release");
      if (data_sync !== ResetValue)
        fail($sformatf("q_o %b in reset, expected %b", data_sync, ResetValue));
    end else begin
      repeat ($urandom_range(1, 3)) @(posedge clk);
      #($urandom_range(1, 9));
    end
    rst_n = 1'b1;

    // Release: low at the first edge, high from the second
    @(posedge clk);
    #1;
    if (rst_sync_n !== 1'b0) fail("rst_no high one edge after the release");
    if (data_sync !== ResetValue)
      fail($sformatf("q_o %b one edge after the release, expected %b", data_sync, ResetValue));
    first_sample = data_seen[0];
    @(posedge clk);
    #1;
    if (rst_sync_n !== 1'b1) fail("rst_no still low two edges after the release");
    if (data_sync !== first_sample)
      fail($sformatf("q_o %b two edges after the release, expected %b", data_sync, first_sample));
    releases_checked++;
    if (between_edges) short_pulses++;
  endtask

  // STIMULUS
  initial begin
    void'($urandom(32'h5E11C));
    cycles = 0;
    errors = 0;
    releases_checked = 0;
    short_pulses = 0;
    words_checked = 0;
    data = '0;
    rst_n = 1'b0;
    #23;
    rst_n = 1'b1;

    fork
      begin
        // Changes stay 1 to 4 time units after a falling edge, away from the rising edges
        for (int i = 0; i < Steps; i++) begin
          repeat ($urandom_range(0, 3)) @(negedge clk);
          @(negedge clk);
          #($urandom_range(1, 4));
          data = Width'($urandom);
        end
      end
      begin
        for (int i = 0; i < Resets; i++) begin
          repeat ($urandom_range(5, 60)) @(posedge clk);
          reset_pulse(i % 2 == 1);
        end
      end
    join

    if (releases_checked != Resets)
      fail($sformatf("%0d of %0d releases checked", releases_checked, Resets));
    if (short_pulses != Resets / 2)
      fail($sformatf("%0d of %0d pulses between edges checked", short_pulses, Resets / 2));
    if (errors != 0) $fatal(1, "FAIL tb_sync: %0d errors", errors);
    $display("PASS tb_sync: %0d releases (%0d after pulses between edges), %0d samples",
             releases_checked, short_pulses, words_checked);
    $finish;
  end

endmodule
