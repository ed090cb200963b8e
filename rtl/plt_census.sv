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
    output census_log_t                  census_log_o,
    input  logic                         census_log_pop_i,
    output logic                         census_log_overflow_o,
    output logic        [GlobalColW-1:0] census_col_o,
    output logic                         census_mask_o
);

  localparam int unsigned CountW = 8;
  localparam int unsigned HitDepth = 8;
  localparam int unsigned LogDepth = 16;
  localparam int unsigned WordsPerCol = NumRows / MaskDataW;
  localparam int unsigned WordIdxW = $clog2(WordsPerCol);
  localparam int unsigned PixelIdxW = $clog2(MaskDataW);
  localparam int unsigned DwellW = $bits(cfg_i.census_dwell);
  localparam logic [BinW-1:0] WaitLimit = 8'd126;  // keeps a bin inside the coverage map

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

  // INTAKE
  census_tap_t tap;
  logic tap_match;
  logic hit_push;
  logic hit_bypass;
  logic hit_in_ready;
  census_hit_t hit_in;
  logic hit_out_valid;
  census_hit_t hit_out;
  logic [$clog2(HitDepth+1)-1:0] hit_level;
  logic hit_pop;
  logic hit_flush;
  logic [BinW-1:0] wait_bins;
  logic [BinW-1:0] head_age;
  logic head_ready;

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

  // INTAKE
  // A hit waits until its bin is older than L + W, when every accept that could cover it has
  // been seen. A hit that finds the queue full is counted at once, because only a very hot
  // pixel fills it.
  assign tap = tap_i[col_q[GlobalColW-1-:RegionW]];
  assign tap_match = (state_q == CensusCount) && tap.valid && (tap.col == col_q[ColW-1:0]);
  assign hit_push = tap_match && hit_in_ready;
  assign hit_bypass = tap_match && !hit_in_ready;
  assign hit_in = '{row: tap.row, bin: tap.bin};
  assign hit_flush = (state_q == CensusIdle);

  always_comb begin
    wait_bins = BinW'(cfg_i.latency) + BinW'(cfg_i.window);
    if (wait_bins > WaitLimit) begin
      wait_bins = WaitLimit;
    end
  end

  assign head_age = tb_i.bin - hit_out.bin;
  assign head_ready = hit_out_valid && (head_age > wait_bins);
  assign hit_pop = head_ready && !hit_bypass
      && ((state_q == CensusCount) || (state_q == CensusDrain));

  plt_fifo #(
      .Width($bits(census_hit_t)),
      .Depth(HitDepth)
  ) u_hit_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (hit_flush),
      .in_valid_i (hit_push),
      .in_ready_o (hit_in_ready),
      .in_data_i  (hit_in),
      .out_valid_o(hit_out_valid),
      .out_ready_i(hit_pop),
      .out_data_o (hit_out),
      .level_o    (hit_level)
  );

  // COUNTERS
  assign count_next   = counts_q[count_row_q] + CountW'(counts_q[count_row_q] != '1);
  assign clear_counts = (state_q == CensusIdle) || (state_q == CensusNext);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= 1'b0;
      count_row_q <= '0;
      counts_q <= '0;
    end else begin
      count_valid_q <= hit_bypass || (hit_pop && !coverage_i[hit_out.bin[SlotW-1:0]]);
      count_row_q   <= hit_bypass ? tap.row : hit_out.row;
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
      hot_word[i] = counts_q[{word_q, PixelIdxW'(i)}] > cfg_i.census_threshold;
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
          if (!hit_out_valid && !count_valid_q) begin
            state_q <= CensusScan;
          end
        end
        CensusScan: begin
          hot_q   <= hot_word;
          set_q   <= hot_word;
          state_q <= (hot_word != '0) ? CensusWrite : CensusLog;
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
        CensusNext: begin
          dwell_q <= '0;
          col_q   <= (32'(col_q) == NumColumns - 1) ? '0 : col_q + 1'b1;
          state_q <= cfg_i.census_enable ? CensusCount : CensusIdle;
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

  assign unused_inputs = ^{tb_i.word_tick, tb_i.sync, tb_i.live_any, tb_i.live_max, cfg_i};

  // ASSERTIONS
  `PLT_ASSERT(bypass_only_when_full, hit_bypass |-> 32'(hit_level) == HitDepth)
  `PLT_ASSERT(write_held, write_valid_o && !write_ready_i |=> write_valid_o && $stable
                          (write_addr_o) && $stable(write_set_o))
  `PLT_ASSERT(done_after_write, write_done_i |-> state_q == CensusWait)
  `PLT_ASSERT(log_pop_when_valid, census_log_pop_i |-> log_out_valid)
  `PLT_ASSERT(log_level_bound, 32'(log_level) <= LogDepth)
  `PLT_ASSERT(column_in_range, 32'(col_q) < NumColumns)
  `PLT_ASSERT(drain_takes_no_hits, state_q != CensusCount |-> !hit_push && !hit_bypass)

endmodule
