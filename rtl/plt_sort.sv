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
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutLevelW = $clog2(OutDepth + 1);

  typedef logic [IndexW-1:0] index_t;
  typedef logic [RegionCols-1:0] col_mask_t;

  // BUFFERS
  logic active_q;  // low in reset, so no beat is taken then
  logic [NumBuffers-1:0] full_q;  // stream complete, drain pending or running
  col_mask_t [NumBuffers-1:0] occupied_q;
  logic [NumBuffers-1:0][CountW-1:0] count_q;
  walk_status_e [NumBuffers-1:0] status_q;
  index_t [NumBuffers-1:0][RegionCols-1:0] head_q;
  index_t [NumBuffers-1:0][RegionCols-1:0] tail_q;
  index_t [NumBuffers-1:0][StoreDepth-1:0] next_q;
  logic fill_buffer_q;
  logic drain_buffer_q;

  // FILL SIDE
  logic fill_hit;
  logic fill_end;
  logic [ColW-1:0] fill_col;
  index_t fill_index;

  // DRAIN SIDE
  logic draining_q;
  col_mask_t pending_q;  // columns not yet handed to the walker
  col_mask_t lowest;
  logic list_valid_q;  // next column list, ready for the walker
  index_t list_head_q;
  index_t list_tail_q;
  index_t lowest_head;
  index_t lowest_tail;
  logic list_free;
  logic walk_valid_q;
  index_t walk_index_q;
  index_t walk_tail_q;
  logic walk_last;
  logic take_list;
  logic read_q;  // staging store read in flight
  logic issue;
  logic drain_done;
  logic push_end;

  // STAGING STORES
  logic [NumBuffers-1:0] ram_req;
  logic [NumBuffers-1:0] ram_we;
  index_t [NumBuffers-1:0] ram_addr;
  logic [NumBuffers-1:0][HitW-1:0] ram_rdata;

  // OUTPUT FIFO
  logic out_push;
  walk_beat_t out_data;
  logic out_in_ready;
  logic [OutLevelW-1:0] out_level;
  logic credit;

  // FILL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign in_ready_o = active_q && !full_q[fill_buffer_q];
  assign fill_hit   = in_valid_i && in_ready_o && !in_beat_i.eos;
  assign fill_end   = in_valid_i && in_ready_o && in_beat_i.eos;
  assign fill_col   = in_beat_i.hit.col;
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
    if (fill_end) begin
      status_q[fill_buffer_q] <= in_beat_i.status;
    end
  end

  for (genvar b = 0; b < NumBuffers; b++) begin : g_buffer
    localparam logic Buffer = (b == 1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        full_q[b]     <= 1'b0;
        occupied_q[b] <= '0;
        count_q[b]    <= '0;
      end else if (flush_i) begin
        full_q[b]     <= 1'b0;
        occupied_q[b] <= '0;
        count_q[b]    <= '0;
      end else if (push_end && (drain_buffer_q == Buffer)) begin
        full_q[b]     <= 1'b0;
        occupied_q[b] <= '0;
        count_q[b]    <= '0;
      end else if (fill_buffer_q == Buffer) begin
        if (fill_hit) begin
          occupied_q[b][fill_col] <= 1'b1;
          count_q[b] <= count_q[b] + 1'b1;
        end
        if (fill_end) begin
          full_q[b] <= 1'b1;
        end
      end
    end

    assign ram_we[b]   = fill_hit && (fill_buffer_q == Buffer);
    assign ram_req[b]  = ram_we[b] || (issue && (drain_buffer_q == Buffer));
    assign ram_addr[b] = ram_we[b] ? fill_index : walk_index_q;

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

    `PLT_ASSERT(store_one_role, !(ram_we[b] && issue && (drain_buffer_q == Buffer)))
  end

  // LOWEST PENDING COLUMN
  function automatic col_mask_t lowest_set(col_mask_t mask);
    col_mask_t below;
    below[0] = 1'b0;
    for (int unsigned c = 1; c < RegionCols; c++) begin
      below[c] = below[c-1] | mask[c-1];
    end
    return mask & ~below;
  endfunction

  assign lowest = lowest_set(pending_q);

  always_comb begin
    lowest_head = '0;
    lowest_tail = '0;
    for (int unsigned c = 0; c < RegionCols; c++) begin
      lowest_head |= lowest[c] ? head_q[drain_buffer_q][c] : '0;
      lowest_tail |= lowest[c] ? tail_q[drain_buffer_q][c] : '0;
    end
  end

  // WALKER
  // The next column list waits in list_head_q and list_tail_q, so the walker moves from the tail
  // of one list to the head of the next without a bubble.
  assign credit = (out_level + OutLevelW'(read_q)) < OutLevelW'(OutDepth);
  assign issue = walk_valid_q && credit;
  assign walk_last = (walk_index_q == walk_tail_q);
  assign take_list = list_valid_q && (!walk_valid_q || (issue && walk_last));
  assign list_free = !list_valid_q || take_list;
  assign drain_done = draining_q && (pending_q == '0) && !list_valid_q && !walk_valid_q && !read_q;
  assign push_end = drain_done && out_in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_buffer_q  <= 1'b0;
      drain_buffer_q <= 1'b0;
      draining_q     <= 1'b0;
      pending_q      <= '0;
      list_valid_q   <= 1'b0;
      walk_valid_q   <= 1'b0;
      read_q         <= 1'b0;
    end else if (flush_i) begin
      fill_buffer_q  <= 1'b0;
      drain_buffer_q <= 1'b0;
      draining_q     <= 1'b0;
      pending_q      <= '0;
      list_valid_q   <= 1'b0;
      walk_valid_q   <= 1'b0;
      read_q         <= 1'b0;
    end else begin
      read_q <= issue;

      if (fill_end) begin
        fill_buffer_q <= !fill_buffer_q;
      end

      if (!draining_q && full_q[drain_buffer_q]) begin
        draining_q <= 1'b1;
        pending_q  <= occupied_q[drain_buffer_q];
      end else if (push_end) begin
        draining_q     <= 1'b0;
        drain_buffer_q <= !drain_buffer_q;
      end

      if (draining_q && list_free) begin
        list_valid_q <= (pending_q != '0);
        pending_q    <= pending_q & ~lowest;
      end

      if (take_list) begin
        walk_valid_q <= 1'b1;
      end else if (issue && walk_last) begin
        walk_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (draining_q && list_free) begin
      list_head_q <= lowest_head;
      list_tail_q <= lowest_tail;
    end
    if (take_list) begin
      walk_index_q <= list_head_q;
      walk_tail_q  <= list_tail_q;
    end else if (issue) begin
      walk_index_q <= next_q[drain_buffer_q][walk_index_q];
    end
  end

  // OUTPUT
  assign out_push = read_q || push_end;

  always_comb begin
    out_data = '0;
    if (read_q) begin
      out_data.status = WalkComplete;
      out_data.hit = ram_rdata[drain_buffer_q];
    end else begin
      out_data.eos = 1'b1;
      out_data.status = status_q[drain_buffer_q];
    end
  end

  plt_fifo #(
      .Width(BeatW),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_beat_o),
      .level_o    (out_level)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [CountW-1:0] emitted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emitted_q <= '0;
    end else if (flush_i || push_end) begin
      emitted_q <= '0;
    end else if (read_q) begin
      emitted_q <= emitted_q + 1'b1;
    end
  end

  logic in_stalled;
  logic out_stalled;
  assign in_stalled  = !flush_i && in_valid_i && !in_ready_o;
  assign out_stalled = !flush_i && out_valid_o && !out_ready_i;

  `PLT_ASSERT(every_hit_emitted, push_end |-> emitted_q == count_q[drain_buffer_q])
  `PLT_ASSERT(in_stable, in_stalled |=> in_valid_i && $stable(in_beat_i))
  `PLT_ASSERT(out_stable, out_stalled |=> out_valid_o && $stable(out_beat_o))
`endif

  `PLT_ASSERT(stream_fits, fill_hit |-> count_q[fill_buffer_q] < CountW'(StoreDepth))
  `PLT_ASSERT(out_fifo_room, out_push |-> out_in_ready)
  `PLT_ASSERT(drain_of_full_buffer, draining_q |-> full_q[drain_buffer_q])
  `PLT_ASSERT(fill_of_free_buffer, fill_hit |-> !full_q[fill_buffer_q])
  `PLT_ASSERT(list_in_drain, list_valid_q || walk_valid_q |-> draining_q)
  `PLT_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `PLT_ASSERT_KNOWN(in_ready_known, in_ready_o)

endmodule
