// Byte-serial RS(255,239) parity generator for the link blocks.
`include "plt_assert.svh"

module plt_rs_enc
  import plt_pkg::*;
#(
    localparam int unsigned WordBytes = WordW / 8,
    localparam int unsigned ParityW   = RsParityBytes * 8
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,       // start a new codeword
    input  logic               word_valid_i,
    input  logic [  WordW-1:0] word_i,
    output logic               busy_o,
    output logic [ParityW-1:0] parity_o       // first parity byte in the top byte
);

  typedef logic [RsParityBytes:0][7:0] gen_poly_t;  // index is the power of x

  // GENERATOR POLYNOMIAL
  function automatic logic [7:0] times_alpha(logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? GfPoly[7:0] : 8'h00);
  endfunction

  // Product of (x + alpha^i) for i = 0 to 15. Multiplying a coefficient by alpha^i is
  // i steps of times_alpha, so no general multiplier is needed at elaboration.
  function automatic gen_poly_t generator();
    gen_poly_t poly;
    gen_poly_t shifted;
    logic [7:0] scaled;
    poly = '0;
    poly[0] = 8'h01;
    for (int unsigned i = 0; i < RsParityBytes; i++) begin
      shifted = '0;
      for (int unsigned k = 1; k <= RsParityBytes; k++) begin
        shifted[k] = poly[k-1];
      end
      for (int unsigned k = 0; k <= RsParityBytes; k++) begin
        scaled = poly[k];
        for (int unsigned n = 0; n < i; n++) begin
          scaled = times_alpha(scaled);
        end
        poly[k] = shifted[k] ^ scaled;
      end
    end
    return poly;
  endfunction

  localparam gen_poly_t GenPoly = generator();

  logic [RsParityBytes-1:0][7:0] remainder_q;
  logic [RsParityBytes-1:0][7:0] product;
  logic [WordW-1:0] shift_q;
  logic [2:0] bytes_left_q;
  logic [7:0] feedback;

  // LFSR
  assign feedback = shift_q[WordW-1-:8] ^ remainder_q[RsParityBytes-1];

  for (genvar k = 0; k < RsParityBytes; k++) begin : g_tap
    plt_gf256 #(
        .Constant(GenPoly[k])
    ) u_mul (
        .a_i      (feedback),
        .product_o(product[k])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remainder_q  <= '0;
      shift_q      <= '0;
      bytes_left_q <= '0;
    end else if (clear_i) begin
      remainder_q  <= '0;
      bytes_left_q <= '0;
    end else if (word_valid_i) begin
      shift_q      <= word_i;
      bytes_left_q <= 3'(WordBytes);
    end else if (bytes_left_q != '0) begin
      remainder_q[0] <= product[0];
      for (int unsigned k = 1; k < RsParityBytes; k++) begin
        remainder_q[k] <= remainder_q[k-1] ^ product[k];
      end
      shift_q      <= {shift_q[WordW-9:0], 8'h00};
      bytes_left_q <= bytes_left_q - 1'b1;
    end
  end

  assign busy_o   = (bytes_left_q != '0);
  assign parity_o = ParityW'(remainder_q);

  `PLT_ASSERT_STATIC(monic_generator, GenPoly[RsParityBytes] == 8'h01)
  `PLT_ASSERT(no_word_while_busy, word_valid_i |-> !busy_o)
  `PLT_ASSERT(no_clear_while_busy, clear_i |-> !busy_o)
  `PLT_ASSERT(bytes_left_in_range, bytes_left_q <= 3'(WordBytes))
  `PLT_ASSERT_KNOWN(parity_known, parity_o)

endmodule
