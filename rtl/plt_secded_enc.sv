// Hsiao (39,32) SEC-DED check bit encoder.
`include "plt_assert.svh"

module plt_secded_enc
  import plt_pkg::*;
(
    input  logic [ MaskDataW-1:0] data_i,
    output logic [MaskCheckW-1:0] check_o
);

  // H MATRIX
  // Data bit i takes the i-th weight-3 pattern of seven bits in ascending order.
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

  // CHECK BITS
  always_comb begin
    check_o = '0;
    for (int unsigned i = 0; i < MaskDataW; i++) begin
      if (data_i[i]) begin
        check_o ^= Column[i];
      end
    end
  end

  `PLT_ASSERT_STATIC(data_fits_weight_three, MaskDataW <= 35)

endmodule
