// Latch sweep and column reload on one region's configuration chain.
`include "plt_assert.svh"

module plt_mask_sweep
  import plt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input logic sweep_enable_i,

    // RELOAD REQUESTS
    input col_request_t leak_i,
    input col_request_t census_i,
    input col_request_t host_i,

    // BANK READS
    output logic                 read_valid_o,
    output logic [MaskAddrW-1:0] read_addr_o,
    input  logic                 read_ready_i,
    input  logic                 read_done_i,
    input  logic [MaskDataW-1:0] read_word_i,

    // CONFIGURATION CHAIN
    output logic [  ColW-1:0] cfg_col_o,
    output logic              cfg_capture_o,
    output logic              cfg_shift_o,
    output logic              cfg_update_o,
    output logic [ChainW-1:0] cfg_data_o,
    input  logic [ChainW-1:0] cfg_data_i,

    // EVENTS
    output logic col_reload_o,
    output logic latch_mismatch_o
);

  localparam int unsigned WordsPerCol = NumRows / MaskDataW;
  localparam int unsigned WordIdxW = $clog2(WordsPerCol);
  localparam int unsigned BytesPerWord = MaskDataW / ChainW;
  localparam int unsigned ByteIdxW = $clog2(BytesPerWord);
  localparam int unsigned ShiftsPerCol = NumRows / ChainW;
  localparam int unsigned ShiftIdxW = $clog2(ShiftsPerCol);
  localparam int unsigned BufferWords = 4;
  localparam int unsigned BufferLevelW = $clog2(BufferWords + 1);
  localparam int unsigned JobDepth = 2;

  typedef struct packed {
    logic reload;
    logic [ColW-1:0] col;
  } job_t;

  typedef enum logic [1:0] {
    ChainIdle    = 2'd0,
    ChainCapture = 2'd1,
    ChainShift   = 2'd2,
    ChainFinish  = 2'd3
  } chain_state_e;

  // RELOAD SET
  logic [RegionCols-1:0] pending_q;
  logic [RegionCols-1:0] pending_set;
  logic [RegionCols-1:0] pending_above;
  logic [ColW-1:0] last_reload_q;
  logic [ColW-1:0] reload_col;

  // ISSUER
  logic issuing_q;
  logic [ColW-1:0] issue_col_q;
  logic [WordIdxW-1:0] issue_word_q;
  logic last_was_reload_q;
  logic [ColW-1:0] sweep_col_q;
  logic [BufferLevelW-1:0] buffered_q;  // words read or in flight, not yet shifted
  logic pick;
  logic pick_reload;
  job_t pick_job;
  logic read_accept;

  // JOB AND WORD QUEUES
  logic job_in_ready;
  logic job_out_valid;
  job_t job_out;
  logic job_pop;
  logic [1:0] job_level;
  logic [BufferLevelW-1:0] word_level;
  logic word_in_ready;
  logic word_out_valid;
  logic [MaskDataW-1:0] word_out;
  logic word_pop;

  // CHAIN
  chain_state_e chain_q;
  job_t chain_job_q;
  logic [ShiftIdxW-1:0] shift_count_q;
  logic mismatch_q;
  logic shift;
  logic [ChainW-1:0] golden_byte;

  // Lowest set bit, 0 when none is set.
  function automatic logic [ColW-1:0] lowest_set(logic [RegionCols-1:0] bits);
    logic [ColW-1:0] index;
    index = '0;
    for (int unsigned i = RegionCols; i > 0; i--) begin
      if (bits[i-1]) begin
        index = ColW'(i - 1);
      end
    end
    return index;
  endfunction

  // RELOAD SELECTION
  // Round robin from the column after the last reload, so that one busy column cannot
  // hold back the reloads of its neighbours.
  always_comb begin
    pending_set = '0;
    if (leak_i.valid) pending_set[leak_i.col] = 1'b1;
    if (census_i.valid) pending_set[census_i.col] = 1'b1;
    if (host_i.valid) pending_set[host_i.col] = 1'b1;
  end

  always_comb begin
    for (int unsigned i = 0; i < RegionCols; i++) begin
      pending_above[i] = pending_q[i] && (i > 32'(last_reload_q));
    end
  end

  assign reload_col = lowest_set((pending_above != '0) ? pending_above : pending_q);

  // JOB PICK
  // A reload never follows a reload while the sweep is on. A full pass then takes at most
  // two jobs per column, however many reloads are requested.
  assign pick_reload = (pending_q != '0) && (!last_was_reload_q || !sweep_enable_i);
  assign pick = init_done_i && !issuing_q && job_in_ready && (pick_reload || sweep_enable_i);
  assign pick_job = pick_reload ?
      '{reload: 1'b1, col: reload_col}
      : '{reload: 1'b0, col: sweep_col_q};

  // READ ISSUE
  assign read_valid_o = issuing_q && (buffered_q < BufferLevelW'(BufferWords));
  assign read_addr_o = {issue_col_q, issue_word_q};
  assign read_accept = read_valid_o && read_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      last_reload_q <= '0;
      issuing_q <= 1'b0;
      issue_col_q <= '0;
      issue_word_q <= '0;
      last_was_reload_q <= 1'b0;
      sweep_col_q <= '0;
      buffered_q <= '0;
    end else begin
      pending_q <= pending_q | pending_set;
      if (pick && pick_reload) begin
        pending_q[reload_col] <= pending_set[reload_col];
        last_reload_q <= reload_col;
      end

      if (pick) begin
        issuing_q <= 1'b1;
        issue_col_q <= pick_job.col;
        issue_word_q <= '0;
        last_was_reload_q <= pick_reload;
        if (!pick_reload) begin
          sweep_col_q <= sweep_col_q + 1'b1;
        end
      end else if (read_accept) begin
        issue_word_q <= issue_word_q + 1'b1;
        if (issue_word_q == WordIdxW'(WordsPerCol - 1)) begin
          issuing_q <= 1'b0;
        end
      end

      buffered_q <= buffered_q + BufferLevelW'(read_accept) - BufferLevelW'(word_pop);
    end
  end

  // QUEUES
  plt_fifo #(
      .Width($bits(job_t)),
      .Depth(JobDepth)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (pick),
      .in_ready_o (job_in_ready),
      .in_data_i  (pick_job),
      .out_valid_o(job_out_valid),
      .out_ready_i(job_pop),
      .out_data_o (job_out),
      .level_o    (job_level)
  );

  plt_fifo #(
      .Width(MaskDataW),
      .Depth(BufferWords)
  ) u_word_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_done_i),
      .in_ready_o (word_in_ready),
      .in_data_i  (read_word_i),
      .out_valid_o(word_out_valid),
      .out_ready_i(word_pop),
      .out_data_o (word_out),
      .level_o    (word_level)
  );

  // CHAIN SEQUENCE
  // The first byte shifted in ends at rows 0 to 7, and the latch byte leaving in the same
  // cycle holds the same rows, so each shift compares like with like.
  assign golden_byte = word_out[ChainW*32'(shift_count_q[ByteIdxW-1:0])+:ChainW];
  assign shift = (chain_q == ChainShift) && word_out_valid;
  assign word_pop = shift && (shift_count_q[ByteIdxW-1:0] == ByteIdxW'(BytesPerWord - 1));
  assign job_pop = job_out_valid && ((chain_q == ChainIdle) || (chain_q == ChainFinish));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= ChainIdle;
      chain_job_q <= '0;
      shift_count_q <= '0;
      mismatch_q <= 1'b0;
    end else begin
      case (chain_q)
        ChainIdle, ChainFinish: begin
          chain_q <= ChainIdle;
          if (job_pop) begin
            chain_q <= ChainCapture;
            chain_job_q <= job_out;
          end
        end
        ChainCapture: begin
          chain_q <= ChainShift;
          shift_count_q <= '0;
          mismatch_q <= 1'b0;
        end
        ChainShift: begin
          if (shift) begin
            shift_count_q <= shift_count_q + 1'b1;
            mismatch_q <= mismatch_q || (golden_byte != cfg_data_i);
            if (shift_count_q == ShiftIdxW'(ShiftsPerCol - 1)) begin
              chain_q <= ChainFinish;
            end
          end
        end
        default: chain_q <= ChainIdle;
      endcase
    end
  end

  // OUTPUTS
  assign cfg_col_o = chain_job_q.col;
  assign cfg_capture_o = (chain_q == ChainCapture);
  assign cfg_shift_o = shift;
  // The word FIFO storage has no reset, so the data lines are held low outside a shift.
  assign cfg_data_o = shift ? golden_byte : '0;
  assign cfg_update_o = (chain_q == ChainFinish) && (chain_job_q.reload || mismatch_q);
  assign col_reload_o = (chain_q == ChainFinish) && chain_job_q.reload;
  assign latch_mismatch_o = (chain_q == ChainFinish) && !chain_job_q.reload && mismatch_q;

  // ASSERTIONS
  `PLT_ASSERT(one_chain_command, $onehot0({cfg_capture_o, cfg_shift_o, cfg_update_o}))
  `PLT_ASSERT(data_low_outside_shift, !cfg_shift_o |-> cfg_data_o == '0)
  `PLT_ASSERT(column_stable, chain_q inside {ChainShift, ChainFinish} |-> $stable(cfg_col_o))
  `PLT_ASSERT(capture_starts_column, cfg_capture_o |=> chain_q == ChainShift && $stable(cfg_col_o))
  `PLT_ASSERT(full_column_shifted, chain_q == ChainFinish |-> shift_count_q == '0)
  `PLT_ASSERT(issuer_one_job_ahead, job_level <= 2'd1)
  `PLT_ASSERT(word_room, read_done_i |-> word_in_ready)
  `PLT_ASSERT(buffer_bound, buffered_q <= BufferLevelW'(BufferWords) && word_level <= buffered_q)
  `PLT_ASSERT(words_follow_jobs, word_out_valid |-> chain_q != ChainIdle || job_out_valid)
  `PLT_ASSERT(sweep_not_starved, pick && pick_reload && sweep_enable_i |-> !last_was_reload_q)

endmodule
