// Equivalence of mutant M77 in plt_secded_dec.
module m77_miter
  import plt_pkg::*;
(
    input logic [ MaskDataW-1:0] data_i,
    input logic [MaskCheckW-1:0] check_i
);

  logic [MaskDataW-1:0] gold_data, gate_data;
  logic gold_single, gate_single;
  logic gold_double, gate_double;

  plt_secded_dec u_gold (
      .data_i  (data_i),
      .check_i (check_i),
      .data_o  (gold_data),
      .single_o(gold_single),
      .double_o(gold_double)
  );

  plt_secded_dec_mutant u_gate (
      .data_i  (data_i),
      .check_i (check_i),
      .data_o  (gate_data),
      .single_o(gate_single),
      .double_o(gate_double)
  );

  // OUTPUTS
  always_comb begin
    assert (gold_data == gate_data);
    assert (gold_single == gate_single);
    assert (gold_double == gate_double);
  end

endmodule
