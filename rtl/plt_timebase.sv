// Chip time base: bin counter, word slots, tower sync and the live window.
`include "plt_assert.svh"

module plt_timebase
  import plt_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       sync_i,
    input  logic                       init_done_i,
    input  logic      [LateLimitW-1:0] late_limit_i,
    output timebase_t                  tb_o,
    output timebase_t                  tb_next_o,
    output logic      [      BinW-1:0] bin_gray_o
);

  localparam int unsigned PhaseW = $clog2(BinCycles);
  localparam int unsigned WordCountW = $clog2(WordCycles);
  localparam logic [BinW-1:0] LiveMaxLimit = BinW'(Horizon - 1);
  localparam logic [LateLimitW-1:0] DeliveryBins = LateLimitW'(50);  // 1 us port delivery limit

  `PLT_ASSERT_STATIC(bin_cycles_power_of_two, BinCycles == (1 << PhaseW))
  `PLT_ASSERT_STATIC(quarantine_fits, LateLimitW <= SinceW)

  // SYNC EDGE
  logic sync_level;
  logic sync_level_q;
  logic sync_edge;

  plt_sync u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (sync_i),
      .q_o   (sync_level)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_level_q <= 1'b0;
    end else begin
      sync_level_q <= sync_level;
    end
  end

  assign sync_edge = sync_level && !sync_level_q;

  // BIN COUNTER
  logic [PhaseW-1:0] phase_q, phase_d;
  logic [BinW-1:0] bin_d;
  logic tick_d;

  always_comb begin
    phase_d = phase_q + 1'b1;
    bin_d   = tb_o.bin;
    tick_d  = 1'b0;
    if (phase_q == PhaseW'(BinCycles - 1)) begin
      bin_d  = tb_o.bin + 1'b1;
      tick_d = 1'b1;
    end

    if (sync_edge) begin
      phase_d = '0;
      bin_d   = '0;
      tick_d  = 1'b0;
    end
  end

  // WORD SLOTS
  logic [WordCountW-1:0] word_count_q, word_count_d;
  logic word_tick_d;

  assign word_tick_d  = (word_count_q == WordCountW'(WordCycles - 1));
  assign word_count_d = word_tick_d ? '0 : word_count_q + 1'b1;

  // LIVE WINDOW
  // The count and the quarantine both restart while the ports are closed, so a hit stamped
  // before the ports opened or before a sync never reads as live. The quarantine is at least the
  // port delivery limit, because with a shorter late limit an old stamp can still arrive and read
  // as a young bin of the new count.
  logic [SinceW-1:0] since_q, since_d;
  logic [LateLimitW-1:0] quarantine_q, quarantine_d;
  logic restart;
  logic [SinceW-1:0] live_gap;
  logic live_any_d;
  logic [BinW-1:0] live_max_d;

  assign restart = sync_edge || !init_done_i;

  always_comb begin
    since_d = since_q;
    if (tick_d && (since_q != '1)) begin
      since_d = since_q + 1'b1;
    end
    quarantine_d = quarantine_q;

    if (restart) begin
      since_d      = '0;
      quarantine_d = (late_limit_i > DeliveryBins) ? late_limit_i : DeliveryBins;
    end
  end

  assign live_gap   = since_d - SinceW'(quarantine_d);
  assign live_any_d = (since_d >= SinceW'(quarantine_d));

  always_comb begin
    live_max_d = '0;
    if (live_any_d) begin
      live_max_d = (live_gap > LiveMaxLimit) ? LiveMaxLimit : live_gap;
    end
  end

  // NEXT TIME BASE
  // The units with the widest fan-out of the time base load their own copies from this value at
  // the same edge as tb_o, so their paths start at a local flop rather than at a port.
  assign tb_next_o = '{
          tick: tick_d,
          word_tick: word_tick_d,
          sync: sync_edge,
          bin: bin_d,
          live_any: live_any_d,
          live_max: live_max_d
      };

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= '0;
      word_count_q <= '0;
      since_q      <= '0;
      quarantine_q <= '1;  // nothing is live before a limit is latched
      tb_o         <= '0;
      bin_gray_o   <= '0;
    end else begin
      phase_q      <= phase_d;
      word_count_q <= word_count_d;
      since_q      <= since_d;
      quarantine_q <= quarantine_d;
      tb_o         <= tb_next_o;
      bin_gray_o   <= gray_encode(bin_d);
    end
  end

  // ASSERTIONS
  // verilog_format: off
  `PLT_ASSERT(first_bin_after_reset,
              $rose(rst_ni) ##1 (!tb_o.sync) [* BinCycles] |-> tb_o.tick)
  `PLT_ASSERT(no_early_tick_after_reset, $rose(rst_ni) |-> (!tb_o.tick) [* BinCycles])
  `PLT_ASSERT(tick_gap, tb_o.tick || tb_o.sync |=> (!tb_o.tick) [* BinCycles - 1])
  `PLT_ASSERT(tick_due,
              (tb_o.tick || tb_o.sync) ##1 (!tb_o.sync) [* BinCycles] |-> tb_o.tick)
  `PLT_ASSERT(bin_step, tb_o.tick |-> tb_o.bin == $past(tb_o.bin) + 1'b1)
  `PLT_ASSERT(bin_hold, !tb_o.tick && !tb_o.sync |-> $stable(tb_o.bin))
  `PLT_ASSERT(sync_restart, tb_o.sync |-> tb_o.bin == '0 && !tb_o.tick)
  `PLT_ASSERT(sync_latency, $rose(sync_i) |-> ##3 tb_o.sync)
  `PLT_ASSERT(sync_cause,
              tb_o.sync |-> $past(sync_i, 3) && (!$past(sync_i, 4) || !$past(rst_ni, 4)))
  `PLT_ASSERT(gray_matches_bin, bin_gray_o == gray_encode(tb_o.bin))
  `PLT_ASSERT(first_word_after_reset,
              $rose(rst_ni) |-> (!tb_o.word_tick) [* WordCycles] ##1 tb_o.word_tick)
  `PLT_ASSERT(word_period,
              tb_o.word_tick |=> (!tb_o.word_tick) [* WordCycles - 1] ##1 tb_o.word_tick)
  `PLT_ASSERT(live_max_in_horizon, tb_o.live_max <= LiveMaxLimit)
  `PLT_ASSERT(live_max_zero_when_dead, !tb_o.live_any |-> tb_o.live_max == '0)
  `PLT_ASSERT(live_starts_at_zero, $rose(tb_o.live_any) |-> tb_o.live_max == '0)
  `PLT_ASSERT(closed_ports_quarantined, !$past(init_done_i) |-> !tb_o.live_any)
  `PLT_ASSERT(quarantine_covers_delivery, quarantine_q >= DeliveryBins)
  `PLT_ASSERT(live_stays,
              $past(tb_o.live_any) && $past(init_done_i) && !tb_o.sync |-> tb_o.live_any)
  `PLT_ASSERT(live_grows,
              tb_o.tick && $past(tb_o.live_any) && $past(init_done_i)
              |-> tb_o.live_max == (($past(tb_o.live_max) == LiveMaxLimit)
                                    ? LiveMaxLimit : $past(tb_o.live_max) + 1'b1))
  `PLT_ASSERT(live_hold,
              !tb_o.tick && !tb_o.sync && $past(init_done_i)
              |-> $stable(tb_o.live_any) && $stable(tb_o.live_max))
  `PLT_ASSERT(tb_next_taken, tb_o == $past(tb_next_o))
  `PLT_ASSERT_KNOWN(tb_known, tb_o)
  // verilog_format: on

endmodule
