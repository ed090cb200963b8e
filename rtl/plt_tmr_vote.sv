// Majority voter and load multiplexer of one copy of a triplicated register.
`include "plt_assert.svh"

module plt_tmr_vote #(
    parameter int unsigned Width = 1
) (
    input  logic [      2:0][Width-1:0] value_i,
    input  logic                        load_i,
    input  logic [Width-1:0]            data_i,
    output logic [Width-1:0]            vote_o,
    output logic [Width-1:0]            next_o
);

  assign vote_o = (value_i[0] & value_i[1]) | (value_i[0] & value_i[2]) | (value_i[1] & value_i[2]);
  assign next_o = load_i ? data_i : vote_o;

  // ASSERTIONS
  // The voter has no clock of its own, so its checks are deferred immediate assertions.
  `PLT_ASSERT_COMB(vote_follows_pair_01, &((value_i[0] ^ value_i[1]) | (vote_o ~^ value_i[0])))
  `PLT_ASSERT_COMB(vote_follows_pair_02, &((value_i[0] ^ value_i[2]) | (vote_o ~^ value_i[0])))
  `PLT_ASSERT_COMB(vote_follows_pair_12, &((value_i[1] ^ value_i[2]) | (vote_o ~^ value_i[1])))
  `PLT_ASSERT_COMB(vote_known, $isunknown(value_i) || !$isunknown(vote_o))
  `PLT_ASSERT_COMB(next_known, $isunknown({value_i, load_i, data_i}) || !$isunknown(next_o))

endmodule
