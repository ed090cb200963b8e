// Frame order harness for the trigger queue at 4 entries and 2 skip records.
module plt_match_formal
  import plt_pkg::*;
#(
    parameter int unsigned QueueDepth = 4,
    parameter int unsigned SkipDepth  = 2
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input timebase_t                   tb_next_i,
    input cfg_t                        cfg_i,
    input accept_t                     accept_i,
    input logic                        accept_vetoed_i,
    input logic       [NumRegions-1:0] expire_late_i,
    input logic       [NumRegions-1:0] walk_req_ready_i,
    input logic       [NumRegions-1:0] walk_valid_i,
    input walk_beat_t [NumRegions-1:0] walk_beat_i,
    input logic                        body_ready_i,
    input logic                        seal_ready_i
);

  localparam int unsigned SyncGapCycles = 4;  // sync_i high and then low for 2 cycles each
  localparam int unsigned AcceptGapCycles = 2;
  localparam int unsigned GapW = 4;

  timebase_t tb;  // as the unit sees it
  logic queue_high;
  logic [QueueLevelW-1:0] queue_level;
  logic accept_room;
  logic [NumRegions-1:0] hold_need;
  logic [NumRegions-1:0] walk_req_valid;
  walk_request_t [NumRegions-1:0] walk_req;
  logic [NumRegions-1:0] walk_ready;
  logic body_valid;
  body_word_t body;
  logic seal_valid;
  logic [WordW-1:0] seal_data;
  logic [NumSlots-1:0] coverage;
  logic skipped;
  logic frame;

  plt_match #(
      .QueueDepth(QueueDepth),
      .SkipDepth (SkipDepth)
  ) u_match (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tb_next_i       (tb_next_i),
      .cfg_i           (cfg_i),
      .chip_id_i       (8'h5C),
      .accept_i        (accept_i),
      .accept_vetoed_i (accept_vetoed_i),
      .queue_high_o    (queue_high),
      .queue_level_o   (queue_level),
      .accept_room_o   (accept_room),
      .hold_need_o     (hold_need),
      .expire_late_i   (expire_late_i),
      .walk_req_valid_o(walk_req_valid),
      .walk_req_o      (walk_req),
      .walk_req_ready_i(walk_req_ready_i),
      .walk_valid_i    (walk_valid_i),
      .walk_beat_i     (walk_beat_i),
      .walk_ready_o    (walk_ready),
      .body_valid_o    (body_valid),
      .body_o          (body),
      .body_ready_i    (body_ready_i),
      .seal_valid_o    (seal_valid),
      .seal_data_o     (seal_data),
      .seal_ready_i    (seal_ready_i),
      .coverage_o      (coverage),
      .skipped_o       (skipped),
      .frame_o         (frame)
  );

  // TIME BASE
  // The unit registers its time base from tb_next_i, and every rule and reference below uses the
  // same registered copy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb <= '0;
    end else begin
      tb <= tb_next_i;
    end
  end

  // BODY WORDS
  logic body_done;
  logic reserve_done;
  header0_t header;
  logic header_done;
  logic trailer_done;

  assign body_done = body_valid && body_ready_i;
  assign reserve_done = body_done && body.reserve;
  assign header = header0_t'(body.data);
  assign header_done = body_done && !body.reserve && (header.kind == WordHeader) && !header.second;
  assign trailer_done = body_done
      && (body.reserve || (word_type_e'(body.data[WordW-1-:2]) == WordTrailer));

  // EVENT NUMBERS
  // The reference numbering of the specification. Each accept and each vetoed accept_i edge takes
  // the next number, and a sync restarts it at 0. The specification lets an accept within 4 cycles
  // of a sync fall on either side, and at the queue's inputs one in the cycle of the sync counts
  // after it.
  logic [EventW-1:0] accepts_q;  // accepts since reset, so the index of the next one
  logic [EventW-1:0] number_q;  // next event number
  logic [EventW-1:0] accept_number;
  logic [  BinW-1:0] accept_end_bin;

  assign accept_number  = tb.sync ? '0 : number_q;
  assign accept_end_bin = accept_i.bin - BinW'(accept_i.latency);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepts_q <= '0;
      number_q  <= '0;
    end else begin
      accepts_q <= accepts_q + EventW'(accept_i.valid);
      number_q  <= accept_number + EventW'(accept_i.valid) + EventW'(accept_vetoed_i);
    end
  end

  // WRITER SHADOW
  // The writer takes an item when it is idle and reports done at the item's last word, after
  // all its repeated frames. It samples the item fields only when it takes them, so in between
  // no other item may be offered and the slot of a taken queue entry must keep them. A queue
  // entry sealed during its repeated frames leaves the queue before done, which is why the offer
  // itself may drop once the entry's trailer reserve is written.
  logic item_valid;
  logic item_done;
  logic item_done_skip;
  logic entry_done;
  logic item_skip;
  logic [EventW-1:0] item_event;
  logic [BinW-1:0] item_end_bin;
  logic [WindowW-1:0] item_window;
  logic [EventW-1:0] item_repeat;
  logic item_take;
  logic writer_busy_q;
  logic taken_skip_q;
  logic [EventW-1:0] taken_event_q;
  logic [BinW-1:0] taken_end_bin_q;
  logic [WindowW-1:0] taken_window_q;
  logic [EventW-1:0] taken_repeat_q;
  logic [EventW-1:0] items_events_q;  // accepts covered by finished items
  logic entry_pushed_q;  // trailer reserve of the taken entry is written
  logic [EventW-1:0] reserve_credit_q;

  assign item_valid = u_match.item_valid;
  assign item_done = u_match.item_done;
  assign item_done_skip = u_match.item_done_skip;
  assign entry_done = u_match.entry_done;
  assign item_skip = u_match.item_skip;
  assign item_event = u_match.item_event;
  assign item_end_bin = u_match.item_end_bin;
  assign item_window = u_match.item_window;
  assign item_repeat = u_match.item_repeat;
  assign item_take = item_valid && !writer_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writer_busy_q <= 1'b0;
      taken_skip_q <= 1'b0;
      taken_event_q <= '0;
      taken_end_bin_q <= '0;
      taken_window_q <= '0;
      taken_repeat_q <= '0;
      items_events_q <= '0;
      entry_pushed_q <= 1'b0;
      reserve_credit_q <= '0;
    end else begin
      if (item_take) begin
        writer_busy_q   <= 1'b1;
        taken_skip_q    <= item_skip;
        taken_event_q   <= item_event;
        taken_end_bin_q <= item_end_bin;
        taken_window_q  <= item_window;
        taken_repeat_q  <= item_repeat;
        entry_pushed_q  <= 1'b0;
      end else if (item_done) begin
        writer_busy_q  <= 1'b0;
        items_events_q <= items_events_q + taken_repeat_q + 1'b1;
      end
      if (entry_done) begin
        entry_pushed_q <= 1'b1;
      end
      reserve_credit_q <= reserve_credit_q + EventW'(entry_done) - EventW'(reserve_done);
    end
  end

  // QUEUE NUMBERS
  // The queue registers an accept one cycle after it arrives, with its own number, and a repeat
  // continues the numbers of the youngest event held. Both are checked as they happen, well
  // before the item reaches the writer.
  logic [EventW-1:0] staged_number_q;  // reference number of the accept in the queue's stage
  logic [EventW-1:0] youngest_event;
  logic [EventW-1:0] youngest_repeats;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_number_q <= '0;
    end else begin
      staged_number_q <= accept_number;
    end
  end

  assign youngest_event = u_match.u_queue.youngest_is_skip_q
      ? u_match.u_queue.skip_info_q[u_match.u_queue.youngest_skip].event_num
      : u_match.u_queue.info_q[u_match.u_queue.youngest_entry].event_num;
  assign youngest_repeats = u_match.u_queue.youngest_is_skip_q
      ? u_match.u_queue.skip_repeat_q[u_match.u_queue.youngest_skip]
      : u_match.u_queue.repeat_q[u_match.u_queue.youngest_entry];

  // INPUT RULES
  // The trigger unit samples accept_room_o one cycle ahead of the accept or vetoed edge it sends.
  // Ticks away from a sync stay free, as does the live window, which only widens what is checked.
  logic [GapW-1:0] since_sync_q;
  logic [GapW-1:0] since_accept_q;
  logic room_q;
  logic sync_legal;
  logic tick_legal;
  logic accept_legal;
  logic vetoed_legal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_sync_q <= '1;
      since_accept_q <= '1;
      room_q <= 1'b1;
    end else begin
      if (tb.sync) begin
        since_sync_q <= '0;
      end else if (since_sync_q != '1) begin
        since_sync_q <= since_sync_q + 1'b1;
      end
      if (accept_i.valid || accept_vetoed_i) begin
        since_accept_q <= '0;
      end else if (since_accept_q != '1) begin
        since_accept_q <= since_accept_q + 1'b1;
      end
      room_q <= accept_room;
    end
  end

  assign sync_legal = !tb.sync
      || (!tb.tick && (tb.bin == '0) && (since_sync_q >= GapW'(SyncGapCycles - 1)));
  assign tick_legal = !tb.tick || (since_sync_q >= GapW'(BinCycles - 1));
  assign accept_legal = !accept_i.valid
      || (room_q && (accept_i.window != '0) && (accept_i.window <= WindowW'(WindowMax)));
  assign vetoed_legal = !accept_vetoed_i || !room_q;

  // PROPERTIES
  logic accept_staged;
  logic repeat_numbered;
  logic item_held;
  logic entry_kept;
  logic item_for_accept;
  logic accept_apart;
  logic writer_done_when_busy;
  logic writer_skip_kept;
  logic entry_once;
  logic entry_before_done;
  logic entry_with_last;
  logic reserve_for_entry;

  assign accept_staged = !u_match.u_queue.accept_q.valid
      || (u_match.u_queue.accept_q.event_num == staged_number_q);
  assign repeat_numbered = !u_match.u_queue.alloc_repeat
      || (youngest_event + youngest_repeats + 1'b1 == staged_number_q);
  assign item_held = !writer_busy_q
      || (item_valid ? ((item_skip == taken_skip_q) && (item_event == taken_event_q)
                        && (item_end_bin == taken_end_bin_q) && (item_window == taken_window_q)
                        && (item_repeat == taken_repeat_q))
                     : (!taken_skip_q && entry_pushed_q));
  assign entry_kept = !writer_busy_q || taken_skip_q
      || ((u_match.u_queue.info_q[u_match.write_q].event_num == taken_event_q)
          && (u_match.u_queue.repeat_q[u_match.write_q] == taken_repeat_q));
  assign item_for_accept = !item_done || ((accepts_q - items_events_q) > taken_repeat_q);
  assign accept_apart = !(accept_i.valid || accept_vetoed_i)
      || (!(accept_i.valid && accept_vetoed_i) && (since_accept_q >= GapW'(AcceptGapCycles - 1)));
  assign writer_done_when_busy = !item_done || writer_busy_q;
  assign writer_skip_kept = !item_done || (item_done_skip == taken_skip_q);
  assign entry_once = !entry_done || (writer_busy_q && !taken_skip_q && !entry_pushed_q);
  assign entry_before_done = !item_done || taken_skip_q || entry_pushed_q || entry_done;
  assign entry_with_last = !entry_done || (taken_repeat_q != '0) || item_done;
  assign reserve_for_entry = !reserve_done || (reserve_credit_q != '0);

`ifdef FORMAL
  // Start from reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // FOLLOWED ACCEPT
  // The solver picks the index of one accept, which keeps its initial value for the whole trace,
  // and the checks follow its number, E and W to the item that covers it. Every index is
  // covered that way.
  logic [EventW-1:0] watch_q;
  logic watch_seen_q;
  logic [EventW-1:0] watch_number_q;
  logic [BinW-1:0] watch_end_bin_q;
  logic [WindowW-1:0] watch_window_q;
  logic [EventW-1:0] watch_offset;
  logic watch_covered;
  logic item_numbered;
  logic item_window_kept;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_seen_q <= 1'b0;
      watch_number_q <= '0;
      watch_end_bin_q <= '0;
      watch_window_q <= '0;
    end else if (accept_i.valid && (accepts_q == watch_q)) begin
      watch_seen_q <= 1'b1;
      watch_number_q <= accept_number;
      watch_end_bin_q <= accept_end_bin;
      watch_window_q <= accept_i.window;
    end
  end

  assign watch_offset = watch_q - items_events_q;
  assign watch_covered = item_done && (watch_offset <= taken_repeat_q);
  assign item_numbered = !watch_covered
      || (watch_seen_q && (taken_event_q + watch_offset == watch_number_q));
  assign item_window_kept = !watch_covered || (watch_offset != '0)
      || ((taken_end_bin_q == watch_end_bin_q) && (taken_window_q == watch_window_q));

  // COVER MARKS
  // The first accept after a sync that found events held, and the first after a vetoed edge
  logic synced_q;
  logic vetoed_q;
  logic [EventW-1:0] sync_index_q;
  logic [EventW-1:0] vetoed_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      synced_q <= 1'b0;
      vetoed_q <= 1'b0;
      sync_index_q <= '0;
      vetoed_index_q <= '0;
    end else begin
      if (tb.sync && (queue_level != '0) && !synced_q) begin
        synced_q <= 1'b1;
        sync_index_q <= accepts_q;
      end
      if (accept_vetoed_i && !vetoed_q) begin
        vetoed_q <= 1'b1;
        vetoed_index_q <= accepts_q;
      end
    end
  end

  // The writer, fetch and sorter are cut points. The writer is held only to its item handshake
  // and to one trailer reserve per queue entry, which it writes with the last word of an item
  // without repeats and ahead of the repeated frames otherwise.
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      // A sync shows bin 0 without a tick, and syncs come at least 4 cycles apart because sync_i
      // stays high and then low for 2 cycles each (Pallet-ROC interface specification, section
      // Time base).
      assume (sync_legal);
      // Bin 0 starts in the sync cycle and is 8 cycles long (same section).
      assume (tick_legal);
      // W is 1 to 8, and an accept is sent only while the queue has room (section Triggers,
      // and section Events and frames for the room).
      assume (accept_legal);
      // The only vetoed edge that takes a number is a slave accept_i edge without room. Edges
      // vetoed by a pending change take none and never reach the queue (section Triggers).
      assume (vetoed_legal);
      // accept_i edges and accept_o rises are at least 4 cycles apart (section Triggers). The
      // harness allows 2, the least that the room rule of the queue is built for.
      assume (accept_apart);
      assume (writer_done_when_busy);
      assume (writer_skip_kept);
      assume (entry_once);
      assume (entry_before_done);
      assume (entry_with_last);
      assume (reserve_for_entry);
      assert (accept_staged);
      assert (repeat_numbered);
      assert (item_held);
      assert (entry_kept);
      assert (item_for_accept);
      assert (item_numbered);
      assert (item_window_kept);

      // Reached within the bound
      cover (item_done && !taken_skip_q);
      cover (item_done && taken_skip_q);
      cover (entry_done);
      cover (item_done && (taken_repeat_q != '0));
      cover (tb.sync && (queue_level != '0));
      cover (accept_vetoed_i);
      cover (u_match.u_queue.accept_q.valid && vetoed_q && (accepts_q > vetoed_index_q));
      cover (item_done && synced_q && (items_events_q + taken_repeat_q >= sync_index_q));
      cover (item_done && vetoed_q && (items_events_q + taken_repeat_q >= vetoed_index_q));
    end
  end
`else
  // REFERENCE FRAMES
  // Every accept leaves its number, E and W here, and each finished item and each frame header
  // on the body port must match the accepts it covers, in accept order.
  typedef struct packed {
    logic [EventW-1:0] event_num;
    logic [BinW-1:0] end_bin;
    logic [WindowW-1:0] window;
  } expected_t;

  expected_t expected_items[$];
  logic [EventW-1:0] expected_headers[$];
  logic item_error_q;
  logic header_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_items.delete();
      expected_headers.delete();
      item_error_q   <= 1'b0;
      header_error_q <= 1'b0;
    end else begin
      item_error_q   <= 1'b0;
      header_error_q <= 1'b0;
      if (item_done) begin
        for (int unsigned j = 0; j <= 32'(taken_repeat_q); j++) begin
          if (expected_items.size() == 0) begin
            item_error_q <= 1'b1;
          end else begin
            if ((expected_items[0].event_num != taken_event_q + EventW'(j))
                || ((j == 0) && ((expected_items[0].end_bin != taken_end_bin_q)
                                 || (expected_items[0].window != taken_window_q)))) begin
              item_error_q <= 1'b1;
            end
            void'(expected_items.pop_front());
          end
        end
      end
      if (header_done) begin
        if (expected_headers.size() == 0) begin
          header_error_q <= 1'b1;
        end else begin
          header_error_q <= (expected_headers[0] != header.event_num);
          void'(expected_headers.pop_front());
        end
      end
      if (accept_i.valid) begin
        expected_items.push_back('{accept_number, accept_end_bin, accept_i.window});
        expected_headers.push_back(accept_number);
      end
    end
  end

  // Frames on the body port, behind the real writer
  logic [EventW-1:0] frames_q;
  logic frame_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frames_q <= '0;
      frame_open_q <= 1'b0;
    end else if (header_done) begin
      frames_q <= frames_q + 1'b1;
      frame_open_q <= 1'b1;
    end else if (trailer_done) begin
      frame_open_q <= 1'b0;
    end
  end

  // Items finished after their entry was sealed and left the queue
  int unsigned sealed_early_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sealed_early_q <= 0;
    end else if (item_done && !item_valid) begin
      sealed_early_q <= sealed_early_q + 1;
    end
  end

  // Input rules, checked on the testbench's stimulus
  sync_apart :
  assume property (@(posedge clk_i) disable iff (!rst_ni) sync_legal);
  no_tick_after_sync :
  assume property (@(posedge clk_i) disable iff (!rst_ni) tick_legal);
  accept_with_room :
  assume property (@(posedge clk_i) disable iff (!rst_ni) accept_legal);
  vetoed_without_room :
  assume property (@(posedge clk_i) disable iff (!rst_ni) vetoed_legal);
  accepts_apart :
  assume property (@(posedge clk_i) disable iff (!rst_ni) accept_apart);

  accept_staged_with_number :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_staged);
  repeat_continues_numbers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) repeat_numbered);
  item_fields_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) item_held);
  entry_slot_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_kept);
  items_numbered_in_accept_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !item_error_q);
  item_after_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      item_done |-> accepts_q - items_events_q > taken_repeat_q);
  writer_done_after_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) item_done |-> writer_busy_q);
  writer_keeps_skip :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      item_done |-> item_done_skip == taken_skip_q);
  entry_reserved_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_once);
  entry_reserved_before_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_before_done);
  entry_reserved_with_last_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_with_last);
  one_reserve_per_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_done |-> reserve_credit_q != '0);
  frame_headers_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !header_error_q);
  frame_for_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) header_done |-> accepts_q != frames_q);
  one_header_per_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) header_done |-> !frame_open_q);
  one_trailer_per_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trailer_done |-> frame_open_q);
`endif

endmodule
