// Hit SRAM port and pipelined list walker of one region buffer.
`include "plt_assert.svh"

module plt_buf_walk
  import plt_pkg::*;
#(
    parameter int unsigned Depth = BufDepth,
    parameter int unsigned Slots = NumSlots,
    parameter int unsigned Holds = HoldDepth,
    localparam int unsigned PtrW = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned SlotIdxW = $clog2(Slots),
    localparam int unsigned HoldW = (Holds > 1) ? $clog2(Holds) : 1,
    localparam int unsigned LocationW = (SlotIdxW > HoldW) ? SlotIdxW : HoldW
) (
    input logic      clk_i,
    input logic      rst_ni,
    input timebase_t tb_i,

    // HIT WRITE
    input logic                write_i,
    input logic     [PtrW-1:0] write_addr_i,
    input logic     [BinW-1:0] write_bin_i,
    input buf_hit_t            write_hit_i,

    // REQUEST AND STREAM
    input  logic          walk_req_valid_i,
    input  walk_request_t walk_req_i,
    output logic          walk_req_ready_o,
    output logic          walk_valid_o,
    output walk_beat_t    walk_beat_o,
    input  logic          walk_ready_i,

    // LIST TABLES
    output logic                          read_set_o,
    output logic [SlotIdxW-1:0]           read_slot_o,
    output logic [SlotIdxW-1:0]           slot_index_o,
    input  logic [    PtrW-1:0]           slot_head_i,
    input  logic [  CountW-1:0]           slot_count_i,
    input  logic                          slot_truncated_i,
    input  logic [   Holds-1:0]           hold_valid_i,
    input  logic [   Holds-1:0][BinW-1:0] hold_bin_i,
    output logic [   HoldW-1:0]           hold_index_o,
    input  logic [    PtrW-1:0]           hold_head_i,
    input  logic [  CountW-1:0]           hold_count_i,
    input  logic                          hold_truncated_i,
    output logic [    PtrW-1:0]           ptr_o,
    input  logic [    PtrW-1:0]           next_ptr_i,
    output logic                          read_o,

    // LIST EVENTS
    input  logic             move_i,
    input  logic [HoldW-1:0] move_index_i,
    input  logic [Holds-1:0] timeout_i,
    output logic             expire_done_o,
    output logic             release_o,
    output logic [HoldW-1:0] release_index_o,

    output logic                 location_valid_o,
    output logic                 location_hold_o,
    output logic [LocationW-1:0] location_index_o
);

  localparam int unsigned Requests = 2;  // the walked request and one behind it
  localparam int unsigned RequestCountW = $clog2(Requests + 1);
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoLevelW = $clog2(FifoDepth + 1);
  localparam int unsigned Tags = FifoDepth;  // status beats in the stage and the FIFO
  localparam int unsigned TagPtrW = $clog2(Tags);
  localparam int unsigned TagCountW = $clog2(Tags + 1);
  localparam int unsigned HoldNeedLag = 2;  // cycles until hold_need_i counts a delivered stream
  localparam int unsigned Releases = 2;
  localparam int unsigned SpareW = WordW - 1 - BinW - ColW - RowW - TotW;

  typedef struct packed {
    logic              parity;
    logic [SpareW-1:0] spare;
    logic [BinW-1:0]   bin;
    buf_hit_t          hit;
  } ram_word_t;

  typedef struct packed {
    logic                 valid;
    logic                 hold;
    logic [LocationW-1:0] index;
  } location_t;

  typedef struct packed {
    logic [BinW-1:0] bin;
    logic            last;
    location_t       location;
  } request_t;

  typedef struct packed {
    logic                armed;
    logic [SlotIdxW-1:0] slot;
  } tag_t;

  typedef struct packed {
    logic             valid;
    logic [HoldW-1:0] index;
  } release_t;

  // HIT SRAM
  ram_word_t write_word;
  ram_word_t read_word;
  logic issue_read;
  logic issue_eos;
  logic [PtrW-1:0] cursor;

  always_comb begin
    write_word = '0;
    write_word.bin = write_bin_i;
    write_word.hit = write_hit_i;
    write_word.parity = ^{write_bin_i, write_hit_i};
  end

  plt_ram_1p #(
      .Depth(Depth),
      .Width(WordW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (write_i || issue_read),
      .we_i   (write_i),
      .addr_i (write_i ? write_addr_i : cursor),
      .wdata_i(write_word),
      .rdata_o(read_word)
  );

  // STATE
  request_t request_q[Requests];
  request_t request_d[Requests];
  logic [RequestCountW-1:0] count_q, count_d;
  logic ready_q;
  logic started_q, started_d;
  logic finished_q, finished_d;  // an empty list seen before it was lost
  logic [PtrW-1:0] ptr_q, ptr_d;
  logic [CountW-1:0] remaining_q, remaining_d;
  logic truncated_q, truncated_d;
  release_t release_q[Releases];
  release_t release_d[Releases];

  // REQUEST RESOLUTION
  logic unused_word_tick;
  logic accept;
  logic [SlotIdxW-1:0] expire_slot;
  logic [BinW-1:0] expire_bin;
  logic [BinW-1:0] request_age;
  logic request_live;
  logic request_in_slot;
  logic request_in_hold;
  logic request_moving;
  logic [Holds-1:0] hold_hit;
  logic [HoldW-1:0] hold_hit_index;
  location_t request_location;

  assign walk_req_ready_o = ready_q;
  assign unused_word_tick = tb_i.word_tick;
  assign accept = walk_req_valid_i && walk_req_ready_o;

  assign expire_slot = tb_i.bin[SlotIdxW-1:0];
  assign expire_bin = tb_i.bin - BinW'(Slots);
  assign request_age = tb_i.bin - walk_req_i.bin;
  assign request_live = tb_i.live_any && (request_age <= tb_i.live_max)
      && (32'(request_age) < Slots);
  assign request_in_slot = !walk_req_i.held && request_live && !tb_i.sync;
  assign request_in_hold = (walk_req_i.held || (32'(request_age) >= Slots)) && !tb_i.sync;

  // A held bin that times out carries the label of the bin moved in at the same tick, so it
  // is left out, and the moving bin is found before it reaches the table.
  always_comb begin
    hold_hit = '0;
    hold_hit_index = '0;
    for (int unsigned h = 0; h < Holds; h++) begin
      hold_hit[h] = hold_valid_i[h] && !timeout_i[h] && (hold_bin_i[h] == walk_req_i.bin);
      if (hold_hit[h]) begin
        hold_hit_index = HoldW'(h);
      end
    end
  end

  assign request_moving = move_i && (walk_req_i.bin == expire_bin);

  always_comb begin
    request_location = '0;
    if (request_in_slot) begin
      request_location.valid = 1'b1;
      request_location.index[SlotIdxW-1:0] = walk_req_i.bin[SlotIdxW-1:0];
    end else begin
      request_location.hold = 1'b1;
      if (request_moving) begin
        request_location.index[HoldW-1:0] = move_index_i;
      end else begin
        request_location.index[HoldW-1:0] = hold_hit_index;
      end
      request_location.valid = request_in_hold && (request_moving || (hold_hit != '0));
    end
  end

  assign read_set_o  = accept && request_in_slot;
  assign read_slot_o = walk_req_i.bin[SlotIdxW-1:0];

  // HEAD OF THE QUEUE
  request_t head;
  logic head_valid;
  logic head_last;
  logic [CountW-1:0] head_count;
  logic head_truncated;
  logic reads_left;
  logic expired;
  logic last_read;
  logic head_done;
  logic later_reader_in_hold;
  logic release_pending;
  logic release_now;

  assign head = request_q[0];
  assign head_valid = (count_q != '0);
  assign head_last = head.last && !bin_claimed(walk_req_i.claim, head.bin, head.location.hold);

  assign slot_index_o = head.location.index[SlotIdxW-1:0];
  assign hold_index_o = head.location.index[HoldW-1:0];
  assign location_valid_o = head_valid && head.location.valid;
  assign location_hold_o = head.location.hold;
  assign location_index_o = head.location.index;

  // A walk takes its list from the table in the cycle of its first beat. The list can no longer
  // grow then, because the request set the read bit, and a move to hold keeps it intact.
  always_comb begin
    if (started_q) begin
      cursor = ptr_q;
      head_count = remaining_q;
      head_truncated = truncated_q;
    end else begin
      cursor = head.location.hold ? hold_head_i : slot_head_i;
      head_count = head.location.hold ? hold_count_i : slot_count_i;
      head_truncated = head.location.hold ? hold_truncated_i : slot_truncated_i;
      if (finished_q) begin
        head_truncated = truncated_q;
      end
    end
  end

  assign reads_left = head.location.valid && (head_count != '0);
  assign expired = !head.location.valid && !finished_q && (!started_q || (remaining_q != '0));
  assign last_read = issue_read && (head_count == CountW'(1));
  assign head_done = head_valid && head_last && head.location.valid && !head.location.hold
      && (head_count == '0);
  assign ptr_o = cursor;
  assign read_o = issue_read;

  always_comb begin
    later_reader_in_hold = 1'b0;
    for (int unsigned e = 1; e < Requests; e++) begin
      if ((RequestCountW'(e) < count_q) && (request_q[e].location == head.location)) begin
        later_reader_in_hold = 1'b1;
      end
    end
  end

  // The last reader gives its hold entry back once its reads are issued, so the hits it still
  // streams are already out of the list.
  assign release_now = head_last && head.location.valid && head.location.hold
      && !later_reader_in_hold && !release_pending && (last_read || issue_eos);

  // ISSUE
  logic [FifoLevelW-1:0] fifo_level;
  logic stage_valid_q;
  logic room;

  assign room = (32'(fifo_level) + 32'(stage_valid_q)) < FifoDepth;
  assign issue_read = head_valid && room && reads_left && !write_i;
  assign issue_eos = head_valid && room && !reads_left;

  always_comb begin
    started_d = started_q;
    ptr_d = ptr_q;
    remaining_d = remaining_q;
    truncated_d = truncated_q;
    if (issue_read) begin
      started_d = 1'b1;
      ptr_d = next_ptr_i;
      remaining_d = head_count - 1'b1;
      truncated_d = head_truncated;
    end
    finished_d = finished_q || (head_valid && !started_q && head.location.valid
                                && (head_count == '0));
    if (finished_d && !finished_q) begin
      truncated_d = head_truncated;
    end
    if (issue_eos) begin
      started_d  = 1'b0;
      finished_d = 1'b0;
    end
  end

  // RELEASES
  // The free list takes a release only outside tick and sync cycles. Two pending entries cover
  // a decision in a tick cycle and the one after it, because ticks are 8 cycles apart.
  logic [Holds-1:0] released;

  assign release_o = release_q[0].valid && !tb_i.tick && !tb_i.sync;
  assign release_index_o = release_q[0].index;

  always_comb begin
    released = '0;
    if (release_o) begin
      released[release_index_o] = 1'b1;
    end
  end

  // A request taken after the decision can still point at the entry, and must not free it twice.
  always_comb begin
    release_pending = 1'b0;
    for (int unsigned r = 0; r < Releases; r++) begin
      if (release_q[r].valid && (release_q[r].index == head.location.index[HoldW-1:0])) begin
        release_pending = 1'b1;
      end
    end
  end

  always_comb begin
    release_t queue[Releases];
    int unsigned fill;

    for (int unsigned r = 0; r < Releases; r++) begin
      queue[r] = release_q[r];
      if (tb_i.sync || timeout_i[release_q[r].index]) begin
        queue[r].valid = 1'b0;
      end
    end
    if (release_o) begin
      queue[0].valid = 1'b0;
    end

    for (int unsigned r = 0; r < Releases; r++) begin
      release_d[r] = '0;
    end
    fill = 0;
    for (int unsigned r = 0; r < Releases; r++) begin
      if (queue[r].valid && (fill < Releases)) begin
        release_d[fill] = queue[r];
        fill++;
      end
    end
    // A time-out in the decision cycle has freed the entry already, and a bin may be moving in.
    if (release_now && !tb_i.sync && !timeout_i[head.location.index[HoldW-1:0]]
        && (fill < Releases)) begin
      release_d[fill].valid = 1'b1;
      release_d[fill].index = head.location.index[HoldW-1:0];
    end
  end

  // LOCATION TRACKING
  // Every queued request follows its list into a hold entry, and loses it when the list is
  // freed, so no walk ever reads an entry that has been recycled.
  request_t tracked[Requests];

  always_comb begin
    for (int unsigned e = 0; e < Requests; e++) begin
      location_t location;
      location = request_q[e].location;
      if (location.valid && !location.hold && tb_i.tick
          && (location.index[SlotIdxW-1:0] == expire_slot)) begin
        location.valid = move_i;
        location.hold = 1'b1;
        location.index = '0;
        location.index[HoldW-1:0] = move_index_i;
      end else if (location.valid && location.hold
                   && (timeout_i[location.index[HoldW-1:0]]
                       || released[location.index[HoldW-1:0]])) begin
        location.valid = 1'b0;
      end
      if (tb_i.sync || (RequestCountW'(e) >= count_q)) begin
        location.valid = 1'b0;
      end
      tracked[e] = request_q[e];
      tracked[e].location = location;
      if (bin_claimed(walk_req_i.claim, request_q[e].bin, request_q[e].location.hold)) begin
        tracked[e].last = 1'b0;
      end
    end
    if (release_now) begin
      tracked[0].location.valid = 1'b0;
    end
  end

  always_comb begin
    request_t incoming;
    logic [RequestCountW-1:0] kept;

    incoming.bin = walk_req_i.bin;
    incoming.last = walk_req_i.last;
    incoming.location = request_location;
    if (request_location.hold && released[request_location.index[HoldW-1:0]]) begin
      incoming.location.valid = 1'b0;
    end

    for (int unsigned e = 0; e < Requests; e++) begin
      if (!issue_eos) begin
        request_d[e] = tracked[e];
      end else if (e + 1 < Requests) begin
        request_d[e] = tracked[e+1];
      end else begin
        request_d[e] = '0;
      end
    end
    kept = count_q - RequestCountW'(issue_eos);
    for (int unsigned e = 0; e < Requests; e++) begin
      if (RequestCountW'(e) >= kept) begin
        request_d[e] = '0;
      end
    end
    for (int unsigned e = 0; e < Requests; e++) begin
      if (accept && (RequestCountW'(e) == kept)) begin
        request_d[e] = incoming;
      end
    end
    count_d = kept + RequestCountW'(accept);
  end

  // STAGE
  logic stage_eos_q;
  walk_status_e stage_status_q;
  logic direct_eos;
  walk_status_e issue_status;
  logic parity_error_q;
  logic hit_error;

  assign direct_eos = issue_eos && !stage_valid_q;
  assign hit_error  = stage_valid_q && !stage_eos_q && (^read_word);

  always_comb begin
    if (expired) begin
      issue_status = WalkExpired;
    end else if (head_truncated) begin
      issue_status = WalkTruncated;
    end else begin
      issue_status = WalkComplete;
    end
  end

  // OUTPUT FIFO
  logic push;
  logic push_ready;
  logic push_eos;
  walk_status_e push_status;
  walk_beat_t push_beat;

  // A hit with a parity error is dropped and its stream ends truncated. A status beat skips
  // the stage when the stage is empty.
  assign push = (stage_valid_q && (stage_eos_q || !hit_error)) || direct_eos;
  assign push_eos = stage_valid_q ? stage_eos_q : direct_eos;
  assign push_status = stage_valid_q ? stage_status_q : issue_status;

  always_comb begin
    push_beat = '0;
    if (push_eos) begin
      push_beat.eos = 1'b1;
      push_beat.status = push_status;
      if ((push_status == WalkComplete) && parity_error_q) begin
        push_beat.status = WalkTruncated;
      end
    end else begin
      push_beat.hit = read_word.hit;
    end
  end

  plt_fifo #(
      .Width($bits(walk_beat_t)),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (push_ready),
      .in_data_i  (push_beat),
      .out_valid_o(walk_valid_o),
      .out_ready_i(walk_ready_i),
      .out_data_o (walk_beat_o),
      .level_o    (fifo_level)
  );

  // DELIVERY TAGS
  // A last reader that has read a slot still looks unfinished to hold_need_i until its status
  // beat has left and HoldNeedLag cycles have passed. Its tag marks the slot meanwhile, and the
  // slot is freed instead of held when it expires in that time.
  tag_t tag_q[Tags];
  tag_t tag_d[Tags];
  tag_t lag_q[HoldNeedLag];
  tag_t lag_d[HoldNeedLag];
  logic [TagPtrW-1:0] tag_read_q, tag_read_d;
  logic [TagPtrW-1:0] tag_write_q, tag_write_d;
  logic [TagCountW-1:0] tag_count_q, tag_count_d;
  logic eos_out;
  logic done_match;
  logic later_reader_in_slot;

  assign eos_out = walk_valid_o && walk_ready_i && walk_beat_o.eos;

  // Slots alias every Slots bins, so a claim can drop a tag that was still good. That only
  // costs a hold entry.
  function automatic logic tag_dropped(input logic [SlotIdxW-1:0] slot);
    logic [SlotIdxW-1:0] distance;
    distance = walk_req_i.claim.end_bin[SlotIdxW-1:0] - slot;
    return tb_i.sync || (tb_i.tick && (slot == expire_slot))
        || (walk_req_i.claim.valid && (32'(distance) < 32'(walk_req_i.claim.window)));
  endfunction

  function automatic logic [TagPtrW-1:0] tag_next(input logic [TagPtrW-1:0] ptr);
    return (ptr == TagPtrW'(Tags - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    done_match = head_done && (head.location.index[SlotIdxW-1:0] == expire_slot);
    for (int unsigned t = 0; t < Tags; t++) begin
      if (tag_q[t].armed && (tag_q[t].slot == expire_slot)) begin
        done_match = 1'b1;
      end
    end
    for (int unsigned l = 0; l < HoldNeedLag; l++) begin
      if (lag_q[l].armed && (lag_q[l].slot == expire_slot)) begin
        done_match = 1'b1;
      end
    end
  end

  always_comb begin
    later_reader_in_slot = accept && (walk_req_i.bin == expire_bin);
    for (int unsigned e = 0; e < Requests; e++) begin
      if ((RequestCountW'(e) < count_q) && request_q[e].location.valid
          && !request_q[e].location.hold
          && (request_q[e].location.index[SlotIdxW-1:0] == expire_slot)
          && !((e == 0) && head_done)) begin
        later_reader_in_slot = 1'b1;
      end
    end
  end

  assign expire_done_o = tb_i.tick && done_match && !later_reader_in_slot;

  always_comb begin
    for (int unsigned t = 0; t < Tags; t++) begin
      tag_d[t] = tag_q[t];
    end
    tag_read_d = tag_read_q;
    tag_write_d = tag_write_q;

    lag_d[0] = '0;
    if (eos_out) begin
      lag_d[0] = tag_q[tag_read_q];
      tag_d[tag_read_q].armed = 1'b0;
      tag_read_d = tag_next(tag_read_q);
    end
    for (int unsigned l = 1; l < HoldNeedLag; l++) begin
      lag_d[l] = lag_q[l-1];
    end

    if (issue_eos) begin
      tag_d[tag_write_q].armed = head_last && head.location.valid && !head.location.hold;
      tag_d[tag_write_q].slot = head.location.index[SlotIdxW-1:0];
      tag_write_d = tag_next(tag_write_q);
    end

    // A tag stands for one bin only, so it is dropped when that bin leaves its slot. It is
    // also dropped when a new event claims the bin.
    for (int unsigned t = 0; t < Tags; t++) begin
      if (tag_dropped(tag_d[t].slot)) begin
        tag_d[t].armed = 1'b0;
      end
    end
    for (int unsigned l = 0; l < HoldNeedLag; l++) begin
      if (tag_dropped(lag_d[l].slot)) begin
        lag_d[l].armed = 1'b0;
      end
    end

    tag_count_d = tag_count_q + TagCountW'(issue_eos) - TagCountW'(eos_out);
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < Requests; e++) begin
        request_q[e] <= '0;
      end
      for (int unsigned r = 0; r < Releases; r++) begin
        release_q[r] <= '0;
      end
      for (int unsigned t = 0; t < Tags; t++) begin
        tag_q[t] <= '0;
      end
      for (int unsigned l = 0; l < HoldNeedLag; l++) begin
        lag_q[l] <= '0;
      end
      count_q <= '0;
      ready_q <= 1'b0;
      started_q <= 1'b0;
      finished_q <= 1'b0;
      ptr_q <= '0;
      remaining_q <= '0;
      truncated_q <= 1'b0;
      stage_valid_q <= 1'b0;
      stage_eos_q <= 1'b0;
      stage_status_q <= WalkComplete;
      parity_error_q <= 1'b0;
      tag_read_q <= '0;
      tag_write_q <= '0;
      tag_count_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Requests; e++) begin
        request_q[e] <= request_d[e];
      end
      for (int unsigned r = 0; r < Releases; r++) begin
        release_q[r] <= release_d[r];
      end
      for (int unsigned t = 0; t < Tags; t++) begin
        tag_q[t] <= tag_d[t];
      end
      for (int unsigned l = 0; l < HoldNeedLag; l++) begin
        lag_q[l] <= lag_d[l];
      end
      count_q <= count_d;
      ready_q <= (count_d < RequestCountW'(Requests));
      started_q <= started_d;
      finished_q <= finished_d;
      ptr_q <= ptr_d;
      remaining_q <= remaining_d;
      truncated_q <= truncated_d;
      stage_valid_q <= issue_read || (issue_eos && stage_valid_q);
      stage_eos_q <= issue_eos;
      stage_status_q <= issue_status;
      if (push && push_eos) begin
        parity_error_q <= 1'b0;
      end else if (hit_error) begin
        parity_error_q <= 1'b1;
      end
      tag_read_q  <= tag_read_d;
      tag_write_q <= tag_write_d;
      tag_count_q <= tag_count_d;
    end
  end

  // ASSERTIONS
  `PLT_ASSERT(push_has_room, push |-> push_ready)
  `PLT_ASSERT(read_not_on_write, issue_read |-> !write_i)
  `PLT_ASSERT(read_has_location, issue_read |-> head.location.valid)
  `PLT_ASSERT(count_in_range, count_q <= RequestCountW'(Requests))
  `PLT_ASSERT(ready_means_room, walk_req_ready_o |-> count_q < RequestCountW'(Requests))
  `PLT_ASSERT(request_taken_while_draining,
              $past(rst_ni) && (count_q < RequestCountW'(Requests)) |-> walk_req_ready_o)
  `PLT_ASSERT(tag_room, issue_eos |-> tag_count_q < TagCountW'(Tags))
  `PLT_ASSERT(tag_for_every_eos, eos_out |-> tag_count_q != '0)
  `PLT_ASSERT(release_pending_room,
              release_now |-> !release_q[Releases-1].valid || release_o || tb_i.sync)
  `PLT_ASSERT(release_outside_tick, release_o |-> !tb_i.tick && !tb_i.sync)
  `PLT_ASSERT_KNOWN(walk_valid_known, walk_valid_o)
  `PLT_ASSERT_KNOWN(walk_req_ready_known, walk_req_ready_o)
  `PLT_COVER(request_behind_draining_stream, accept && head_valid && walk_valid_o && !walk_ready_i)
  `PLT_COVER(
      queued_request_moved_to_hold,
      tb_i.tick && move_i && (count_q == RequestCountW'(Requests)) && !request_q[1].location.hold && request_q[1].location.valid && (request_q[1].location.index[SlotIdxW-1:0] == expire_slot))
  `PLT_COVER(
      walk_moved_to_hold,
      started_q && tb_i.tick && move_i && head.location.valid && !head.location.hold && (head.location.index[SlotIdxW-1:0] == expire_slot))
  `PLT_COVER(walk_expired_in_flight, issue_eos && started_q && expired)
  `PLT_COVER(release_in_tick_deferred, release_now && tb_i.tick)
  `PLT_COVER(expire_freed_after_read, expire_done_o && move_i == 1'b0)

`ifndef SYNTHESIS
  // Reads owed by the walked request, counted apart from the cursor
  int unsigned owed_q;
  int unsigned accepted_q;
  int unsigned issued_q;
  int unsigned delivered_q;
  logic [BinW-1:0] accepted_bin_q[8];
  logic [BinW-1:0] stage_bin_q;
  logic stream_waits;
  logic request_waits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= 0;
      accepted_q <= 0;
      issued_q <= 0;
      delivered_q <= 0;
    end else begin
      if (issue_eos) begin
        owed_q <= 0;
      end else if (issue_read && !started_q) begin
        owed_q <= 32'(head_count) - 1;
      end else if (issue_read) begin
        owed_q <= owed_q - 1;
      end
      if (accept) begin
        accepted_bin_q[accepted_q%8] <= walk_req_i.bin;
      end
      accepted_q  <= accepted_q + 32'(accept);
      issued_q    <= issued_q + 32'(issue_eos);
      delivered_q <= delivered_q + 32'(eos_out);
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_read) begin
      stage_bin_q <= head.bin;
    end
  end

  assign stream_waits  = walk_valid_o && !walk_ready_i;
  assign request_waits = walk_req_valid_i && !walk_req_ready_o;

  `PLT_ASSERT(release_after_last_read,
              release_now |-> (issue_eos || (started_q ? owed_q == 1 : head_count == CountW'(1))))
  `PLT_ASSERT(no_read_after_release, started_q && (owed_q == 0) |-> !issue_read)
  `PLT_ASSERT(streams_in_request_order,
              issue_eos |-> issued_q < accepted_q && head.bin == accepted_bin_q[issued_q%8])
  `PLT_ASSERT(one_status_per_request, 32'(count_q) == accepted_q - issued_q)
  `PLT_ASSERT(status_after_issue, eos_out |-> delivered_q < issued_q)
  `PLT_ASSERT(stream_stable, stream_waits |=> walk_valid_o && $stable(walk_beat_o))
  // A waiting request keeps its bin, and is withdrawn only once it has gone stale
  `PLT_ASSERT(request_stable, request_waits |=> !walk_req_valid_i || $stable(walk_req_i.bin))
  `PLT_ASSERT(hit_bin_matches,
              stage_valid_q && !stage_eos_q && !(^read_word) |-> read_word.bin == stage_bin_q)
`endif

endmodule
