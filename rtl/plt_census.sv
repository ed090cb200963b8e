// Noise census, one global column at a time, that masks and logs hot pixels.
`include "plt_assert.svh"

module plt_census
  import plt_pkg::*;
#(
    parameter int unsigned NumColumns = NumCols  // columns visited before wrapping to 0
) (
    input logic clk_i,
    input logic rst_ni,
    input timebase_t tb_i,
    input cfg_t cfg_i,
    input logic init_done_i,

    // HITS
    input census_tap_t [NumRegions-1:0] tap_i,
    input logic        [  NumSlots-1:0] coverage_i,

    // GOLDEN MASK WRITES
    output logic                 write_valid_o,
    output logic [  RegionW-1:0] write_region_o,
    output logic [MaskAddrW-1:0] write_addr_o,
    output logic [MaskDataW-1:0] write_set_o,
    input  logic                 write_ready_i,
    input  logic                 write_done_i,

    // LOG
    output census_log_t                   census_log_o,
    input  logic                          census_log_pop_i,
    output logic                          census_log_overflow_o,
    output logic        [ GlobalColW-1:0] census_col_o,
    output logic                          census_mask_o,
    output logic        [CensusDropW-1:0] census_drops_o
);

  // The count stops at 256, one above the largest threshold, because a count that stopped at 255
  // could never exceed a threshold of 255. Its top bit alone then marks a full count.
  localparam int unsigned CountW = $bits(cfg_i.census_threshold) + 1;
  localparam logic [CountW-1:0] CountFull = {1'b1, {(CountW - 1) {1'b0}}};
  localparam int unsigned HitDepth = 8;
  localparam int unsigned DropIncW = $clog2(HitDepth + 2);
  localparam int unsigned LogDepth = 16;
  localparam int unsigned WordsPerCol = NumRows / MaskDataW;
  localparam int unsigned WordIdxW = $clog2(WordsPerCol);
  localparam int unsigned PixelIdxW = $clog2(MaskDataW);
  localparam int unsigned DwellW = $bits(cfg_i.census_dwell);

  // No accept can cover a bin older than this, whatever L and W are, so its coverage bit is final.
  // A fixed age keeps the check right across a change of L or W.
  localparam logic [BinW-1:0] FinalAge = BinW'(LatencyMax + WindowMax);

  `PLT_ASSERT_STATIC(final_age_in_horizon, LatencyMax + WindowMax + 1 < Horizon)

  typedef enum logic [2:0] {
    CensusIdle  = 3'd0,
    CensusCount = 3'd1,
    CensusDrain = 3'd2,
    CensusScan  = 3'd3,
    CensusWrite = 3'd4,
    CensusWait  = 3'd5,
    CensusLog   = 3'd6,
    CensusNext  = 3'd7
  } census_state_e;

  typedef struct packed {
    logic [RowW-1:0] row;
    logic [BinW-1:0] bin;
  } census_hit_t;

  typedef struct packed {
    logic [GlobalColW-1:0] col;
    logic [RowW-1:0] row;
  } log_entry_t;

  census_state_e state_q;
  logic [GlobalColW-1:0] col_q;
  logic [DwellW-1:0] dwell_q;
  logic [WordIdxW-1:0] word_q;
  logic [MaskDataW-1:0] hot_q;
  logic [MaskDataW-1:0] set_q;
  logic overflow_q;
  logic [NumRows-1:0][CountW-1:0] counts_q;
  logic clear_counts;
  logic census_start;

  // INTAKE
  census_tap_t tap;
  logic tap_match;
  logic [BinW-1:0] tap_age;
  logic tap_live;
  logic hit_push;
  logic tap_drop;
  logic queue_flush;

  // HIT QUEUE
  logic [HitDepth-1:0] entry_valid_q, entry_valid_d;
  census_hit_t [HitDepth-1:0] entry_q;
  logic [HitDepth-1:0][BinW-1:0] entry_age;
  logic [HitDepth-1:0] entry_stale;
  logic [HitDepth-1:0] entry_ready;
  logic [HitDepth-1:0] entry_free;
  logic [HitDepth-1:0] push_onehot;

  // CHECK
  logic [HitDepth-1:0] pick_onehot;
  logic pick_valid;
  census_hit_t pick_hit;
  logic [BinW-1:0] pick_age;
  logic pick_covered;

  // DROPS
  logic [DropIncW-1:0] drop_inc_d, drop_inc_q;
  logic [CensusDropW:0] drop_sum;
  logic [CensusDropW-1:0] drops_q;

  // COUNTING
  logic count_valid_q;
  logic [RowW-1:0] count_row_q;
  logic [CountW-1:0] count_next;

  // SCAN AND LOG
  logic [MaskDataW-1:0] hot_word;
  logic [PixelIdxW-1:0] hot_index;
  logic log_push;
  logic log_in_ready;
  log_entry_t log_in;
  logic log_out_valid;
  log_entry_t log_out;
  logic [$clog2(LogDepth+1)-1:0] log_level;

  logic unused_inputs;

  // Lowest set bit, 0 when none is set.
  function automatic logic [PixelIdxW-1:0] lowest_set(logic [MaskDataW-1:0] bits);
    logic [PixelIdxW-1:0] index;
    index = '0;
    for (int unsigned i = MaskDataW; i > 0; i--) begin
      if (bits[i-1]) begin
        index = PixelIdxW'(i - 1);
      end
    end
    return index;
  endfunction

  function automatic logic [HitDepth-1:0] lowest_onehot(logic [HitDepth-1:0] bits);
    return bits & (~bits + 1'b1);
  endfunction

  // INTAKE
  // A hit of a bin that is not live has no coverage bit of its own, and a hit that finds the
  // queue full cannot wait for one. Both are dropped uncounted, because a hit counted without
  // its own check can mask a quiet pixel inside a cluster.
  assign tap = tap_i[col_q[GlobalColW-1-:RegionW]];
  assign tap_match = (state_q == CensusCount) && tap.valid && (tap.col == col_q[ColW-1:0]);
  assign tap_age = tb_i.bin - tap.bin;
  assign tap_live = tb_i.live_any && (tap_age <= tb_i.live_max);
  assign entry_free = ~entry_valid_q;
  assign push_onehot = lowest_onehot(entry_free);
  assign hit_push = tap_match && tap_live && (entry_free != '0);
  assign tap_drop = tap_match && !hit_push;
  assign queue_flush = (state_q == CensusIdle);

  // HIT QUEUE
  // Every entry waits for its own bin to pass FinalAge and is checked then, in any order. An
  // entry whose bin stops being live before its check is dropped, so no entry outlives the
  // horizon and its coverage slot is never read for a newer bin.
  for (genvar i = 0; i < HitDepth; i++) begin : g_entry
    logic entry_live;

    assign entry_age[i] = tb_i.bin - entry_q[i].bin;
    assign entry_live = tb_i.live_any && (entry_age[i] <= tb_i.live_max);
    assign entry_stale[i] = entry_valid_q[i] && !entry_live && !queue_flush;
    assign entry_ready[i] = entry_valid_q[i] && entry_live && (entry_age[i] > FinalAge)
        && !queue_flush;

    always_ff @(posedge clk_i) begin
      if (hit_push && push_onehot[i]) begin
        entry_q[i] <= '{row: tap.row, bin: tap.bin};
      end
    end
  end

  always_comb begin
    entry_valid_d = entry_valid_q & ~entry_stale & ~pick_onehot;
    if (hit_push) begin
      entry_valid_d = entry_valid_d | push_onehot;
    end
    if (queue_flush) begin
      entry_valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
    end else begin
      entry_valid_q <= entry_valid_d;
    end
  end

  // CHECK
  assign pick_onehot = lowest_onehot(entry_ready);
  assign pick_valid  = (entry_ready != '0);

  always_comb begin
    pick_hit = '0;
    for (int unsigned i = 0; i < HitDepth; i++) begin
      if (pick_onehot[i]) begin
        pick_hit = entry_q[i];
      end
    end
  end

  assign pick_age = tb_i.bin - pick_hit.bin;
  assign pick_covered = coverage_i[pick_hit.bin[SlotW-1:0]];

  // DROPS
  // Entries flushed when the enable falls leave without a check, so they count as drops too.
  always_comb begin
    drop_inc_d = DropIncW'(tap_drop);
    for (int unsigned i = 0; i < HitDepth; i++) begin
      drop_inc_d = drop_inc_d + DropIncW'(entry_stale[i])
          + DropIncW'(queue_flush && entry_valid_q[i]);
    end
  end

  assign census_start = (state_q == CensusIdle) && cfg_i.census_enable && init_done_i;
  assign drop_sum = {1'b0, drops_q} + (CensusDropW + 1)'(drop_inc_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_inc_q <= '0;
      drops_q <= '0;
    end else begin
      drop_inc_q <= drop_inc_d;
      if (census_start) begin
        drops_q <= '0;
      end else if (drop_sum[CensusDropW]) begin
        drops_q <= '1;
      end else begin
        drops_q <= drop_sum[CensusDropW-1:0];
      end
    end
  end

  // COUNTERS
  assign count_next   = counts_q[count_row_q] + CountW'(!counts_q[count_row_q][CountW-1]);
  assign clear_counts = (state_q == CensusIdle) || (state_q == CensusNext);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= 1'b0;
      count_row_q <= '0;
      counts_q <= '0;
    end else begin
      count_valid_q <= pick_valid && !pick_covered;
      count_row_q   <= pick_hit.row;
      if (clear_counts) begin
        counts_q <= '0;
      end else if (count_valid_q) begin
        counts_q[count_row_q] <= count_next;
      end
    end
  end

  // SCAN
  always_comb begin
    for (int unsigned i = 0; i < MaskDataW; i++) begin
      hot_word[i] = counts_q[{word_q, PixelIdxW'(i)}] > CountW'(cfg_i.census_threshold);
    end
  end

  assign hot_index = lowest_set(hot_q);

  // SEQUENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CensusIdle;
      col_q   <= '0;
      dwell_q <= '0;
      word_q  <= '0;
      hot_q   <= '0;
      set_q   <= '0;
    end else begin
      case (state_q)
        CensusIdle: begin
          dwell_q <= '0;
          if (cfg_i.census_enable && init_done_i) begin
            state_q <= CensusCount;
          end
        end
        CensusCount: begin
          if (!cfg_i.census_enable) begin
            state_q <= CensusIdle;
          end else if (tb_i.tick) begin
            dwell_q <= dwell_q + 1'b1;
            if (dwell_q + 1'b1 >= cfg_i.census_dwell) begin
              state_q <= CensusDrain;
            end
          end
        end
        CensusDrain: begin
          word_q <= '0;
          if (!cfg_i.census_enable) begin
            state_q <= CensusIdle;
          end else if ((entry_valid_q == '0) && !count_valid_q) begin
            state_q <= CensusScan;
          end
        end
        CensusScan: begin
          hot_q <= hot_word;
          set_q <= hot_word;
          if (!cfg_i.census_enable) begin
            state_q <= CensusIdle;
          end else begin
            state_q <= (hot_word != '0) ? CensusWrite : CensusLog;
          end
        end
        CensusWrite: begin
          if (write_ready_i) begin
            state_q <= CensusWait;
          end
        end
        CensusWait: begin
          if (write_done_i) begin
            state_q <= CensusLog;
          end
        end
        CensusLog: begin
          if (hot_q != '0) begin
            hot_q[hot_index] <= 1'b0;
          end else if (word_q == WordIdxW'(WordsPerCol - 1)) begin
            state_q <= CensusNext;
          end else begin
            word_q  <= word_q + 1'b1;
            state_q <= CensusScan;
          end
        end
        // A census stopped during its last word keeps the column for its next dwell.
        CensusNext: begin
          dwell_q <= '0;
          if (cfg_i.census_enable) begin
            col_q   <= (32'(col_q) == NumColumns - 1) ? '0 : col_q + 1'b1;
            state_q <= CensusCount;
          end else begin
            state_q <= CensusIdle;
          end
        end
        default: state_q <= CensusIdle;
      endcase
    end
  end

  // LOG
  // The golden word is written before its pixels are logged, so a logged pixel is masked.
  assign log_push = (state_q == CensusLog) && (hot_q != '0);
  assign log_in   = '{col: col_q, row: {word_q, hot_index}};

  plt_fifo #(
      .Width($bits(log_entry_t)),
      .Depth(LogDepth)
  ) u_log_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (log_push),
      .in_ready_o (log_in_ready),
      .in_data_i  (log_in),
      .out_valid_o(log_out_valid),
      .out_ready_i(census_log_pop_i),
      .out_data_o (log_out),
      .level_o    (log_level)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= 1'b0;
    end else if (log_push && !log_in_ready) begin
      overflow_q <= 1'b1;
    end
  end

  // OUTPUTS
  assign write_valid_o = (state_q == CensusWrite);
  assign write_region_o = col_q[GlobalColW-1-:RegionW];
  assign write_addr_o = {col_q[ColW-1:0], word_q};
  assign write_set_o = set_q;
  assign census_log_o = '{valid: log_out_valid, col: log_out.col, row: log_out.row};
  assign census_log_overflow_o = overflow_q;
  assign census_col_o = col_q;
  assign census_mask_o = log_push;
  assign census_drops_o = drops_q;

  assign unused_inputs = ^{tb_i.word_tick, tb_i.sync, cfg_i};

  // ASSERTIONS
  // verilog_format: off
  `PLT_ASSERT(push_into_free_entry, hit_push |-> (push_onehot & entry_valid_q) == '0)
  `PLT_ASSERT(drop_only_when_full_or_dead, tap_drop |-> entry_valid_q == '1 || !tap_live)
  `PLT_ASSERT(one_check_per_cycle, $onehot0(pick_onehot))
  `PLT_ASSERT(check_leaves_queue, pick_valid |-> (pick_onehot & entry_valid_d) == '0)
  `PLT_ASSERT(check_own_bin,
              pick_valid |-> pick_age > FinalAge && pick_age < BinW'(Horizon) && tb_i.live_any)
  `PLT_ASSERT(count_after_own_check,
              count_valid_q |-> $past(pick_valid) && !$past(pick_covered)
                                && $past(pick_age) > FinalAge && $past(pick_age) < BinW'(Horizon)
                                && count_row_q == $past(pick_hit.row))
  `PLT_ASSERT(flush_empties_queue, queue_flush |=> entry_valid_q == '0)
  `PLT_ASSERT(flush_counted, queue_flush |-> 32'(drop_inc_d) == $countones(entry_valid_q))
  `PLT_ASSERT(disable_stops_census,
              !cfg_i.census_enable && (state_q inside {CensusCount, CensusDrain, CensusScan})
              |=> state_q == CensusIdle)
  `PLT_ASSERT(queue_idle_outside_dwell,
              !(state_q inside {CensusCount, CensusDrain}) |-> !hit_push && !tap_drop && !pick_valid)
  `PLT_ASSERT(drops_saturate, !$past(census_start) |-> drops_q >= $past(drops_q))
  `PLT_ASSERT(count_stops_when_full, count_valid_q |-> count_next != '0 && count_next <= CountFull)
  `PLT_ASSERT(write_held,
              write_valid_o && !write_ready_i |=> write_valid_o && $stable(write_addr_o)
                                                  && $stable(write_set_o))
  `PLT_ASSERT(done_after_write, write_done_i |-> state_q == CensusWait)
  `PLT_ASSERT(log_pop_when_valid, census_log_pop_i |-> log_out_valid)
  `PLT_ASSERT(log_level_bound, 32'(log_level) <= LogDepth)
  `PLT_ASSERT(column_in_range, 32'(col_q) < NumColumns)
  `PLT_ASSERT(stop_keeps_column, state_q == CensusNext && !cfg_i.census_enable |=> $stable(col_q))

  for (genvar i = 0; i < HitDepth; i++) begin : g_entry_check
    `PLT_ASSERT(entry_within_horizon,
                entry_valid_q[i] && tb_i.live_any |-> entry_age[i] <= BinW'(Horizon))
  end
  // verilog_format: on

endmodule
