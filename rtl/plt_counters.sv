// Saturating event counters for the host registers.
`include "plt_assert.svh"

module plt_counters
  import plt_pkg::*;
  import plt_reg_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  count_event_t                                 events_i,
    input  logic                                         tmr_error_i,  // registered already
    input  logic         [NumCounters-1:0]               clear_i,
    output logic         [NumCounters-1:0][CounterW-1:0] count_o
);

  localparam int unsigned IncW = $clog2(NumRegions + 1);

  count_event_t events_q;
  logic [NumCounters-1:0][IncW-1:0] inc_d;
  logic [NumCounters-1:0][IncW-1:0] inc_q;
  logic [NumCounters-1:0][CounterW-1:0] count_q;

  function automatic logic [IncW-1:0] ones(logic [NumRegions-1:0] bits);
    logic [IncW-1:0] total;
    total = '0;
    for (int unsigned i = 0; i < NumRegions; i++) begin
      total = total + IncW'(bits[i]);
    end
    return total;
  endfunction

  // EVENT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= events_i;
    end
  end

  // INCREMENTS
  always_comb begin
    inc_d = '0;
    inc_d[CntHitStored] = ones(events_q.hit_stored);
    inc_d[CntHitOverflow] = ones(events_q.hit_overflow);
    inc_d[CntHitLate] = ones(events_q.hit_late);
    inc_d[CntHitMasked] = ones(events_q.hit_masked);
    inc_d[CntColReload] = ones(events_q.col_reload);
    inc_d[CntLatchMismatch] = ones(events_q.latch_mismatch);
    inc_d[CntEccCorrected] = ones(events_q.ecc_corrected);
    inc_d[CntEccUncorrectable] = ones(events_q.ecc_uncorrectable);
    inc_d[CntCensusMask] = IncW'(events_q.census_mask);
    inc_d[CntAccept] = IncW'(events_q.accept);
    inc_d[CntVeto] = IncW'(events_q.veto);
    inc_d[CntSkipped] = IncW'(events_q.skipped);
    inc_d[CntFrame] = IncW'(events_q.frame);
    inc_d[CntTmr] = IncW'(tmr_error_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q <= '0;
    end else begin
      inc_q <= inc_d;
    end
  end

  // SATURATING ADD
  // A clear keeps the increment that reaches the counter in the same cycle, so no event is lost.
  for (genvar k = 0; k < NumCounters; k++) begin : g_count
    logic [CounterW:0] sum;

    assign sum = {1'b0, count_q[k]} + (CounterW + 1)'(inc_q[k]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[k] <= CounterReset;
      end else if (clear_i[k]) begin
        count_q[k] <= CounterW'(inc_q[k]);
      end else if (sum[CounterW]) begin
        count_q[k] <= '1;
      end else begin
        count_q[k] <= sum[CounterW-1:0];
      end
    end

    `PLT_ASSERT(never_decreases, !$past(clear_i[k]) |-> count_q[k] >= $past(count_q[k]))
  end

  assign count_o = count_q;

  // ASSERTIONS
  `PLT_ASSERT_KNOWN(count_known, count_q)
  `PLT_ASSERT_STATIC(counter_width, CounterW == ApbDataW)

endmodule
