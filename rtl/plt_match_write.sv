// Frame writer: headers, sorted hit words, trailer reserve and skipped frames.
`include "plt_assert.svh"

module plt_match_write
  import plt_pkg::*;
#(
    parameter int unsigned RepeatW = EventW
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic       [          7:0] chip_id_i,
    input  logic                       item_valid_i,
    input  logic                       item_skip_i,
    input  logic       [   EventW-1:0] item_event_i,
    input  logic       [     BinW-1:0] item_end_bin_i,
    input  logic       [  WindowW-1:0] item_window_i,
    input  logic       [  RepeatW-1:0] item_repeat_i,
    output logic                       item_done_o,
    output logic                       item_skip_o,
    output logic                       entry_done_o,
    output logic       [HitCountW-1:0] hit_count_o,
    output logic       [WindowMax-1:0] truncated_o,
    input  logic                       sort_valid_i,
    input  walk_beat_t                 sort_beat_i,
    output logic                       sort_ready_o,
    output logic                       body_valid_o,
    output body_word_t                 body_o,
    input  logic                       body_ready_i
);

  localparam int unsigned WindowIdxW = $clog2(WindowMax);
  localparam int unsigned BodyW = $bits(body_word_t);
  localparam int unsigned OutDepth = 2;

  typedef enum logic [3:0] {
    WriteIdle,
    WriteHeader0,
    WriteHeader1,
    WriteHits,
    WriteReserve,
    WriteSkipTrailer,
    WriteRepeatHeader0,
    WriteRepeatHeader1,
    WriteRepeatTrailer
  } write_state_e;

  write_state_e state_q, state_d;
  logic skip_q;
  logic [EventW-1:0] event_q;
  logic [BinW-1:0] end_bin_q;
  logic [WindowW-1:0] window_q;
  logic [RepeatW-1:0] repeat_q;  // repeated frames still to write
  logic [RegionW-1:0] region_q;
  logic [BinW-1:0] bin_q;  // bin of the stream being written
  logic [WindowIdxW-1:0] bin_index_q;  // k of that bin
  logic [HitCountW-1:0] hit_count_q;
  logic [WindowMax-1:0] truncated_q;
  logic [WindowMax-1:0] window_bits;

  logic push;
  body_word_t word;
  logic out_ready;
  logic step;
  logic stream_hit;
  logic stream_end;
  logic last_word;
  logic [$clog2(OutDepth + 1)-1:0] unused_level;

  header0_t header0;
  header1_t header1;
  hit_word_t hit_word;
  trailer_t skip_trailer;

  // WORDS
  always_comb begin
    for (int k = 0; k < WindowMax; k++) begin
      window_bits[k] = (k < int'(window_q));
    end
  end

  assign header0 = '{
          kind: WordHeader,
          second: 1'b0,
          chip_id: chip_id_i,
          event_num: event_q,
          zero: '0
      };
  assign header1 = '{
          kind: WordHeader,
          second: 1'b1,
          end_bin: end_bin_q,
          window: window_q,
          zero: '0
      };
  assign hit_word = '{
          kind: WordHit,
          col: {region_q, sort_beat_i.hit.col},
          row: sort_beat_i.hit.row,
          bin: bin_q,
          tot: sort_beat_i.hit.tot
      };
  assign skip_trailer = '{
          kind: WordTrailer,
          hit_count: '0,
          truncated: window_bits,
          late: '0,
          skipped: 1'b1,
          window_unknown: (state_q == WriteRepeatTrailer)
      };

  always_comb begin
    push = 1'b0;
    word = '0;
    unique case (state_q)
      WriteHeader0, WriteRepeatHeader0: begin
        push = 1'b1;
        word.data = header0;
      end
      WriteHeader1, WriteRepeatHeader1: begin
        push = 1'b1;
        word.data = header1;
      end
      WriteHits: begin
        push = sort_valid_i && !sort_beat_i.eos;
        word.data = hit_word;
      end
      WriteReserve: begin
        push = 1'b1;
        word.reserve = 1'b1;
      end
      WriteSkipTrailer, WriteRepeatTrailer: begin
        push = 1'b1;
        word.data = skip_trailer;
      end
      WriteIdle: begin
        push = 1'b0;
      end
    endcase
  end

  assign step = push && out_ready;
  assign sort_ready_o = (state_q == WriteHits) && (sort_beat_i.eos || out_ready);
  assign stream_hit = sort_valid_i && sort_ready_o && !sort_beat_i.eos;
  assign stream_end = sort_valid_i && sort_ready_o && sort_beat_i.eos;
  assign last_word = step && (repeat_q == '0) && ((state_q == WriteReserve)
      || (state_q == WriteSkipTrailer) || (state_q == WriteRepeatTrailer));

  // SEQUENCE
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      WriteIdle: begin
        if (item_valid_i) begin
          state_d = WriteHeader0;
        end
      end
      WriteHeader0: begin
        if (step) begin
          state_d = WriteHeader1;
        end
      end
      WriteHeader1: begin
        if (step) begin
          state_d = skip_q ? WriteSkipTrailer : WriteHits;
        end
      end
      WriteHits: begin
        if (stream_end && (region_q == RegionW'(NumRegions - 1)) && (bin_index_q == '0)) begin
          state_d = WriteReserve;
        end
      end
      WriteReserve, WriteSkipTrailer, WriteRepeatTrailer: begin
        if (step) begin
          state_d = (repeat_q == '0) ? WriteIdle : WriteRepeatHeader0;
        end
      end
      WriteRepeatHeader0: begin
        if (step) begin
          state_d = WriteRepeatHeader1;
        end
      end
      WriteRepeatHeader1: begin
        if (step) begin
          state_d = WriteRepeatTrailer;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WriteIdle;
      skip_q <= 1'b0;
      event_q <= '0;
      end_bin_q <= '0;
      window_q <= '0;
      repeat_q <= '0;
      region_q <= '0;
      bin_q <= '0;
      bin_index_q <= '0;
      hit_count_q <= '0;
      truncated_q <= '0;
    end else begin
      state_q <= state_d;

      // Item fields
      if ((state_q == WriteIdle) && item_valid_i) begin
        skip_q <= item_skip_i;
        event_q <= item_event_i;
        end_bin_q <= item_end_bin_i;
        window_q <= item_window_i;
        repeat_q <= item_repeat_i;
        region_q <= '0;
        bin_q <= item_end_bin_i - BinW'(item_window_i) + 1'b1;
        bin_index_q <= WindowIdxW'(item_window_i - 1'b1);
        hit_count_q <= '0;
        truncated_q <= '0;
      end

      // Stream bookkeeping
      if (stream_hit && (hit_count_q != '1)) begin
        hit_count_q <= hit_count_q + 1'b1;
      end
      if (stream_end) begin
        if (sort_beat_i.status != WalkComplete) begin
          truncated_q[bin_index_q] <= 1'b1;
        end
        region_q <= region_q + 1'b1;
        if (region_q == RegionW'(NumRegions - 1)) begin
          bin_q <= bin_q + 1'b1;
          bin_index_q <= bin_index_q - 1'b1;
        end
      end

      // Repeated frames
      if ((state_d == WriteRepeatHeader0) && (state_q != WriteRepeatHeader0)) begin
        event_q  <= event_q + 1'b1;
        repeat_q <= repeat_q - 1'b1;
      end
    end
  end

  assign item_done_o  = last_word;
  assign item_skip_o  = skip_q;
  assign entry_done_o = step && (state_q == WriteReserve);
  assign hit_count_o  = hit_count_q;
  assign truncated_o  = truncated_q;

  // BODY OUTPUT
  plt_fifo #(
      .Width(BodyW),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (out_ready),
      .in_data_i  (word),
      .out_valid_o(body_valid_o),
      .out_ready_i(body_ready_i),
      .out_data_o (body_o),
      .level_o    (unused_level)
  );

  `PLT_ASSERT(skip_has_no_hits, state_q == WriteHits |-> !skip_q)
  `PLT_ASSERT(body_stable, body_valid_o && !body_ready_i |=> body_valid_o && $stable(body_o))
  `PLT_ASSERT(window_in_range,
              state_q != WriteIdle |-> window_q != '0 && window_q <= WindowW'(WindowMax))
  `PLT_ASSERT_KNOWN(body_valid_known, body_valid_o)

endmodule
