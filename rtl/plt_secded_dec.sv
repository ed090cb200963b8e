// Hsiao (39,32) SEC-DED decoder with single and double error flags.
`include "plt_assert.svh"

module plt_secded_dec
  import plt_pkg::*;
(
    input  logic [ MaskDataW-1:0] data_i,
    input  logic [MaskCheckW-1:0] check_i,
    output logic [ MaskDataW-1:0] data_o,
    output logic                  single_o,  // corrected, in a data or a check bit
    output logic                  double_o   // detected, data_o is not trustworthy
);

  logic [MaskCheckW-1:0] recomputed;
  logic [MaskCheckW-1:0] syndrome;
  logic [MaskDataW-1:0] flip;
  logic check_bit_error;

  // H MATRIX
  // Same columns as plt_secded_enc.
  function automatic logic [MaskDataW-1:0][MaskCheckW-1:0] build_columns();
    logic [MaskDataW-1:0][MaskCheckW-1:0] table_out;
    int unsigned found;
    table_out = '0;
    found = 0;
    for (int unsigned value = 0; value < 2 ** MaskCheckW; value++) begin
      if ($countones(value) == 3 && found < MaskDataW) begin
        table_out[found] = MaskCheckW'(value);
        found++;
      end
    end
    return table_out;
  endfunction

  localparam logic [MaskDataW-1:0][MaskCheckW-1:0] Column = build_columns();

  // SYNDROME
  plt_secded_enc u_enc (
      .data_i (data_i),
      .check_o(recomputed)
  );

  assign syndrome = recomputed ^ check_i;

  // CORRECTION
  always_comb begin
    for (int unsigned i = 0; i < MaskDataW; i++) begin
      flip[i] = (syndrome == Column[i]);
    end
  end

  assign check_bit_error = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);
  assign data_o = data_i ^ flip;
  assign single_o = check_bit_error || (|flip);
  assign double_o = (syndrome != '0) && !single_o;

  `PLT_ASSERT_STATIC(code_width, MaskCodeW == MaskDataW + MaskCheckW)

endmodule
