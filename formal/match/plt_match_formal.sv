// Frame order harness for the trigger queue at 4 entries and 2 skip records.
module plt_match_formal
  import plt_pkg::*;
#(
    parameter int unsigned QueueDepth = 4,
    parameter int unsigned SkipDepth  = 2
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input timebase_t                   tb_i,
    input cfg_t                        cfg_i,
    input accept_t                     accept_i,
    input logic       [NumRegions-1:0] expire_late_i,
    input logic       [NumRegions-1:0] walk_req_ready_i,
    input logic       [NumRegions-1:0] walk_valid_i,
    input walk_beat_t [NumRegions-1:0] walk_beat_i,
    input logic                        body_ready_i,
    input logic                        seal_ready_i
);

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
      .tb_i            (tb_i),
      .cfg_i           (cfg_i),
      .chip_id_i       (8'h5C),
      .accept_i        (accept_i),
      .accept_vetoed_i (1'b0),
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

  // ACCEPT COUNT
  // Event numbers count accepts from reset, so the n-th frame must carry event n. A sync
  // restarts the numbering and is kept out of this harness.
  logic [EventW-1:0] accepts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepts_q <= '0;
    end else if (accept_i.valid) begin
      accepts_q <= accepts_q + 1'b1;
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
  logic [EventW-1:0] item_repeat;
  logic item_take;
  logic writer_busy_q;
  logic taken_skip_q;
  logic [EventW-1:0] taken_event_q;
  logic [EventW-1:0] taken_repeat_q;
  logic [EventW-1:0] items_events_q;  // events covered by finished items
  logic entry_pushed_q;  // trailer reserve of the taken entry is written
  logic [EventW-1:0] reserve_credit_q;

  assign item_valid = u_match.item_valid;
  assign item_done = u_match.item_done;
  assign item_done_skip = u_match.item_done_skip;
  assign entry_done = u_match.entry_done;
  assign item_skip = u_match.item_skip;
  assign item_event = u_match.item_event;
  assign item_repeat = u_match.item_repeat;
  assign item_take = item_valid && !writer_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writer_busy_q <= 1'b0;
      taken_skip_q <= 1'b0;
      taken_event_q <= '0;
      taken_repeat_q <= '0;
      items_events_q <= '0;
      entry_pushed_q <= 1'b0;
      reserve_credit_q <= '0;
    end else begin
      if (item_take) begin
        writer_busy_q  <= 1'b1;
        taken_skip_q   <= item_skip;
        taken_event_q  <= item_event;
        taken_repeat_q <= item_repeat;
        entry_pushed_q <= 1'b0;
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

  // PROPERTIES
  logic item_held;
  logic entry_kept;
  logic item_in_order;
  logic item_for_accept;
  logic writer_done_when_busy;
  logic writer_skip_kept;
  logic entry_once;
  logic entry_before_done;
  logic entry_with_last;
  logic reserve_for_entry;

  assign item_held = !writer_busy_q
      || (item_valid ? ((item_skip == taken_skip_q) && (item_event == taken_event_q)
                        && (item_repeat == taken_repeat_q))
                     : (!taken_skip_q && entry_pushed_q));
  assign entry_kept = !writer_busy_q || taken_skip_q
      || ((u_match.u_queue.info_q[u_match.write_q].event_num == taken_event_q)
          && (u_match.u_queue.repeat_q[u_match.write_q] == taken_repeat_q));
  assign item_in_order = !item_done || (taken_event_q == items_events_q);
  assign item_for_accept = !item_done || ((accepts_q - items_events_q) > taken_repeat_q);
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

  // The writer, fetch and sorter are cut points. The writer is held only to its item handshake
  // and to one trailer reserve per queue entry, which it writes with the last word of an item
  // without repeats and ahead of the repeated frames otherwise.
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    assume (!tb_i.sync);
    assume (!accept_i.valid || (accept_i.window >= 1 && accept_i.window <= WindowMax));
    if (rst_ni) begin
      assume (writer_done_when_busy);
      assume (writer_skip_kept);
      assume (entry_once);
      assume (entry_before_done);
      assume (entry_with_last);
      assume (reserve_for_entry);
      assert (item_held);
      assert (entry_kept);
      assert (item_in_order);
      assert (item_for_accept);

      // Reached within the bound
      cover (item_done && !taken_skip_q);
      cover (item_done && taken_skip_q);
      cover (entry_done);
      cover (item_done && (taken_repeat_q != '0));
    end
  end
`else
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

  item_fields_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) item_held);
  entry_slot_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_kept);
  items_in_accept_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      item_done |-> taken_event_q == items_events_q);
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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header_done |-> header.event_num == frames_q);
  frame_for_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) header_done |-> accepts_q != frames_q);
  one_header_per_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) header_done |-> !frame_open_q);
  one_trailer_per_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trailer_done |-> frame_open_q);
`endif

endmodule
