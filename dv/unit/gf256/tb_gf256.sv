// Testbench of the GF(2^8) constant multipliers and the RS parity generator.
module tb_gf256;
  import plt_pkg::*;

  localparam int unsigned NumConstants = 256;
  localparam int unsigned NumMessages = 24;
  localparam int unsigned MessageWords = BlockDataWords;
  localparam int unsigned ParityW = RsParityBytes * 8;
  localparam int unsigned WatchdogCycles = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [7:0] operand;
  logic [NumConstants-1:0][7:0] product;

  logic enc_clear;
  logic enc_valid;
  logic [WordW-1:0] enc_word;
  logic enc_busy;
  logic [ParityW-1:0] enc_parity;

  logic [7:0] expected_product[NumConstants*256];
  logic [7:0] expected_generator[RsParityBytes+1];
  logic [WordW-1:0] messages[NumMessages*MessageWords];
  logic [WordW-1:0] parities[NumMessages*RsParityBytes/4];

  int seed;
  int errors = 0;
  int checks = 0;
  int cycles = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > int'(WatchdogCycles)) $fatal(1, "watchdog expired");
  end

  // EVERY CONSTANT
  for (genvar c = 0; c < NumConstants; c++) begin : g_const
    plt_gf256 #(
        .Constant(8'(c))
    ) u_mul (
        .a_i      (operand),
        .product_o(product[c])
    );
  end

  plt_rs_enc u_enc (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clear_i     (enc_clear),
      .word_valid_i(enc_valid),
      .word_i      (enc_word),
      .busy_o      (enc_busy),
      .parity_o    (enc_parity)
  );

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR %s", what);
  endtask

  // REFERENCE FILES
  task automatic load_reference();
    string src;
    string command;
    if (!$value$plusargs("src=%s", src)) $fatal(1, "+src=<dv/unit/gf256> missing");
    command = $sformatf("python3 %s/gf256_ref.py .", src);
    if ($system(command) != 0) $fatal(1, "reference script failed: %s", command);
    $readmemh("products.hex", expected_product);
    $readmemh("generator.hex", expected_generator);
    $readmemh("messages.hex", messages);
    $readmemh("parity.hex", parities);
  endtask

  // PRODUCTS
  task automatic check_products();
    for (int a = 0; a < 256; a++) begin
      operand = 8'(a);
      #1;
      for (int c = 0; c < NumConstants; c++) begin
        checks++;
        if (product[c] !== expected_product[c*256+a]) begin
          fail($sformatf(
               "%02x * %02x = %02x, expected %02x", c, a, product[c], expected_product[c*256+a]));
        end
      end
    end
  endtask

  // GENERATOR
  task automatic check_generator();
    for (int k = 0; k <= RsParityBytes; k++) begin
      checks++;
      if (u_enc.GenPoly[k] !== expected_generator[k]) begin
        fail($sformatf(
             "generator x^%0d is %02x, expected %02x", k, u_enc.GenPoly[k], expected_generator[k]));
      end
    end
  endtask

  // ENCODER
  task automatic encode(int message);
    @(negedge clk);
    enc_clear = 1'b1;
    @(negedge clk);
    enc_clear = 1'b0;
    for (int w = 0; w < MessageWords; w++) begin
      enc_valid = 1'b1;
      enc_word  = messages[message*MessageWords+w];
      @(negedge clk);
      enc_valid = 1'b0;
      enc_word  = $urandom();
      while (enc_busy) @(negedge clk);
      repeat ($urandom_range(0, 3)) @(negedge clk);
    end
    for (int p = 0; p < RsParityBytes / 4; p++) begin
      checks++;
      if (enc_parity[ParityW-1-32*p-:32] !== parities[message*RsParityBytes/4+p]) begin
        fail($sformatf(
             "message %0d parity word %0d is %08x, expected %08x",
             message,
             p,
             enc_parity[ParityW-1-32*p-:32],
             parities[message*RsParityBytes/4+p]
             ));
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 7;
    void'($urandom(seed));
    operand   = '0;
    enc_clear = 1'b0;
    enc_valid = 1'b0;
    enc_word  = '0;
    load_reference();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    check_products();
    check_generator();
    for (int m = 0; m < NumMessages; m++) begin
      encode(m);
    end

    if (errors != 0) $fatal(1, "FAIL %0d of %0d checks", errors, checks);
    $display("PASS tb_gf256: %0d checks (%0d products, generator, %0d RS messages)", checks,
             NumConstants * 256, NumMessages);
    $finish;
  end

endmodule
