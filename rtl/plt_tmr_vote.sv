// Majority voter and load multiplexer of one copy of a triplicated register.

module plt_tmr_vote #(
    parameter int unsigned Width = 1
) (
    input  logic [2:0][Width-1:0] value_i,
    input  logic                  load_i,
    input  logic [    Width-1:0]  data_i,
`ifndef SYNTHESIS
    input  logic [    Width-1:0]  glitch_i,  // voter glitch from the testbench
`endif
    output logic [    Width-1:0]  vote_o,
    output logic [    Width-1:0]  next_o
);

  always_comb begin
    vote_o = (value_i[0] & value_i[1]) | (value_i[0] & value_i[2]) | (value_i[1] & value_i[2]);
`ifndef SYNTHESIS
    vote_o = vote_o ^ glitch_i;
`endif
  end

  assign next_o = load_i ? data_i : vote_o;

endmodule
