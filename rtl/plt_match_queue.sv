// Trigger queue entries, event numbering, skipped-event records and frame order.
`include "plt_assert.svh"

module plt_match_queue
  import plt_pkg::*;
#(
    parameter  int unsigned QueueDepth = plt_pkg::QueueDepth,
    parameter  int unsigned SkipDepth  = plt_pkg::SkipDepth,
    localparam int unsigned QueueIdxW  = $clog2(QueueDepth)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  timebase_t                        tb_i,
    input  accept_t                          accept_i,
    input  logic                             accept_vetoed_i,
    output queued_accept_t                   accept_o,
    output logic                             alloc_o,           // accept_o takes tail_o
    output logic           [  QueueIdxW-1:0] tail_o,
    output logic           [  QueueIdxW-1:0] head_o,
    output logic           [  QueueIdxW-1:0] write_o,
    output logic           [ QueueDepth-1:0] valid_o,
    output entry_window_t  [ QueueDepth-1:0] info_o,
    output logic           [ QueueDepth-1:0] sync_entries_o,    // a sync applies now
    input  logic           [ QueueDepth-1:0] closed_i,
    input  logic                             seal_done_i,
    output logic                             queue_high_o,
    output logic           [QueueLevelW-1:0] queue_level_o,
    output logic                             accept_room_o,
    output logic                             item_valid_o,
    output logic                             item_skip_o,
    output logic           [     EventW-1:0] item_event_o,
    output logic           [       BinW-1:0] item_end_bin_o,
    output logic           [    WindowW-1:0] item_window_o,
    output logic           [     EventW-1:0] item_repeat_o,
    input  logic                             item_done_i,
    input  logic                             item_done_skip_i,
    output logic           [   NumSlots-1:0] coverage_o,
    output logic                             skipped_o
);

  // Records past SkipDepth are kept for accepts that cannot repeat on the youngest event held,
  // after a sync or when its repeat count is full.
  localparam int unsigned RecordDepth = 2 * SkipDepth;
  localparam int unsigned SkipIdxW = $clog2(RecordDepth);
  localparam int unsigned SkipLevelW = $clog2(RecordDepth + 1);
  localparam int unsigned OrderW = $clog2(QueueDepth + RecordDepth) + 1;
  localparam int unsigned RepeatW = EventW;
  localparam int unsigned AgeW = 9;  // bins since E, saturating

  // Fixed at the accept
  typedef struct packed {
    logic [OrderW-1:0] order;
    logic [EventW-1:0] event_num;
    logic [BinW-1:0] end_bin;
    logic [WindowW-1:0] window;
    logic [LateLimitW-1:0] late_limit;
  } entry_info_t;

  typedef struct packed {
    logic [OrderW-1:0] order;
    logic [EventW-1:0] event_num;
    logic [BinW-1:0] end_bin;
    logic [WindowW-1:0] window;
  } skip_info_t;

  // ACCEPT STAGE
  queued_accept_t accept_d, accept_q;
  logic [EventW-1:0] event_base;
  logic [EventW-1:0] event_step;  // numbers taken in the cycle
  logic [EventW-1:0] event_count_d, event_count_q;

  // QUEUE
  logic [QueueDepth-1:0] valid_q, valid_d;
  logic [QueueDepth-1:0] written_q, written_d;
  entry_info_t [QueueDepth-1:0] info_q, info_d;
  logic [QueueDepth-1:0][RepeatW-1:0] repeat_q, repeat_d;
  logic [QueueIdxW-1:0] head_q, tail_q, write_q;
  logic [QueueLevelW-1:0] count_q;
  logic draining_q;  // sealed entry whose repeated frames are still being written
  logic seal_written;
  logic release_entry;
  logic queue_full;
  logic alloc_entry;
  logic alloc_skip;
  logic alloc_repeat;
  logic repeat_ok;
  logic youngest_fresh_q;  // no sync since the youngest event held was allocated
  logic [QueueLevelW-1:0] count_next;
  logic [QueueIdxW-1:0] youngest_entry;
  logic entry_written;

  // SKIP RECORDS
  skip_info_t [RecordDepth-1:0] skip_info_q;
  logic [RecordDepth-1:0][RepeatW-1:0] skip_repeat_q;
  logic [SkipIdxW-1:0] skip_head_q, skip_tail_q;
  logic [SkipLevelW-1:0] skip_level_q;
  logic skip_full;
  logic record_full;
  logic [SkipLevelW-1:0] skip_level_next;
  logic skip_pop;
  logic [SkipIdxW-1:0] youngest_skip;

  // FRAME ORDER
  logic [OrderW-1:0] item_order_q;  // next item to be created
  logic [OrderW-1:0] next_order_q;  // next item to be written
  logic youngest_is_skip_q;
  logic entry_is_next;
  logic skip_is_next;
  logic skipped_q;

  // SYNC
  logic sync_q;
  logic [QueueDepth-1:0] sync_entries_q;

  // COVERAGE
  logic [NumSlots-1:0] coverage_q, coverage_d;

  logic unused_inputs;

  // ACCEPT
  // A vetoed edge takes its number ahead of a master accept in the same cycle, because the
  // repeat rule below treats the vetoed number as a gap before the next accept.
  assign event_base = tb_i.sync ? '0 : event_count_q;
  assign event_step = EventW'(accept_vetoed_i) + EventW'(accept_i.valid);
  assign event_count_d = event_base + event_step;

  always_comb begin
    accept_d = '0;
    accept_d.valid = accept_i.valid;
    accept_d.event_num = event_base + EventW'(accept_vetoed_i);
    accept_d.end_bin = accept_i.bin - BinW'(accept_i.latency);
    accept_d.window = accept_i.window;
    accept_d.late_limit = accept_i.late_limit;
    accept_d.age = tb_i.bin - accept_d.end_bin;
    for (int k = 0; k < WindowMax; k++) begin
      if (k < int'(accept_d.window)) begin
        accept_d.lost[k] = !tb_i.live_any
            || (AgeW'(accept_d.age) + AgeW'(k) > AgeW'(tb_i.live_max));
        accept_d.covered[k] = (AgeW'(accept_d.age) + AgeW'(k) < AgeW'(Horizon - 1));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= '0;
      event_count_q <= '0;
    end else begin
      accept_q <= accept_d;
      event_count_q <= event_count_d;
    end
  end

  assign accept_o = accept_q;

  // ALLOCATION
  // A repeat continues the numbers of the youngest event held, so it is taken only if no sync and
  // no vetoed edge came since that event and its repeat count has room. Otherwise a spare record
  // starts a new run.
  assign queue_full = (count_q == QueueLevelW'(QueueDepth));
  assign skip_full = (skip_level_q >= SkipLevelW'(SkipDepth));
  assign record_full = (skip_level_q == SkipLevelW'(RecordDepth));
  assign youngest_entry = tail_q - 1'b1;
  assign youngest_skip = skip_tail_q - 1'b1;
  assign repeat_ok = youngest_fresh_q && (youngest_is_skip_q ?
      (skip_repeat_q[youngest_skip] != '1) : (repeat_q[youngest_entry] != '1));
  assign alloc_entry = accept_q.valid && !queue_full;
  assign alloc_skip = accept_q.valid && queue_full && !record_full && (!skip_full || !repeat_ok);
  assign alloc_repeat = accept_q.valid && queue_full && !alloc_skip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      youngest_fresh_q <= 1'b0;
    end else if (tb_i.sync || accept_vetoed_i) begin
      youngest_fresh_q <= 1'b0;
    end else if (alloc_entry || alloc_skip) begin
      youngest_fresh_q <= 1'b1;
    end
  end

  assign alloc_o = alloc_entry;

  // ROOM FOR AN ACCEPT
  // The trigger unit issues an accept only while this is high. It counts this cycle's allocation
  // but no release, and accepts come at least two cycles apart, so an accept issued now finds at
  // least this much room when it is allocated two cycles later.
  assign count_next = count_q + QueueLevelW'(alloc_entry);
  assign skip_level_next = skip_level_q + SkipLevelW'(alloc_skip);
  assign accept_room_o = (count_next != QueueLevelW'(QueueDepth))
      || (skip_level_next != SkipLevelW'(RecordDepth));

  // ENTRIES
  assign entry_written = item_done_i && !item_done_skip_i;

  always_comb begin
    valid_d = valid_q;
    written_d = written_q;
    info_d = info_q;
    repeat_d = repeat_q;

    if (entry_written) begin
      written_d[write_q] = 1'b1;
    end

    if (seal_done_i) begin
      valid_d[head_q] = 1'b0;
    end

    // The repeat goes to the youngest item in accept order. That is a queue entry when a slot
    // was freed and taken again after the records filled up.
    if (alloc_repeat && !youngest_is_skip_q) begin
      repeat_d[youngest_entry] = repeat_q[youngest_entry] + 1'b1;
    end

    if (alloc_entry) begin
      valid_d[tail_q] = 1'b1;
      written_d[tail_q] = 1'b0;
      info_d[tail_q] = '{
          order: item_order_q,
          event_num: accept_q.event_num,
          end_bin: accept_q.end_bin,
          window: accept_q.window,
          late_limit: accept_q.late_limit
      };
      repeat_d[tail_q] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      written_q <= '0;
      info_q <= '0;
      repeat_q <= '0;
    end else begin
      valid_q <= valid_d;
      written_q <= written_d;
      info_q <= info_d;
      repeat_q <= repeat_d;
    end
  end

  always_comb begin
    for (int i = 0; i < QueueDepth; i++) begin
      info_o[i] = '{
          end_bin: info_q[i].end_bin,
          window: info_q[i].window,
          late_limit: info_q[i].late_limit
      };
    end
  end

  assign valid_o = valid_q;

  // QUEUE POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      write_q <= '0;
      count_q <= '0;
    end else begin
      if (alloc_entry) begin
        tail_q <= tail_q + 1'b1;
      end
      if (seal_done_i) begin
        head_q <= head_q + 1'b1;
      end
      if (entry_written) begin
        write_q <= write_q + 1'b1;
      end
      count_q <= count_q + QueueLevelW'(alloc_entry) - QueueLevelW'(release_entry);
    end
  end

  assign tail_o = tail_q;
  assign head_o = head_q;
  assign write_o = write_q;

  // RELEASE
  // A trailer is sealed once its reserve is written, but the writer can still be on the repeated
  // frames of that entry. The slot is released only when both are done, so a new accept cannot take
  // it while the writer still owns it.
  assign seal_written = written_q[head_q] || (entry_written && (write_q == head_q));
  assign release_entry = (seal_done_i && seal_written) || (draining_q && entry_written);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draining_q <= 1'b0;
    end else if (seal_done_i && !seal_written) begin
      draining_q <= 1'b1;
    end else if (entry_written) begin
      draining_q <= 1'b0;
    end
  end

  assign queue_level_o = count_q;
  assign queue_high_o = (count_q >= QueueLevelW'(QueueBusyLevel));

  // SKIP RECORDS
  // Kept in flops rather than plt_fifo because the youngest record's repeat count is
  // incremented in place while the queue and the records are both full.
  assign skip_pop = item_done_i && item_done_skip_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_info_q   <= '0;
      skip_repeat_q <= '0;
      skip_head_q   <= '0;
      skip_tail_q   <= '0;
      skip_level_q  <= '0;
    end else begin
      if (alloc_skip) begin
        skip_info_q[skip_tail_q] <= '{
            order: item_order_q,
            event_num: accept_q.event_num,
            end_bin: accept_q.end_bin,
            window: accept_q.window
        };
        skip_repeat_q[skip_tail_q] <= '0;
        skip_tail_q <= skip_tail_q + 1'b1;
      end
      if (alloc_repeat && youngest_is_skip_q) begin
        skip_repeat_q[youngest_skip] <= skip_repeat_q[youngest_skip] + 1'b1;
      end
      if (skip_pop) begin
        skip_head_q <= skip_head_q + 1'b1;
      end
      skip_level_q <= skip_level_q + SkipLevelW'(alloc_skip) - SkipLevelW'(skip_pop);
    end
  end

  // FRAME ORDER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_order_q <= '0;
      next_order_q <= '0;
      youngest_is_skip_q <= 1'b0;
      skipped_q <= 1'b0;
    end else begin
      if (alloc_entry || alloc_skip) begin
        item_order_q <= item_order_q + 1'b1;
        youngest_is_skip_q <= alloc_skip;
      end
      if (item_done_i) begin
        next_order_q <= next_order_q + 1'b1;
      end
      skipped_q <= alloc_skip || alloc_repeat;
    end
  end

  assign skipped_o = skipped_q;

  assign entry_is_next = valid_q[write_q] && !written_q[write_q]
      && (info_q[write_q].order == next_order_q);
  assign skip_is_next = (skip_level_q != '0) && (skip_info_q[skip_head_q].order == next_order_q);
  assign item_valid_o = skip_is_next || (entry_is_next && closed_i[write_q]);
  assign item_skip_o = skip_is_next;

  always_comb begin
    if (skip_is_next) begin
      item_event_o   = skip_info_q[skip_head_q].event_num;
      item_end_bin_o = skip_info_q[skip_head_q].end_bin;
      item_window_o  = skip_info_q[skip_head_q].window;
      item_repeat_o  = skip_repeat_q[skip_head_q];
    end else begin
      item_event_o   = info_q[write_q].event_num;
      item_end_bin_o = info_q[write_q].end_bin;
      item_window_o  = info_q[write_q].window;
      item_repeat_o  = repeat_q[write_q];
    end
  end

  // SYNC
  // A sync is applied one cycle late, when no tick can fall, to every entry that was pending
  // in the sync cycle, including one allocated in that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= 1'b0;
      sync_entries_q <= '0;
    end else begin
      sync_q <= tb_i.sync;
      if (tb_i.sync) begin
        sync_entries_q <= valid_d;
      end
    end
  end

  assign sync_entries_o = sync_q ? sync_entries_q : '0;

  // COVERAGE
  always_comb begin
    coverage_d = coverage_q;
    if (tb_i.sync) begin
      coverage_d = '0;
    end else begin
      if (tb_i.tick) begin
        coverage_d[tb_i.bin[SlotW-1:0]] = 1'b0;
      end
      if (accept_q.valid) begin
        for (int k = 0; k < WindowMax; k++) begin
          if (accept_q.covered[k]) begin
            coverage_d[SlotW'(accept_q.end_bin-BinW'(k))] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coverage_q <= '0;
    end else begin
      coverage_q <= coverage_d;
    end
  end

  assign coverage_o = coverage_q;

  assign unused_inputs = ^{tb_i.word_tick};

  // ASSERTIONS
  logic write_owned_q;  // writer inside the entry at write_q

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_owned_q <= 1'b0;
    end else if (item_done_i) begin
      write_owned_q <= 1'b0;
    end else if (item_valid_o && !item_skip_o) begin
      write_owned_q <= 1'b1;
    end
  end

  `PLT_ASSERT(vetoed_edge_single_pulse, accept_vetoed_i |=> !accept_vetoed_i)
  `PLT_ASSERT(event_count_step, !tb_i.sync |=> event_count_q == $past(event_count_q + event_step))
  `PLT_ASSERT(event_count_sync, tb_i.sync |=> event_count_q == $past(event_step))
  `PLT_ASSERT(vetoed_edge_ends_run, accept_vetoed_i |=> !youngest_fresh_q)
  `PLT_ASSERT(queue_count_bound, count_q <= QueueLevelW'(QueueDepth))
  `PLT_ASSERT(queue_count_matches, 32'(count_q) == $countones(valid_q) + 32'(draining_q))
  `PLT_ASSERT(
      slot_kept_while_writing,
      alloc_entry |-> !((write_owned_q || (item_valid_o && !item_skip_o)) && (tail_q == write_q)))
  `PLT_ASSERT(
      repeat_before_write,
      alloc_repeat && !youngest_is_skip_q |-> !(write_owned_q && (write_q == youngest_entry)))
  `PLT_ASSERT(drain_is_write_entry, seal_done_i && !seal_written |-> write_q == head_q)
  `PLT_ASSERT(draining_owned, draining_q |-> write_owned_q && !valid_q[write_q])
  `PLT_ASSERT(skip_level_bound, skip_level_q <= SkipLevelW'(RecordDepth))
  `PLT_ASSERT(every_accept_held, alloc_repeat |-> repeat_ok)
  `PLT_ASSERT(
      repeat_on_unwritten,
      alloc_repeat && !youngest_is_skip_q |-> valid_q[youngest_entry] && !written_q[youngest_entry])

endmodule
