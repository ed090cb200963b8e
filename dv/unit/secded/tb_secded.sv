module tb_secded;
  import plt_pkg::*;

  localparam int unsigned RandomWords = 3000;
  localparam int unsigned AllPairWords = 40;
  localparam int unsigned WatchdogCycles = 4_000_000;

  // Hsiao columns, weight-3 patterns in ascending order
  localparam logic [MaskCheckW-1:0] Column[MaskDataW] = '{
      7'h07,
      7'h0B,
      7'h0D,
      7'h0E,
      7'h13,
      7'h15,
      7'h16,
      7'h19,
      7'h1A,
      7'h1C,
      7'h23,
      7'h25,
      7'h26,
      7'h29,
      7'h2A,
      7'h2C,
      7'h31,
      7'h32,
      7'h34,
      7'h38,
      7'h43,
      7'h45,
      7'h46,
      7'h49,
      7'h4A,
      7'h4C,
      7'h51,
      7'h52,
      7'h54,
      7'h58,
      7'h61,
      7'h62
  };

  logic clk;
  logic [MaskDataW-1:0] enc_data;
  logic [MaskCheckW-1:0] enc_check;
  logic [MaskDataW-1:0] dec_data_in;
  logic [MaskCheckW-1:0] dec_check_in;
  logic [MaskDataW-1:0] dec_data;
  logic dec_single;
  logic dec_double;

  int unsigned cycles;
  int unsigned singles_checked;
  int unsigned doubles_checked;

  plt_secded_enc u_enc (
      .data_i (enc_data),
      .check_o(enc_check)
  );

  plt_secded_dec u_dec (
      .data_i  (dec_data_in),
      .check_i (dec_check_in),
      .data_o  (dec_data),
      .single_o(dec_single),
      .double_o(dec_double)
  );

  // CLOCK AND WATCHDOG
  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) begin
      $fatal(1, "watchdog expired");
    end
  end

  // MODEL
  function automatic logic [MaskCheckW-1:0] model_check(logic [MaskDataW-1:0] data);
    logic [MaskCheckW-1:0] check;
    check = '0;
    for (int i = 0; i < MaskDataW; i++) begin
      if (data[i]) check ^= Column[i];
    end
    return check;
  endfunction

  // Apply a codeword with the bits of flip_mask inverted and check the decoder.
  task automatic check_code(logic [MaskDataW-1:0] data, logic [MaskCodeW-1:0] flip_mask);
    int unsigned flips;
    logic [MaskCodeW-1:0] code;

    enc_data = data;
    @(posedge clk);
    if (enc_check !== model_check(data)) begin
      $fatal(1, "encoder: data %h check %h, expected %h", data, enc_check, model_check(data));
    end

    code = {model_check(data), data} ^ flip_mask;
    dec_data_in = code[MaskDataW-1:0];
    dec_check_in = code[MaskCodeW-1:MaskDataW];
    @(posedge clk);

    flips = $countones(flip_mask);
    case (flips)
      0, 1: begin
        if (dec_data !== data || dec_single !== (flips == 1) || dec_double !== 1'b0) begin
          $fatal(1, "decoder: data %h flips %h gave %h single %b double %b", data, flip_mask,
                 dec_data, dec_single, dec_double);
        end
        if (flips == 1) singles_checked++;
      end
      default: begin
        if (dec_double !== 1'b1 || dec_single !== 1'b0) begin
          $fatal(1, "decoder: double error %h on data %h not flagged (single %b double %b)",
                 flip_mask, data, dec_single, dec_double);
        end
        doubles_checked++;
      end
    endcase
  endtask

  task automatic check_word(logic [MaskDataW-1:0] data, bit all_pairs);
    check_code(data, '0);

    for (int i = 0; i < MaskCodeW; i++) begin
      check_code(data, MaskCodeW'(1) << i);
    end

    if (all_pairs) begin
      for (int i = 0; i < MaskCodeW; i++) begin
        for (int j = i + 1; j < MaskCodeW; j++) begin
          check_code(data, (MaskCodeW'(1) << i) | (MaskCodeW'(1) << j));
        end
      end
    end else begin
      for (int n = 0; n < 8; n++) begin
        int i, j;
        i = $urandom_range(MaskCodeW - 1);
        j = (i + 1 + $urandom_range(MaskCodeW - 2)) % MaskCodeW;
        check_code(data, (MaskCodeW'(1) << i) | (MaskCodeW'(1) << j));
      end
    end
  endtask

  // STIMULUS
  initial begin
    void'($urandom(32'h5ECDED));
    cycles = 0;
    singles_checked = 0;
    doubles_checked = 0;
    enc_data = '0;
    dec_data_in = '0;
    dec_check_in = '0;

    // corner words, every double error
    check_word('0, 1'b1);
    check_word('1, 1'b1);
    check_word(32'hAAAA_5555, 1'b1);
    for (int i = 0; i < MaskDataW; i++) begin
      check_word(MaskDataW'(1) << i, 1'b0);
    end

    // random words
    for (int n = 0; n < AllPairWords; n++) begin
      check_word($urandom, 1'b1);
    end
    for (int n = 0; n < RandomWords; n++) begin
      check_word($urandom, 1'b0);
    end

    $display("PASS tb_secded: %0d single and %0d double errors checked", singles_checked,
             doubles_checked);
    $finish;
  end

endmodule
