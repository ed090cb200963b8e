// Stable column sort of walker streams, one stream filling while the previous one drains.
`include "plt_assert.svh"

module plt_sort
  import plt_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       flush_i,
    input  logic       in_valid_i,
    input  walk_beat_t in_beat_i,
    output logic       in_ready_o,
    output logic       out_valid_o,
    output walk_beat_t out_beat_o,
    input  logic       out_ready_i
);

  localparam int unsigned NumBuffers = 2;
  localparam int unsigned StoreDepth = BufDepth;
  localparam int unsigned IndexW = BufPtrW;
  localparam int unsigned CountW = BufCountW;
  localparam int unsigned HitW = $bits(buf_hit_t);
  localparam int unsigned BeatW = $bits(walk_beat_t);
  localparam int unsigned RecordDepth = 4;
  localparam int unsigned RecordLevelW = $clog2(RecordDepth + 1);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutLevelW = $clog2(OutDepth + 1);

  typedef logic [IndexW-1:0] index_t;
  typedef logic [RegionCols-1:0] col_mask_t;

  // One per stream, in arrival order
  typedef struct packed {
    logic filled;  // the stream has hits and holds a buffer
    logic buffer;
    walk_status_e status;
  } record_t;

  // A column list to walk, or the status beat that ends a stream
  typedef struct packed {
    logic end_of_stream;
    logic buffer;
    logic release_buffer;  // the last read of this buffer has been issued
    walk_status_e status;
    index_t head;
    index_t tail;
  } token_t;

  // BUFFERS
  logic active_q;  // low in reset, so no beat is taken then
  logic [NumBuffers-1:0] full_q;  // holds a complete stream with hits
  col_mask_t [NumBuffers-1:0] occupied_q;  // columns not yet handed to the walker
  logic [NumBuffers-1:0][CountW-1:0] count_q;
  index_t [NumBuffers-1:0][RegionCols-1:0] head_q;
  index_t [NumBuffers-1:0][RegionCols-1:0] tail_q;
  index_t [NumBuffers-1:0][StoreDepth-1:0] next_q;
  logic fill_buffer_q;
  logic [NumBuffers-1:0] release_buffer;

  // FILL SIDE
  logic fill_hit;
  logic fill_end;
  logic stream_empty;
  logic [ColW-1:0] fill_col;
  index_t fill_index;

  // STREAM RECORDS
  record_t record_in;
  record_t record;
  logic record_ready;
  logic record_valid;
  logic record_pop;
  logic [RecordLevelW-1:0] unused_record_level;

  // LIST STAGE
  logic list_buffer;
  col_mask_t lowest;
  index_t lowest_head;
  index_t lowest_tail;
  logic token_free;
  logic list_step;
  logic end_step;
  logic token_valid_q;
  token_t token_q;

  // WALK STAGE
  logic op_valid_q;
  logic op_end_q;
  logic op_buffer_q;
  walk_status_e op_status_q;
  index_t op_index_q;
  index_t op_tail_q;
  logic op_last;
  logic issue;
  logic token_take;
  logic credit;

  // READ STAGE
  logic stage_valid_q;
  logic stage_end_q;
  logic stage_buffer_q;
  walk_status_e stage_status_q;

  // STAGING STORES
  logic [NumBuffers-1:0] ram_req;
  logic [NumBuffers-1:0] ram_we;
  logic [NumBuffers-1:0] ram_read;
  index_t [NumBuffers-1:0] ram_addr;
  logic [NumBuffers-1:0][HitW-1:0] ram_rdata;

  // OUTPUT FIFO
  walk_beat_t out_data;
  logic out_in_ready;
  logic [OutLevelW-1:0] out_level;

  // FILL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // A stream without hits needs no buffer, only a record, so its status beat is taken even while
  // both buffers are full. While the fill buffer is full no hit can have been taken.
  assign stream_empty = full_q[fill_buffer_q] || (count_q[fill_buffer_q] == '0);
  assign in_ready_o = active_q && (in_beat_i.eos ? record_ready : !full_q[fill_buffer_q]);
  assign fill_hit = in_valid_i && in_ready_o && !in_beat_i.eos;
  assign fill_end = in_valid_i && in_ready_o && in_beat_i.eos;
  assign fill_col = in_beat_i.hit.col;
  assign fill_index = count_q[fill_buffer_q][IndexW-1:0];

  // Column lists carry payload only. occupied_q says which heads and tails are valid, so the
  // arrays need no reset.
  always_ff @(posedge clk_i) begin
    if (fill_hit) begin
      tail_q[fill_buffer_q][fill_col] <= fill_index;
      if (occupied_q[fill_buffer_q][fill_col]) begin
        next_q[fill_buffer_q][tail_q[fill_buffer_q][fill_col]] <= fill_index;
      end else begin
        head_q[fill_buffer_q][fill_col] <= fill_index;
      end
    end
  end

  assign record_in = '{filled: !stream_empty, buffer: fill_buffer_q, status: in_beat_i.status};

  plt_fifo #(
      .Width($bits(record_t)),
      .Depth(RecordDepth)
  ) u_records (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (fill_end),
      .in_ready_o (record_ready),
      .in_data_i  (record_in),
      .out_valid_o(record_valid),
      .out_ready_i(record_pop),
      .out_data_o (record),
      .level_o    (unused_record_level)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_buffer_q <= 1'b0;
    end else if (flush_i) begin
      fill_buffer_q <= 1'b0;
    end else if (fill_end && !stream_empty) begin
      fill_buffer_q <= !fill_buffer_q;
    end
  end

  for (genvar b = 0; b < NumBuffers; b++) begin : g_buffer
    localparam logic Buffer = (b == 1);

    assign release_buffer[b] = token_take && token_q.end_of_stream && token_q.release_buffer
        && (token_q.buffer == Buffer);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        full_q[b]     <= 1'b0;
        occupied_q[b] <= '0;
        count_q[b]    <= '0;
      end else if (flush_i) begin
        full_q[b]     <= 1'b0;
        occupied_q[b] <= '0;
        count_q[b]    <= '0;
      end else if (release_buffer[b]) begin
        full_q[b]  <= 1'b0;
        count_q[b] <= '0;
      end else if (full_q[b]) begin
        if (list_step && (list_buffer == Buffer)) begin
          occupied_q[b] <= occupied_q[b] & ~lowest;
        end
      end else if (fill_buffer_q == Buffer) begin
        if (fill_hit) begin
          occupied_q[b][fill_col] <= 1'b1;
          count_q[b] <= count_q[b] + 1'b1;
        end
        if (fill_end && !stream_empty) begin
          full_q[b] <= 1'b1;
        end
      end
    end

    assign ram_we[b]   = fill_hit && (fill_buffer_q == Buffer);
    assign ram_read[b] = issue && !op_end_q && (op_buffer_q == Buffer);
    assign ram_req[b]  = ram_we[b] || ram_read[b];
    assign ram_addr[b] = ram_we[b] ? fill_index : op_index_q;

    plt_ram_1p #(
        .Depth(StoreDepth),
        .Width(HitW)
    ) u_store (
        .clk_i  (clk_i),
        .req_i  (ram_req[b]),
        .we_i   (ram_we[b]),
        .addr_i (ram_addr[b]),
        .wdata_i(in_beat_i.hit),
        .rdata_o(ram_rdata[b])
    );

    `PLT_ASSERT(store_one_role, !(ram_we[b] && ram_read[b]))
    `PLT_ASSERT(fill_of_free_buffer, ram_we[b] |-> !full_q[b])
    `PLT_ASSERT(read_of_full_buffer, ram_read[b] |-> full_q[b])
    `PLT_ASSERT(release_of_drained_buffer, release_buffer[b] |-> full_q[b] && occupied_q[b] == '0)
  end

  // LIST STAGE
  // Takes the stream records in order and turns each into its column lists, lowest column
  // first, followed by its status beat.
  function automatic col_mask_t lowest_set(col_mask_t mask);
    col_mask_t below;
    below[0] = 1'b0;
    for (int unsigned c = 1; c < RegionCols; c++) begin
      below[c] = below[c-1] | mask[c-1];
    end
    return mask & ~below;
  endfunction

  assign list_buffer = record.buffer;
  assign lowest = lowest_set(occupied_q[list_buffer]);

  always_comb begin
    lowest_head = '0;
    lowest_tail = '0;
    for (int unsigned c = 0; c < RegionCols; c++) begin
      lowest_head |= lowest[c] ? head_q[list_buffer][c] : '0;
      lowest_tail |= lowest[c] ? tail_q[list_buffer][c] : '0;
    end
  end

  assign token_free = !token_valid_q || token_take;
  assign list_step = token_free && record_valid && record.filled && (occupied_q[list_buffer] != '0);
  assign end_step = token_free && record_valid && !list_step;
  assign record_pop = end_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_valid_q <= 1'b0;
    end else if (flush_i) begin
      token_valid_q <= 1'b0;
    end else if (list_step || end_step) begin
      token_valid_q <= 1'b1;
    end else if (token_take) begin
      token_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (list_step || end_step) begin
      token_q <= '{
          end_of_stream: end_step,
          buffer: list_buffer,
          release_buffer: end_step && record.filled,
          status: record.status,
          head: lowest_head,
          tail: lowest_tail
      };
    end
  end

  // WALK STAGE
  // One read or one status beat per cycle. The next token is taken in the cycle of the last
  // read of a list, so lists and streams follow each other without a bubble.
  assign credit = (out_level + OutLevelW'(stage_valid_q)) < OutLevelW'(OutDepth);
  assign issue = op_valid_q && credit;
  assign op_last = op_end_q || (op_index_q == op_tail_q);
  assign token_take = token_valid_q && (!op_valid_q || (issue && op_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
      stage_valid_q <= 1'b0;
    end else if (flush_i) begin
      op_valid_q <= 1'b0;
      stage_valid_q <= 1'b0;
    end else begin
      if (token_take) begin
        op_valid_q <= 1'b1;
      end else if (issue && op_last) begin
        op_valid_q <= 1'b0;
      end
      stage_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (token_take) begin
      op_end_q <= token_q.end_of_stream;
      op_buffer_q <= token_q.buffer;
      op_status_q <= token_q.status;
      op_index_q <= token_q.head;
      op_tail_q <= token_q.tail;
    end else if (issue) begin
      op_index_q <= next_q[op_buffer_q][op_index_q];
    end
    if (issue) begin
      stage_end_q <= op_end_q;
      stage_buffer_q <= op_buffer_q;
      stage_status_q <= op_status_q;
    end
  end

  // OUTPUT
  always_comb begin
    out_data = '0;
    if (stage_end_q) begin
      out_data.eos = 1'b1;
      out_data.status = stage_status_q;
    end else begin
      out_data.status = WalkComplete;
      out_data.hit = ram_rdata[stage_buffer_q];
    end
  end

  plt_fifo #(
      .Width(BeatW),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (stage_valid_q),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_beat_o),
      .level_o    (out_level)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Hits taken per stream, checked against the hits emitted before its status beat
  logic [CountW-1:0] taken_counts[$];
  logic [CountW-1:0] emitted_q;
  logic count_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_counts.delete();
      emitted_q <= '0;
      count_error_q <= 1'b0;
    end else if (flush_i) begin
      taken_counts.delete();
      emitted_q <= '0;
      count_error_q <= 1'b0;
    end else begin
      count_error_q <= 1'b0;
      if (stage_valid_q && stage_end_q) begin
        emitted_q <= '0;
        if ((taken_counts.size() == 0) || (taken_counts[0] != emitted_q)) begin
          count_error_q <= 1'b1;
        end
        if (taken_counts.size() != 0) begin
          void'(taken_counts.pop_front());
        end
      end else if (stage_valid_q) begin
        emitted_q <= emitted_q + 1'b1;
      end
      if (fill_end) begin
        taken_counts.push_back(stream_empty ? '0 : count_q[fill_buffer_q]);
      end
    end
  end

  logic in_stalled;
  logic out_stalled;
  assign in_stalled  = !flush_i && in_valid_i && !in_ready_o;
  assign out_stalled = !flush_i && out_valid_o && !out_ready_i;

  `PLT_ASSERT(every_hit_emitted, !count_error_q)
  `PLT_ASSERT(in_stable, in_stalled |=> in_valid_i && $stable(in_beat_i))
  `PLT_ASSERT(out_stable, out_stalled |=> out_valid_o && $stable(out_beat_o))
`endif

  `PLT_ASSERT(stream_fits, fill_hit |-> count_q[fill_buffer_q] < CountW'(StoreDepth))
  `PLT_ASSERT(out_fifo_room, stage_valid_q |-> out_in_ready)
  `PLT_ASSERT(record_of_full_buffer, record_valid && record.filled |-> full_q[record.buffer])
  `PLT_ASSERT(filled_record_has_lists, list_step |-> full_q[list_buffer])
  `PLT_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `PLT_ASSERT_KNOWN(in_ready_known, in_ready_o)
  logic status_beat;
  assign status_beat = stage_valid_q && stage_end_q;
  `PLT_COVER(status_beats_back_to_back, status_beat && $past(status_beat))
  `PLT_COVER(fill_while_draining, fill_hit && issue && !op_end_q)
  `PLT_COVER(empty_stream_behind_full_buffers, fill_end && full_q == '1)

endmodule
