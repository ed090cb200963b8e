// Window close, reads, holds and trailer seal around the trigger queue.
`include "plt_assert.svh"

module plt_match
  import plt_pkg::*;
#(
    parameter int unsigned QueueDepth = plt_pkg::QueueDepth,
    parameter int unsigned SkipDepth  = plt_pkg::SkipDepth
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  timebase_t                       tb_next_i,
    input  cfg_t                            cfg_i,
    input  logic          [            7:0] chip_id_i,
    input  accept_t                         accept_i,
    input  logic                            accept_vetoed_i,   // accept_i edge vetoed upstream
    output logic                            queue_high_o,
    output logic          [QueueLevelW-1:0] queue_level_o,
    output logic                            accept_room_o,
    output logic          [ NumRegions-1:0] hold_need_o,
    input  logic          [ NumRegions-1:0] expire_late_i,
    output logic          [ NumRegions-1:0] walk_req_valid_o,
    output walk_request_t [ NumRegions-1:0] walk_req_o,
    input  logic          [ NumRegions-1:0] walk_req_ready_i,
    input  logic          [ NumRegions-1:0] walk_valid_i,
    input  walk_beat_t    [ NumRegions-1:0] walk_beat_i,
    output logic          [ NumRegions-1:0] walk_ready_o,
    output logic                            body_valid_o,
    output body_word_t                      body_o,
    input  logic                            body_ready_i,
    output logic                            seal_valid_o,
    output logic          [      WordW-1:0] seal_data_o,
    input  logic                            seal_ready_i,
    output logic          [   NumSlots-1:0] coverage_o,
    output logic                            skipped_o,
    output logic                            frame_o
);

  localparam int unsigned AgeW = 9;  // bins since E, saturating
  localparam int unsigned OffsetW = AgeW + 1;
  localparam int unsigned QueueIdxW = $clog2(QueueDepth);
  localparam int unsigned RepeatW = EventW;
  localparam int unsigned WindowIdxW = $clog2(WindowMax);
  localparam int unsigned SettleCycles = 3;
  localparam int unsigned SettleW = 2;
  localparam int unsigned FramePendingW = 3;

  typedef logic [AgeW-1:0] age_t;
  typedef logic [WindowMax-1:0] bin_mask_t;

  function automatic bin_mask_t window_mask(logic [WindowW-1:0] window);
    bin_mask_t mask;
    for (int k = 0; k < WindowMax; k++) begin
      mask[k] = (k < int'(window));
    end
    return mask;
  endfunction

  function automatic age_t age_increment(age_t age);
    return (age == '1) ? age : age + 1'b1;
  endfunction

  // TIME BASE
  timebase_t tb_q;

  // TRIGGER QUEUE
  queued_accept_t accept_q;
  logic alloc_entry;
  logic [QueueIdxW-1:0] head_q, tail_q, write_q;
  logic [QueueDepth-1:0] valid_q;
  entry_window_t [QueueDepth-1:0] info_q;
  logic [QueueDepth-1:0] sync_entries;

  // ENTRY WINDOWS
  logic [QueueDepth-1:0] closed_q, closed_d;
  logic [QueueDepth-1:0] fetched_q, fetched_d;
  age_t [QueueDepth-1:0] age_q, age_d;
  bin_mask_t [QueueDepth-1:0] lost_q, lost_d;  // never requested
  bin_mask_t [QueueDepth-1:0] truncated_q, truncated_d;  // from stream status
  bin_mask_t [QueueDepth-1:0] late_q, late_d;
  bin_mask_t [QueueDepth-1:0] expiring_q, expiring_d;  // bin of age 127
  logic [QueueDepth-1:0][HitCountW-1:0] hit_count_q, hit_count_d;
  logic [QueueIdxW-1:0] fetch_q;

  // WRITER ITEMS
  logic item_valid;
  logic item_skip;
  logic [EventW-1:0] item_event;
  logic [BinW-1:0] item_end_bin;
  logic [WindowW-1:0] item_window;
  logic [RepeatW-1:0] item_repeat;
  logic item_done;
  logic item_done_skip;
  logic entry_done;
  logic [HitCountW-1:0] entry_hit_count;
  bin_mask_t entry_truncated;

  // SYNC
  bin_mask_t [QueueDepth-1:0] young;
  bin_mask_t [QueueDepth-1:0] completed;
  bin_mask_t delivered_all;

  // FETCH
  logic fetch_active;
  logic fetch_done;
  logic [SettleW-1:0] settle_q;
  logic [NumRegions-1:0][WindowMax-1:0] delivered;
  logic signed [QueueDepth-1:0][OffsetW-1:0] offset_q;
  logic [QueueDepth-1:0] younger_q;
  bin_mask_t last_q;
  bin_mask_t last_d;
  bin_mask_t last_fetch;
  bin_claim_t claim_q;  // window of the entry allocated in the previous cycle
  bin_claim_t claim_past_q;

  // HOLD REQUESTS
  logic [NumRegions-1:0] hold_need_q, hold_need_d;

  // SEAL
  logic [QueueLevelW-1:0] reserved_q;
  logic seal_valid_q;
  trailer_t seal_data_q;
  logic seal_ready_entry;
  logic seal_done;
  logic body_done;
  logic body_reserve_done;
  logic body_trailer_done;
  header0_t body_header;
  logic [FramePendingW-1:0] frame_pending_q;

  // SORTER LINKS
  logic merge_valid;
  walk_beat_t merge_beat;
  logic merge_ready;
  logic sorted_valid;
  walk_beat_t sorted_beat;
  logic sorted_ready;

  logic unused_inputs;

  // TIME BASE
  // The unit keeps its own copy of the time base, loaded at the same edge as the timebase unit's
  // output, so the wide fan-out of tick and bin starts at local flops rather than at the port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb_q <= '0;
    end else begin
      tb_q <= tb_next_i;
    end
  end

  // TRIGGER QUEUE
  plt_match_queue #(
      .QueueDepth(QueueDepth),
      .SkipDepth (SkipDepth)
  ) u_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tb_i            (tb_q),
      .accept_i        (accept_i),
      .accept_vetoed_i (accept_vetoed_i),
      .accept_o        (accept_q),
      .alloc_o         (alloc_entry),
      .tail_o          (tail_q),
      .head_o          (head_q),
      .write_o         (write_q),
      .valid_o         (valid_q),
      .info_o          (info_q),
      .sync_entries_o  (sync_entries),
      .closed_i        (closed_q),
      .seal_done_i     (seal_done),
      .queue_high_o    (queue_high_o),
      .queue_level_o   (queue_level_o),
      .accept_room_o   (accept_room_o),
      .item_valid_o    (item_valid),
      .item_skip_o     (item_skip),
      .item_event_o    (item_event),
      .item_end_bin_o  (item_end_bin),
      .item_window_o   (item_window),
      .item_repeat_o   (item_repeat),
      .item_done_i     (item_done),
      .item_done_skip_i(item_done_skip),
      .coverage_o      (coverage_o),
      .skipped_o       (skipped_o)
  );

  // ENTRY WINDOWS
  always_comb begin
    closed_d = closed_q;
    fetched_d = fetched_q;
    age_d = age_q;
    lost_d = lost_q;
    truncated_d = truncated_q;
    late_d = late_q;
    hit_count_d = hit_count_q;

    for (int i = 0; i < QueueDepth; i++) begin
      if (tb_q.tick) begin
        age_d[i] = age_increment(age_q[i]);
      end
      if (valid_q[i] && (age_q[i] > AgeW'(info_q[i].late_limit))) begin
        closed_d[i] = 1'b1;
      end
      if (tb_q.tick && |expire_late_i) begin
        late_d[i] = late_d[i] | expiring_q[i];
      end
      if (sync_entries[i]) begin
        late_d[i] = late_d[i] | young[i];
        lost_d[i] = lost_d[i] | (window_mask(info_q[i].window) & ~completed[i]);
      end
    end

    if (fetch_done) begin
      fetched_d[fetch_q] = 1'b1;
    end

    if (entry_done) begin
      hit_count_d[write_q] = entry_hit_count;
      truncated_d[write_q] = truncated_q[write_q] | entry_truncated;
    end

    if (alloc_entry) begin
      closed_d[tail_q] = 1'b0;
      fetched_d[tail_q] = 1'b0;
      age_d[tail_q] = AgeW'(accept_q.age) + AgeW'(tb_q.tick);
      lost_d[tail_q] = accept_q.lost;
      truncated_d[tail_q] = '0;
      late_d[tail_q] = '0;
      hit_count_d[tail_q] = '0;
    end
  end

  // EXPIRING BINS
  always_comb begin
    for (int i = 0; i < QueueDepth; i++) begin
      for (int k = 0; k < WindowMax; k++) begin
        expiring_d[i][k] = valid_q[i] && (k < int'(info_q[i].window))
            && (age_q[i] == AgeW'(Horizon - 1 - k));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q <= '0;
      fetched_q <= '0;
      age_q <= '0;
      lost_q <= '0;
      truncated_q <= '0;
      late_q <= '0;
      expiring_q <= '0;
      hit_count_q <= '0;
    end else begin
      closed_q <= closed_d;
      fetched_q <= fetched_d;
      age_q <= age_d;
      lost_q <= lost_d;
      truncated_q <= truncated_d;
      late_q <= late_d;
      expiring_q <= expiring_d;
      hit_count_q <= hit_count_d;
    end
  end

  // FETCH POINTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q <= '0;
    end else if (fetch_done) begin
      fetch_q <= fetch_q + 1'b1;
    end
  end

  // SYNC
  always_comb begin
    for (int k = 0; k < WindowMax; k++) begin
      delivered_all[k] = 1'b1;
      for (int r = 0; r < NumRegions; r++) begin
        delivered_all[k] = delivered_all[k] && delivered[r][k];
      end
    end
    for (int i = 0; i < QueueDepth; i++) begin
      for (int k = 0; k < WindowMax; k++) begin
        young[i][k] = (k < int'(info_q[i].window)) && (age_q[i] < AgeW'(Horizon - k));
      end
      if (fetched_q[i]) begin
        completed[i] = '1;
      end else if (fetch_q == QueueIdxW'(i)) begin
        completed[i] = delivered_all;
      end else begin
        completed[i] = '0;
      end
    end
  end

  // LAST READER
  // The offset between two entries stays fixed as both ages count the same ticks, so the
  // younger-entry comparison runs in two registered stages.
  always_comb begin
    for (int k = 0; k < WindowMax; k++) begin
      last_d[k] = 1'b1;
      for (int i = 0; i < QueueDepth; i++) begin
        logic signed [OffsetW-1:0] distance;
        distance = offset_q[i] + OffsetW'(k);
        if (younger_q[i] && (distance >= 0) && (distance < OffsetW'(info_q[i].window))
            && !lost_q[i][WindowIdxW'(distance)]) begin
          last_d[k] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
      younger_q <= '0;
      last_q <= '0;
    end else begin
      for (int i = 0; i < QueueDepth; i++) begin
        offset_q[i]  <= OffsetW'(age_q[fetch_q]) - OffsetW'(age_q[i]);
        younger_q[i] <= valid_q[i] && ((QueueIdxW'(i) - head_q) > (fetch_q - head_q));
      end
      last_q <= last_d;
    end
  end

  // CLAIMS
  // A new entry reaches last_q three cycles after its allocation. Requests loaded before that
  // are cleared by the claim, and requests loaded in the two cycles after it are masked here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q <= '0;
      claim_past_q <= '0;
    end else begin
      claim_q <= '{valid: alloc_entry, end_bin: accept_q.end_bin, window: accept_q.window};
      claim_past_q <= claim_q;
    end
  end

  always_comb begin
    for (int k = 0; k < WindowMax; k++) begin
      logic [BinW-1:0] bin;
      bin = info_q[fetch_q].end_bin - BinW'(k);
      last_fetch[k] = last_q[k] && !bin_claimed(claim_q, bin, !young[fetch_q][k])
          && !bin_claimed(claim_past_q, bin, !young[fetch_q][k]);
    end
  end

  // FETCH
  // Requests wait three cycles after the fetch entry changes or is filled, until the
  // last-reader stages have seen it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= SettleW'(SettleCycles);
    end else if (fetch_done || (alloc_entry && (tail_q == fetch_q))) begin
      settle_q <= SettleW'(SettleCycles);
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  assign fetch_active = valid_q[fetch_q] && closed_q[fetch_q] && !fetched_q[fetch_q]
      && (settle_q == '0);

  plt_match_fetch #(
      .AgeW(AgeW)
  ) u_fetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .active_i        (fetch_active),
      .tick_i          (tb_q.tick),
      .claim_i         (claim_q),
      .end_bin_i       (info_q[fetch_q].end_bin),
      .window_i        (info_q[fetch_q].window),
      .age_i           (age_q[fetch_q]),
      .lost_i          (lost_q[fetch_q]),
      .last_i          (last_fetch),
      .done_o          (fetch_done),
      .delivered_o     (delivered),
      .walk_req_valid_o(walk_req_valid_o),
      .walk_req_o      (walk_req_o),
      .walk_req_ready_i(walk_req_ready_i),
      .walk_valid_i    (walk_valid_i),
      .walk_beat_i     (walk_beat_i),
      .walk_ready_o    (walk_ready_o),
      .merge_valid_o   (merge_valid),
      .merge_beat_o    (merge_beat),
      .merge_ready_i   (merge_ready)
  );

  // Never flushed: pending entries outlive a sync, and every stream already in the sorter
  // must reach the writer to keep the stream count of its frame.
  plt_sort u_sort (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (merge_valid),
      .in_beat_i  (merge_beat),
      .in_ready_o (merge_ready),
      .out_valid_o(sorted_valid),
      .out_beat_o (sorted_beat),
      .out_ready_i(sorted_ready)
  );

  plt_match_write #(
      .RepeatW(RepeatW)
  ) u_write (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .chip_id_i     (chip_id_i),
      .item_valid_i  (item_valid),
      .item_skip_i   (item_skip),
      .item_event_i  (item_event),
      .item_end_bin_i(item_end_bin),
      .item_window_i (item_window),
      .item_repeat_i (item_repeat),
      .item_done_o   (item_done),
      .item_skip_o   (item_done_skip),
      .entry_done_o  (entry_done),
      .hit_count_o   (entry_hit_count),
      .truncated_o   (entry_truncated),
      .sort_valid_i  (sorted_valid),
      .sort_beat_i   (sorted_beat),
      .sort_ready_o  (sorted_ready),
      .body_valid_o  (body_valid_o),
      .body_o        (body_o),
      .body_ready_i  (body_ready_i)
  );

  // HOLD REQUESTS
  // Registered from the expiring mask, so the value sampled in a tick cycle can miss a read
  // that ended in the two cycles before. That only costs a spare hold entry.
  always_comb begin
    hold_need_d = '0;
    for (int r = 0; r < NumRegions; r++) begin
      for (int i = 0; i < QueueDepth; i++) begin
        bin_mask_t pending_bins;
        pending_bins = expiring_q[i] & ~lost_q[i];
        if (fetch_q == QueueIdxW'(i)) begin
          pending_bins = pending_bins & ~delivered[r];
        end
        if (valid_q[i] && !fetched_q[i] && (pending_bins != '0)) begin
          hold_need_d[r] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_need_q <= '0;
    end else begin
      hold_need_q <= hold_need_d;
    end
  end

  assign hold_need_o = hold_need_q;

  // SEAL
  assign body_done = body_valid_o && body_ready_i;
  assign body_reserve_done = body_done && body_o.reserve;
  assign body_trailer_done = body_done && !body_o.reserve
      && (word_type_e'(body_o.data[WordW-1-:2]) == WordTrailer);
  assign seal_ready_entry = valid_q[head_q] && (reserved_q != '0)
      && (age_q[head_q] >= AgeW'(Horizon));
  assign seal_done = seal_valid_q && seal_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seal_valid_q <= 1'b0;
      seal_data_q <= '0;
      reserved_q <= '0;
      frame_pending_q <= '0;
    end else begin
      if (seal_valid_q) begin
        if (seal_ready_i) begin
          seal_valid_q <= 1'b0;
        end
      end else if (seal_ready_entry) begin
        seal_valid_q <= 1'b1;
        seal_data_q <= '{
            kind: WordTrailer,
            hit_count: hit_count_q[head_q],
            truncated: (lost_q[head_q] | truncated_q[head_q]) & window_mask(info_q[head_q].window),
            late: late_q[head_q] & window_mask(info_q[head_q].window),
            skipped: 1'b0,
            window_unknown: 1'b0
        };
      end
      reserved_q <= reserved_q + QueueLevelW'(body_reserve_done) - QueueLevelW'(seal_done);
      frame_pending_q <= frame_pending_q + FramePendingW'(seal_done)
          + FramePendingW'(body_trailer_done) - FramePendingW'(frame_pending_q != '0);
    end
  end

  assign seal_valid_o = seal_valid_q;
  assign seal_data_o = seal_data_q;
  assign frame_o = (frame_pending_q != '0);

  assign unused_inputs = ^{tb_q.word_tick, cfg_i, accept_q.late_limit, accept_q.covered,
                          body_header.chip_id, body_header.zero};

  // ASSERTIONS
  logic frame_open_q;
  logic body_header0;

  assign body_header = header0_t'(body_o.data);
  assign body_header0 = body_done && !body_o.reserve && (body_header.kind == WordHeader)
      && !body_header.second;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_open_q <= 1'b0;
    end else if (body_header0) begin
      frame_open_q <= 1'b1;
    end else if (body_reserve_done || body_trailer_done) begin
      frame_open_q <= 1'b0;
    end
  end

  `PLT_ASSERT(reserves_within_queue, reserved_q <= queue_level_o)
  `PLT_ASSERT(seal_after_reserve, seal_valid_o |-> reserved_q != '0)
  `PLT_ASSERT(seal_stable, seal_valid_o && !seal_ready_i |=> seal_valid_o && $stable(seal_data_o))
  `PLT_ASSERT(one_trailer_per_frame, body_header0 |-> !frame_open_q)
  `PLT_ASSERT(trailer_inside_frame, body_reserve_done || body_trailer_done |-> frame_open_q)
  `PLT_ASSERT(reserve_after_fetch, entry_done |-> fetched_q[write_q] && valid_q[write_q])
  `PLT_ASSERT(frame_pending_bound, frame_pending_q < FramePendingW'(4))
  `PLT_ASSERT_KNOWN(hold_need_known, hold_need_o)
  `PLT_ASSERT_KNOWN(seal_valid_known, seal_valid_o)

`ifndef SYNTHESIS
  // Frames must reach the body port in accept order, whatever mix of queued and skipped.
  logic [EventW-1:0] order_events[$];
  logic order_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_events.delete();
      order_error_q <= 1'b0;
    end else begin
      order_error_q <= 1'b0;
      if (body_header0) begin
        if (order_events.size() == 0) begin
          order_error_q <= 1'b1;
        end else begin
          order_error_q <= (order_events[0] != body_header.event_num);
          void'(order_events.pop_front());
        end
      end
      if (accept_q.valid) begin
        order_events.push_back(accept_q.event_num);
      end
    end
  end

  `PLT_ASSERT(frames_in_event_order, !order_error_q)
`endif

endmodule
