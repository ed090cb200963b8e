// Hit buffer of one region: bin lists, hold lists and the free list.
`include "plt_assert.svh"

module plt_buf
  import plt_pkg::*;
#(
    parameter int unsigned Depth = BufDepth,
    parameter int unsigned Slots = NumSlots,
    parameter int unsigned Holds = HoldDepth,
    parameter int unsigned HoldTicks = HoldAgeLimit - Horizon,
    localparam int unsigned PtrW = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned SlotIdxW = $clog2(Slots),
    localparam int unsigned HoldW = (Holds > 1) ? $clog2(Holds) : 1,
    localparam int unsigned TicksW = $clog2(HoldTicks),
    localparam int unsigned LocationW = (SlotIdxW > HoldW) ? SlotIdxW : HoldW
) (
    input logic clk_i,
    input logic rst_ni,
    input timebase_t tb_next_i,
    input logic [LateLimitW-1:0] late_limit_i,

    input  buf_append_t    append_i,
    output append_status_t status_o,

    input  logic hold_need_i,
    output logic expire_late_o,

    input  logic          walk_req_valid_i,
    input  walk_request_t walk_req_i,
    output logic          walk_req_ready_o,
    output logic          walk_valid_o,
    output walk_beat_t    walk_beat_o,
    input  logic          walk_ready_i
);

  typedef struct packed {
    logic [PtrW-1:0]   head;
    logic [PtrW-1:0]   tail;
    logic [CountW-1:0] count;
  } list_t;

  typedef struct packed {
    list_t list;
    logic  truncated;
    logic  late;
    logic  read;
  } slot_t;

  typedef struct packed {
    logic              valid;
    logic [BinW-1:0]   bin;
    list_t             list;
    logic              truncated;
    logic [TicksW-1:0] ticks;
  } hold_t;

  localparam list_t ListEmpty = '0;
  localparam slot_t SlotEmpty = '0;

  `PLT_ASSERT_STATIC(slots_pow2, (1 << SlotIdxW) == Slots)
  `PLT_ASSERT_STATIC(slots_in_horizon, Slots <= Horizon)
  `PLT_ASSERT_STATIC(depth_pow2, (1 << PtrW) == Depth)

  // Join list b behind list a
  function automatic list_t list_join(input list_t a, input list_t b);
    list_t joined;
    if (a.count == '0) begin
      joined = b;
    end else if (b.count == '0) begin
      joined = a;
    end else begin
      joined.head  = a.head;
      joined.tail  = b.tail;
      joined.count = a.count + b.count;
    end
    return joined;
  endfunction

  // STATE
  timebase_t tb_q;  // equal to the tb_o of plt_timebase
  slot_t slot_q[Slots];
  slot_t slot_d[Slots];
  hold_t hold_q[Holds];
  hold_t hold_d[Holds];
  list_t free_q, free_d;
  logic [PtrW-1:0] next_q[Depth];
  logic [PtrW-1:0] next_d[Depth];
  append_status_t status_q;

  // APPEND DECISION
  logic [SlotIdxW-1:0] expire_slot;
  logic [SlotIdxW-1:0] late_slot_q;  // copy of expire_slot for the late flag
  logic [SlotIdxW-1:0] append_slot;
  logic [BinW-1:0] append_age;
  logic append_fresh;
  logic append_live;
  logic [PtrW-1:0] append_tail;
  logic [CountW-1:0] append_count;
  logic append_read;
  append_result_e append_result;
  logic append_store;
  logic append_link;

  assign expire_slot = tb_q.bin[SlotIdxW-1:0];
  assign append_slot = append_i.bin[SlotIdxW-1:0];
  assign append_age = tb_q.bin - append_i.bin;

  // In a tick cycle the slot of age 0 still holds the expiring bin, so an append to it sees a
  // cleared slot.
  assign append_fresh = tb_q.tick && (append_slot == expire_slot);
  assign append_tail = slot_q[append_slot].list.tail;
  assign append_count = append_fresh ? '0 : slot_q[append_slot].list.count;
  assign append_read = !append_fresh && slot_q[append_slot].read;

  // A hit that meets the flush of a sync is stamped in the old time base.
  assign append_live = tb_q.live_any && !tb_q.sync && (append_age <= tb_q.live_max)
      && (32'(append_age) < Slots);

  always_comb begin
    if (!append_live) begin
      append_result = AppendBeyond;
    end else if ((append_age > BinW'(late_limit_i)) || append_read) begin
      append_result = AppendLate;
    end else if (free_q.count == '0) begin
      append_result = AppendOverflow;
    end else begin
      append_result = AppendStored;
    end
  end

  assign append_store = append_i.valid && (append_result == AppendStored);
  assign append_link  = append_store && (append_count != '0);

  // EXPIRY AND HOLD
  list_t expire_list;
  logic expire_truncated;
  logic [Holds-1:0] timeout;
  logic [Holds-1:0] hold_open;
  logic move;
  logic [HoldW-1:0] move_index;
  logic expire_free;
  logic expire_done;
  list_t timeout_list;

  assign expire_list = slot_q[expire_slot].list;
  assign expire_truncated = slot_q[expire_slot].truncated;

  // The late flag selects its slot from a copy of its own, because the bin of tb_q fans out to
  // every slot select and made this output the longest path of the unit. The copy has no reset,
  // which keeps synthesis from merging it into tb_q, and it is read only in tick cycles.
  always_ff @(posedge clk_i) begin
    late_slot_q <= tb_next_i.bin[SlotIdxW-1:0];
  end

  assign expire_late_o = tb_q.tick && slot_q[late_slot_q].late;

  // Time-outs and open hold entries
  always_comb begin
    timeout = '0;
    hold_open = '0;
    timeout_list = ListEmpty;
    for (int unsigned h = 0; h < Holds; h++) begin
      timeout[h]   = tb_q.tick && hold_q[h].valid && (hold_q[h].ticks == TicksW'(HoldTicks - 1));
      hold_open[h] = !hold_q[h].valid || timeout[h];
      if (timeout[h]) begin
        timeout_list = hold_q[h].list;
      end
    end
  end

  // Lowest open hold entry
  always_comb begin
    move_index = '0;
    for (int unsigned h = Holds; h > 0; h--) begin
      if (hold_open[h-1]) begin
        move_index = HoldW'(h - 1);
      end
    end
  end

  // A bin whose last reader has issued every read is freed whatever hold_need_i says, because
  // hold_need_i lags the end of a stream by a few cycles.
  assign move = tb_q.tick && hold_need_i && !expire_done && (hold_open != '0);
  assign expire_free = tb_q.tick && !move;

  // WALKER
  logic ram_write;
  logic read_set;
  logic [SlotIdxW-1:0] read_slot;
  logic [SlotIdxW-1:0] walk_slot;
  logic [HoldW-1:0] walk_hold;
  logic [Holds-1:0] hold_valid;
  logic [Holds-1:0][BinW-1:0] hold_bin;
  logic [PtrW-1:0] walk_ptr;
  logic walk_read;
  logic release_req;
  logic [HoldW-1:0] release_index;
  logic location_valid;
  logic location_hold;
  logic [LocationW-1:0] location_index;

  // Hits are written to the free head before the append decision settles. An entry that is
  // not stored stays free, so the write is harmless.
  assign ram_write = append_i.valid && (free_q.count != '0);

  always_comb begin
    for (int unsigned h = 0; h < Holds; h++) begin
      hold_valid[h] = hold_q[h].valid;
      hold_bin[h]   = hold_q[h].bin;
    end
  end

  plt_buf_walk #(
      .Depth(Depth),
      .Slots(Slots),
      .Holds(Holds)
  ) u_walk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tb_i            (tb_q),
      .write_i         (ram_write),
      .write_addr_i    (free_q.head),
      .write_bin_i     (append_i.bin),
      .write_hit_i     (append_i.hit),
      .walk_req_valid_i(walk_req_valid_i),
      .walk_req_i      (walk_req_i),
      .walk_req_ready_o(walk_req_ready_o),
      .walk_valid_o    (walk_valid_o),
      .walk_beat_o     (walk_beat_o),
      .walk_ready_i    (walk_ready_i),
      .read_set_o      (read_set),
      .read_slot_o     (read_slot),
      .slot_index_o    (walk_slot),
      .slot_head_i     (slot_q[walk_slot].list.head),
      .slot_count_i    (slot_q[walk_slot].list.count),
      .slot_truncated_i(slot_q[walk_slot].truncated),
      .hold_valid_i    (hold_valid),
      .hold_bin_i      (hold_bin),
      .hold_index_o    (walk_hold),
      .hold_head_i     (hold_q[walk_hold].list.head),
      .hold_count_i    (hold_q[walk_hold].list.count),
      .hold_truncated_i(hold_q[walk_hold].truncated),
      .ptr_o           (walk_ptr),
      .next_ptr_i      (next_q[walk_ptr]),
      .read_o          (walk_read),
      .move_i          (move),
      .move_index_i    (move_index),
      .timeout_i       (timeout),
      .expire_done_o   (expire_done),
      .release_o       (release_req),
      .release_index_o (release_index),
      .location_valid_o(location_valid),
      .location_hold_o (location_hold),
      .location_index_o(location_index)
  );

  // FREE LIST
  logic  release_take;
  list_t release_list;
  list_t splice_first;
  list_t splice_second;
  list_t splice;
  list_t remain;
  logic  splice_link;
  logic  free_link;

  // A release is never issued in a tick cycle, so at most two lists join the free list at once.
  assign release_take = release_req && hold_q[release_index].valid;
  assign release_list = hold_q[release_index].list;
  assign splice_first = expire_free ? expire_list : ListEmpty;
  assign splice_second = tb_q.tick ? timeout_list : (release_take ? release_list : ListEmpty);
  assign splice = list_join(splice_first, splice_second);
  assign splice_link = (splice_first.count != '0) && (splice_second.count != '0);

  // Pop the free head
  always_comb begin
    remain = free_q;
    if (append_store) begin
      remain.head  = next_q[free_q.head];
      remain.count = free_q.count - 1'b1;
    end
  end

  assign free_link = (remain.count != '0) && (splice.count != '0);

  always_comb begin
    if (tb_q.sync) begin
      free_d.head  = '0;
      free_d.tail  = PtrW'(Depth - 1);
      free_d.count = CountW'(Depth);
    end else begin
      free_d = list_join(remain, splice);
    end
  end

  // NEXT POINTERS
  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      next_d[i] = next_q[i];
    end
    if (append_link) begin
      next_d[append_tail] = free_q.head;
    end
    if (splice_link) begin
      next_d[splice_first.tail] = splice_second.head;
    end
    if (free_link) begin
      next_d[remain.tail] = splice.head;
    end
    if (tb_q.sync) begin
      for (int unsigned i = 0; i < Depth; i++) begin
        next_d[i] = PtrW'(i + 1);
      end
    end
  end

  // SLOTS
  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      slot_d[s] = slot_q[s];
    end

    if (tb_q.tick) begin
      slot_d[expire_slot] = SlotEmpty;
    end

    if (append_i.valid) begin
      case (append_result)
        AppendLate: slot_d[append_slot].late = 1'b1;
        AppendOverflow: slot_d[append_slot].truncated = 1'b1;
        AppendBeyond: ;
        AppendStored: begin
          if (append_count == '0) begin
            slot_d[append_slot].list.head = free_q.head;
          end
          slot_d[append_slot].list.tail  = free_q.head;
          slot_d[append_slot].list.count = append_count + 1'b1;
        end
        default: ;
      endcase
    end

    if (read_set) begin
      slot_d[read_slot].read = 1'b1;
    end

    if (tb_q.sync) begin
      for (int unsigned s = 0; s < Slots; s++) begin
        slot_d[s] = SlotEmpty;
      end
    end
  end

  // HOLD ENTRIES
  always_comb begin
    for (int unsigned h = 0; h < Holds; h++) begin
      hold_d[h] = hold_q[h];
      if (tb_q.tick && hold_q[h].valid) begin
        hold_d[h].ticks = hold_q[h].ticks + 1'b1;
      end
      if (timeout[h] || (release_take && (release_index == HoldW'(h)))) begin
        hold_d[h].valid = 1'b0;
      end
      if (move && (move_index == HoldW'(h))) begin
        hold_d[h].valid = 1'b1;
        hold_d[h].bin = tb_q.bin - BinW'(Slots);
        hold_d[h].list = expire_list;
        hold_d[h].truncated = expire_truncated;
        hold_d[h].ticks = '0;
      end
      if (tb_q.sync) begin
        hold_d[h].valid = 1'b0;
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Slots; s++) begin
        slot_q[s] <= SlotEmpty;
      end
      for (int unsigned h = 0; h < Holds; h++) begin
        hold_q[h] <= '0;
      end
      for (int unsigned i = 0; i < Depth; i++) begin
        next_q[i] <= PtrW'(i + 1);
      end
      free_q.head <= '0;
      free_q.tail <= PtrW'(Depth - 1);
      free_q.count <= CountW'(Depth);
      status_q <= '0;
      tb_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        slot_q[s] <= slot_d[s];
      end
      for (int unsigned h = 0; h < Holds; h++) begin
        hold_q[h] <= hold_d[h];
      end
      for (int unsigned i = 0; i < Depth; i++) begin
        next_q[i] <= next_d[i];
      end
      free_q <= free_d;
      status_q.valid <= append_i.valid;
      status_q.result <= append_result;
      tb_q <= tb_next_i;
    end
  end

  assign status_o = status_q;

  // Held lists time out one at a time, because their tick counts differ. The checks and the
  // proof rely on this.
  logic hold_ticks_distinct;

  always_comb begin
    hold_ticks_distinct = 1'b1;
    for (int unsigned h = 0; h < Holds; h++) begin
      for (int unsigned g = h + 1; g < Holds; g++) begin
        if (hold_q[h].valid && hold_q[g].valid && (hold_q[h].ticks == hold_q[g].ticks)) begin
          hold_ticks_distinct = 1'b0;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  typedef enum logic [1:0] {
    OwnFree,
    OwnSlot,
    OwnHold
  } owner_e;

  owner_e owner_kind_q[Depth];
  int unsigned owner_index_q[Depth];
  int unsigned total_count;
  logic owner_consistent;
  logic walk_read_owned;
  logic hold_bins_unique;

  // Ownership shadow
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < Depth; i++) begin
        owner_kind_q[i]  <= OwnFree;
        owner_index_q[i] <= 0;
      end
    end else begin
      for (int unsigned i = 0; i < Depth; i++) begin
        owner_e kind;
        int unsigned index;
        kind  = owner_kind_q[i];
        index = owner_index_q[i];
        if (tb_q.sync) begin
          kind = OwnFree;
        end else begin
          if (tb_q.tick && (kind == OwnSlot) && (index == 32'(expire_slot))) begin
            kind  = move ? OwnHold : OwnFree;
            index = 32'(move_index);
          end else if ((kind == OwnHold)
                       && (timeout[index] || (release_take && (index == 32'(release_index)))))
              begin
            kind = OwnFree;
          end
          if (append_store && (i == 32'(free_q.head))) begin
            kind  = OwnSlot;
            index = 32'(append_slot);
          end
        end
        owner_kind_q[i]  <= kind;
        owner_index_q[i] <= index;
      end
    end
  end

  // Lists against the shadow
  always_comb begin
    logic [Depth-1:0] seen;
    int unsigned free_owned;
    int unsigned slot_owned[Slots];
    int unsigned hold_owned[Holds];
    logic [PtrW-1:0] p;

    owner_consistent = 1'b1;
    seen = '0;
    free_owned = 0;
    slot_owned = '{default: 0};
    hold_owned = '{default: 0};

    for (int unsigned i = 0; i < Depth; i++) begin
      case (owner_kind_q[i])
        OwnFree: free_owned++;
        OwnSlot: slot_owned[owner_index_q[i]]++;
        OwnHold: hold_owned[owner_index_q[i]]++;
        default: owner_consistent = 1'b0;
      endcase
    end

    total_count = 32'(free_q.count);
    if (free_owned != 32'(free_q.count)) owner_consistent = 1'b0;
    p = free_q.head;
    for (int unsigned k = 0; k < 32'(free_q.count); k++) begin
      if (seen[p] || (owner_kind_q[p] != OwnFree)) owner_consistent = 1'b0;
      seen[p] = 1'b1;
      p = next_q[p];
    end

    for (int unsigned s = 0; s < Slots; s++) begin
      total_count += 32'(slot_q[s].list.count);
      if (slot_owned[s] != 32'(slot_q[s].list.count)) owner_consistent = 1'b0;
      p = slot_q[s].list.head;
      for (int unsigned k = 0; k < 32'(slot_q[s].list.count); k++) begin
        if (seen[p] || (owner_kind_q[p] != OwnSlot) || (owner_index_q[p] != s)) begin
          owner_consistent = 1'b0;
        end
        if ((k + 1 == 32'(slot_q[s].list.count)) && (p != slot_q[s].list.tail)) begin
          owner_consistent = 1'b0;
        end
        seen[p] = 1'b1;
        p = next_q[p];
      end
    end

    for (int unsigned h = 0; h < Holds; h++) begin
      if (hold_q[h].valid) begin
        total_count += 32'(hold_q[h].list.count);
        if (hold_owned[h] != 32'(hold_q[h].list.count)) owner_consistent = 1'b0;
        p = hold_q[h].list.head;
        for (int unsigned k = 0; k < 32'(hold_q[h].list.count); k++) begin
          if (seen[p] || (owner_kind_q[p] != OwnHold) || (owner_index_q[p] != h)) begin
            owner_consistent = 1'b0;
          end
          seen[p] = 1'b1;
          p = next_q[p];
        end
      end else if (hold_owned[h] != 0) begin
        owner_consistent = 1'b0;
      end
    end

    if (seen != '1) owner_consistent = 1'b0;
  end

  always_comb begin
    hold_bins_unique = 1'b1;
    for (int unsigned h = 0; h < Holds; h++) begin
      for (int unsigned g = h + 1; g < Holds; g++) begin
        if (hold_q[h].valid && hold_q[g].valid && (hold_q[h].bin == hold_q[g].bin)) begin
          hold_bins_unique = 1'b0;
        end
      end
    end
  end

  assign walk_read_owned = location_valid
      && (owner_kind_q[walk_ptr] == (location_hold ? OwnHold : OwnSlot))
      && (owner_index_q[walk_ptr] == 32'(location_index));

  `PLT_ASSERT(list_conservation, total_count == Depth)
  `PLT_ASSERT(owner_consistent_a, owner_consistent)
  `PLT_ASSERT(walk_reads_owned_entry, walk_read |-> walk_read_owned)
  `PLT_ASSERT(write_to_free_entry, append_store |-> owner_kind_q[free_q.head] == OwnFree)
  `PLT_ASSERT(hold_bins_unique_a, hold_bins_unique)
  `PLT_ASSERT(hold_ticks_distinct_a, hold_ticks_distinct)
  `PLT_ASSERT(one_timeout_per_tick, $onehot0(timeout))
  `PLT_ASSERT(release_outside_tick, release_req |-> !tb_q.tick && !tb_q.sync)
  `PLT_ASSERT(release_of_valid_hold, release_req |-> hold_q[release_index].valid)
  `PLT_ASSERT(walk_location_held,
              location_valid && location_hold |-> hold_q[location_index[HoldW-1:0]].valid)
  `PLT_ASSERT(
      append_link_distinct,
      append_link |-> (!splice_link || append_tail != splice_first.tail) && (!free_link || append_tail != remain.tail))
  `PLT_ASSERT(splice_link_distinct, splice_link && free_link |-> splice_first.tail != remain.tail)
  `PLT_ASSERT(status_follows_append, status_o.valid == $past(append_i.valid))
  `PLT_ASSERT(free_count_range, free_q.count <= CountW'(Depth))
  `PLT_ASSERT_KNOWN(status_known, status_o.valid)
  `PLT_ASSERT_KNOWN(expire_late_known, expire_late_o)
  `PLT_ASSERT(bin_step, tb_q.tick |-> tb_q.bin == $past(tb_q.bin) + 1'b1)
  `PLT_ASSERT(late_slot_copied, tb_q.tick |-> late_slot_q == expire_slot)
  `PLT_COVER(hold_moved, move)
  `PLT_COVER(hold_table_full, tb_q.tick && hold_need_i && !expire_done && !move)
  `PLT_COVER(hold_saved_after_read, tb_q.tick && hold_need_i && expire_done)
  `PLT_COVER(hold_timed_out, timeout != '0)
  `PLT_COVER(append_overflow, append_i.valid && append_result == AppendOverflow)
`endif

  // PROOF AT REDUCED SIZE
`ifdef FORMAL
  localparam int unsigned TotalW = $clog2((Slots + Holds + 1) * (1 << CountW));

  logic [TotalW-1:0] formal_total;

  always_comb begin
    formal_total = TotalW'(free_q.count);
    for (int unsigned s = 0; s < Slots; s++) begin
      formal_total += TotalW'(slot_q[s].list.count);
    end
    for (int unsigned h = 0; h < Holds; h++) begin
      formal_total += hold_q[h].valid ? TotalW'(hold_q[h].list.count) : '0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (formal_total == TotalW'(Depth));
      assert (hold_ticks_distinct);
    end
  end
`endif

endmodule
