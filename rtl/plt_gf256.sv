// GF(2^8) multiplier by a constant, as a fixed XOR network.
`include "plt_assert.svh"

module plt_gf256
  import plt_pkg::*;
#(
    parameter logic [7:0] Constant = 8'h01
) (
    input  logic [7:0] a_i,
    output logic [7:0] product_o
);

  typedef logic [7:0][7:0] gf_matrix_t;  // [output bit][input bit]

  // MULTIPLY BY ALPHA
  function automatic logic [7:0] times_alpha(logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? GfPoly[7:0] : 8'h00);
  endfunction

  // PRODUCT MATRIX
  // Polynomial-basis multiplication reduced by the field pentanomial, after Sections 3.2 and 3.3
  // of "Novel Implementation of Finite Field Multipliers over GF(2m) for Emerging Cryptographic
  // Applications". Column j holds Constant * alpha^j, and each step to the next column is a shift
  // with a conditional XOR of the pentanomial.
  function automatic gf_matrix_t product_matrix(logic [7:0] multiplier);
    gf_matrix_t matrix;
    logic [7:0] column;
    column = multiplier;
    for (int j = 0; j < 8; j++) begin
      for (int i = 0; i < 8; i++) begin
        matrix[i][j] = column[i];
      end
      column = times_alpha(column);
    end
    return matrix;
  endfunction

  localparam gf_matrix_t Matrix = product_matrix(Constant);

  // XOR TREES
  for (genvar i = 0; i < 8; i++) begin : g_bit
    assign product_o[i] = ^(Matrix[i] & a_i);
  end

  `PLT_ASSERT_STATIC(poly_degree_8, GfPoly[8] == 1'b1 && GfPoly[0] == 1'b1)

endmodule
