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
  logic disagree;
  logic error_q;

  // Assertion terms
  logic [2:0][Width-1:0] copies;
  logic [2:0][Width-1:0] reloads;
  logic [Width-1:0] copies_vote;
  logic voters_steady;

  // VOTERS AND RELOAD
  // Each copy has its own voter and load multiplexer in an instance of its own, which synthesis
  // keeps, so a transient in one voter or multiplexer can reach one copy only.
  assign value0 = copy0_q;
  assign value1 = ~copy1_q;
  assign value2 = copy2_q;

  plt_tmr_vote #(
      .Width(Width)
  ) u_vote0 (
      .value_i({value2, value1, value0}),
      .load_i (load_i),
      .data_i (data_i[0]),
      .vote_o (vote0),
      .next_o (reload0)
  );

  plt_tmr_vote #(
      .Width(Width)
  ) u_vote1 (
      .value_i({value2, value1, value0}),
      .load_i (load_i),
      .data_i (data_i[1]),
      .vote_o (vote1),
      .next_o (reload1)
  );

  plt_tmr_vote #(
      .Width(Width)
  ) u_vote2 (
      .value_i({value2, value1, value0}),
      .load_i (load_i),
      .data_i (data_i[2]),
      .vote_o (vote2),
      .next_o (reload2)
  );

  assign q_o = vote0;
  assign vote_o = {vote2, vote1, vote0};

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy0_q <= ResetValue;
    end else begin
      copy0_q <= reload0;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy1_q <= ~ResetValue;
    end else begin
      copy1_q <= ~reload1;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy2_q <= ResetValue;
    end else begin
      copy2_q <= reload2;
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
  // A copy upset shows as a copy that differs from the value it took at the last edge, and a
  // disturbed voter as one whose vote is not the majority of the copies. The checks hold off only
  // for what such an event is allowed to change.
  function automatic logic [Width-1:0] majority(logic [2:0][Width-1:0] votes);
    return (votes[0] & votes[1]) | (votes[0] & votes[2]) | (votes[1] & votes[2]);
  endfunction

  assign copies = {value2, value1, value0};
  assign reloads = {reload2, reload1, reload0};
  assign copies_vote = majority(copies);
  assign voters_steady = (vote0 == copies_vote) && (vote1 == copies_vote) && (vote2 == copies_vote);

  `PLT_ASSERT(corrected_in_one_cycle, $past(voters_steady) && (copies == $past(reloads)
                                      ) |-> !disagree)
  `PLT_ASSERT(single_upset_masked, !$past(load_i) && $past(voters_steady)
                                   && voters_steady && (majority(copies ^ $past(reloads)
                                   ) == '0) |-> $stable(q_o))
  `PLT_ASSERT(load_takes_data, $past(load_i) && $past(voters_steady) && voters_steady && (majority(
                               copies ^ $past(reloads)) == '0) |-> q_o == $past(data_i[0]))
  `PLT_ASSERT(load_takes_majority, $past(load_i) && (vote0 == copies_vote) && (copies == $past
                                   (reloads)) |-> q_o == $past(majority(data_i)))
  `PLT_ASSERT(load_copies_agree,
              load_i && voters_steady |-> (data_i[0] == data_i[1]) && (data_i[0] == data_i[2]))
  `PLT_ASSERT(error_follows_disagree, error_o == $past(disagree))
  `PLT_ASSERT_KNOWN(value_known, q_o)
  `PLT_ASSERT_KNOWN(votes_known, vote_o)

endmodule
