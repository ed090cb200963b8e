// Triplicated register with majority vote and reload every cycle.
`include "plt_assert.svh"

module plt_tmr_reg #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        load_i,
    input  logic [      2:0][Width-1:0] data_i,  // one load value per copy, built from vote_o
    output logic [Width-1:0]            q_o,
    output logic [      2:0][Width-1:0] vote_o,
    output logic                        error_o  // copies disagreed in the previous cycle
);

  // Copy 1 is stored inverted, which gives it its own reset value and D-input function, and the kept
  // processes stop the flop merging that would otherwise fold copies 0 and 2 together.
  (* keep *) logic [Width-1:0] copy0_q;
  (* keep *) logic [Width-1:0] copy1_q;  // inverted
  (* keep *) logic [Width-1:0] copy2_q;
  (* keep *) logic [Width-1:0] vote0;
  (* keep *) logic [Width-1:0] vote1;
  (* keep *) logic [Width-1:0] vote2;
  logic [Width-1:0] value0;
  logic [Width-1:0] value1;
  logic [Width-1:0] value2;
  logic [Width-1:0] reload0;
  logic [Width-1:0] reload1;
  logic [Width-1:0] reload2;
  logic [Width-1:0] next0;
  logic [Width-1:0] next1;
  logic [Width-1:0] next2;
  logic disagree;
  logic error_q;

  // Single-event upsets for the testbench, forced onto this net and applied at the next edge.
  // Voter glitches are forced the same way and last for the cycle they are forced in.
`ifndef SYNTHESIS
  logic [2:0][Width-1:0] upset;
  logic [2:0][Width-1:0] voter_glitch;
  assign upset = '0;
  assign voter_glitch = '0;
`endif

  // VOTERS AND RELOAD
  // Each copy has its own voter and load multiplexer in an instance of its own, which synthesis
  // keeps, so a transient in one voter or multiplexer can reach one copy only.
  assign value0 = copy0_q;
  assign value1 = ~copy1_q;
  assign value2 = copy2_q;

  plt_tmr_vote #(
      .Width(Width)
  ) u_vote0 (
      .value_i ({value2, value1, value0}),
      .load_i  (load_i),
      .data_i  (data_i[0]),
`ifndef SYNTHESIS
      .glitch_i(voter_glitch[0]),
`endif
      .vote_o  (vote0),
      .next_o  (reload0)
  );

  plt_tmr_vote #(
      .Width(Width)
  ) u_vote1 (
      .value_i ({value2, value1, value0}),
      .load_i  (load_i),
      .data_i  (data_i[1]),
`ifndef SYNTHESIS
      .glitch_i(voter_glitch[1]),
`endif
      .vote_o  (vote1),
      .next_o  (reload1)
  );

  plt_tmr_vote #(
      .Width(Width)
  ) u_vote2 (
      .value_i ({value2, value1, value0}),
      .load_i  (load_i),
      .data_i  (data_i[2]),
`ifndef SYNTHESIS
      .glitch_i(voter_glitch[2]),
`endif
      .vote_o  (vote2),
      .next_o  (reload2)
  );

  assign q_o = vote0;
  assign vote_o = {vote2, vote1, vote0};

  always_comb begin
    next0 = reload0;
    next1 = ~reload1;
    next2 = reload2;
`ifndef SYNTHESIS
    next0 = next0 ^ upset[0];
    next1 = next1 ^ upset[1];
    next2 = next2 ^ upset[2];
`endif
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy0_q <= ResetValue;
    end else begin
      copy0_q <= next0;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy1_q <= ~ResetValue;
    end else begin
      copy1_q <= next1;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy2_q <= ResetValue;
    end else begin
      copy2_q <= next2;
    end
  end

  // DISAGREEMENT
  assign disagree = |((value0 ^ value1) | (value0 ^ value2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= 1'b0;
    end else begin
      error_q <= disagree;
    end
  end

  assign error_o = error_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [Width-1:0] upset_twice;
  logic [Width-1:0] data_vote;
  logic quiet;
  assign upset_twice = (upset[0] & upset[1]) | (upset[0] & upset[2]) | (upset[1] & upset[2]);
  assign data_vote = (data_i[0] & data_i[1]) | (data_i[0] & data_i[2]) | (data_i[1] & data_i[2]);
  assign quiet = (upset == '0) && (voter_glitch == '0);

  `PLT_ASSERT(voters_agree, voter_glitch == '0 |-> (vote0 == vote1) && (vote0 == vote2))
  `PLT_ASSERT(corrected_in_one_cycle, $past(quiet) |-> !disagree)
  `PLT_ASSERT(single_upset_masked, !$past(load_i) && ($past(upset_twice) == '0) && ($past
                                   (voter_glitch) == '0) && (voter_glitch == '0) |-> $stable(q_o))
  `PLT_ASSERT(load_takes_data, $past(load_i) && $past(quiet) |-> q_o == $past(data_i[0]))
  `PLT_ASSERT(load_copies_agree,
              load_i && quiet |-> (data_i[0] == data_i[1]) && (data_i[0] == data_i[2]))
  `PLT_ASSERT(load_takes_majority, $past(load_i) && ($past(upset)
                                   == '0) && (voter_glitch == '0) |-> q_o == $past(data_vote))
  `PLT_ASSERT(error_follows_disagree, error_o == $past(disagree))
  `PLT_ASSERT_KNOWN(value_known, q_o)
`endif

endmodule
