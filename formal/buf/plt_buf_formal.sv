// List ownership harness for the hit buffer at 16 entries and 8 bins.
module plt_buf_formal
  import plt_pkg::*;
#(
    parameter int unsigned Depth = 16,
    parameter int unsigned Slots = 8,
    // Fewer hold entries than bins of time-out, so that a short bound reaches both a full hold
    // table and a time-out. Valid entries differ in tick count, so no more can be in use.
    parameter int unsigned Holds = 2,  // 8 in the chip
    parameter int unsigned HoldTicks = 3,  // hold time-out in bins, 256 in the chip
    localparam int unsigned Lists = 1 + Slots + Holds,
    localparam int unsigned PtrW = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned TicksW = $clog2(HoldTicks)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input timebase_t                      tb_next_i,
    input logic          [LateLimitW-1:0] late_limit_i,
    input buf_append_t                    append_i,
    input logic                           hold_need_i,
    input logic                           walk_req_valid_i,
    input walk_request_t                  walk_req_i,
    input logic                           walk_ready_i
);

  append_status_t status;
  logic expire_late;
  logic walk_req_ready;
  logic walk_valid;
  walk_beat_t walk_beat;

  plt_buf #(
      .Depth(Depth),
      .Slots(Slots),
      .Holds(Holds),
      .HoldTicks(HoldTicks)
  ) u_buf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tb_next_i       (tb_next_i),
      .late_limit_i    (late_limit_i),
      .append_i        (append_i),
      .status_o        (status),
      .hold_need_i     (hold_need_i),
      .expire_late_o   (expire_late),
      .walk_req_valid_i(walk_req_valid_i),
      .walk_req_i      (walk_req_i),
      .walk_req_ready_o(walk_req_ready),
      .walk_valid_o    (walk_valid),
      .walk_beat_o     (walk_beat),
      .walk_ready_i    (walk_ready_i)
  );

  // TIME BASE
  // The buffer's own copy, as the harness reads the rest of its state.
  timebase_t tb_q;

  assign tb_q = u_buf.tb_q;

  // LISTS
  // The free list is list 0, bin slots follow, then hold entries. An idle hold entry counts as
  // an empty list, whatever its stale fields say.
  logic [Lists-1:0][PtrW-1:0] list_head;
  logic [Lists-1:0][PtrW-1:0] list_tail;
  logic [Lists-1:0][CountW-1:0] list_count;
  logic [Depth-1:0][PtrW-1:0] next;
  logic [Holds-1:0] hold_valid;
  logic [Holds-1:0][TicksW-1:0] hold_ticks;

  always_comb begin
    list_head[0]  = u_buf.free_q.head;
    list_tail[0]  = u_buf.free_q.tail;
    list_count[0] = u_buf.free_q.count;
    for (int s = 0; s < Slots; s++) begin
      list_head[1+s]  = u_buf.slot_q[s].list.head;
      list_tail[1+s]  = u_buf.slot_q[s].list.tail;
      list_count[1+s] = u_buf.slot_q[s].list.count;
    end
    for (int h = 0; h < Holds; h++) begin
      hold_valid[h] = u_buf.hold_q[h].valid;
      hold_ticks[h] = u_buf.hold_q[h].ticks;
      list_head[1+Slots+h] = u_buf.hold_q[h].list.head;
      list_tail[1+Slots+h] = u_buf.hold_q[h].list.tail;
      list_count[1+Slots+h] = hold_valid[h] ? u_buf.hold_q[h].list.count : '0;
    end
    for (int i = 0; i < Depth; i++) begin
      next[i] = u_buf.next_q[i];
    end
  end

  // OWNER SHADOW
  // Every entry carries the list it is on and its rank from that list's head, moved by the
  // buffer's own list events. The checks below are then local to one entry or one list, which
  // keeps each step of the proof far smaller than a walk of every list.
  localparam int unsigned ListW = $clog2(Lists);
  localparam int unsigned SlotIdxW = $clog2(Slots);
  localparam int unsigned HoldW = $clog2(Holds);
  localparam int unsigned TotalW = $clog2(Lists * (1 << CountW));

  logic [Depth-1:0][ListW-1:0] owner_q, owner_d;
  logic [Depth-1:0][PtrW-1:0] rank_q, rank_d;
  logic append_store;
  logic move;
  logic [HoldW-1:0] move_index;
  logic release_take;
  logic [HoldW-1:0] release_index;
  logic [SlotIdxW-1:0] expire_slot;
  logic [SlotIdxW-1:0] append_slot;
  logic [CountW-1:0] append_rank;
  logic [Holds-1:0] timeout;
  logic [CountW-1:0] remain_count;
  logic [CountW-1:0] first_count;

  assign append_store = u_buf.append_store;
  assign move = u_buf.move;
  assign move_index = u_buf.move_index;
  assign release_take = u_buf.release_take;
  assign release_index = u_buf.release_index;

  assign expire_slot = tb_q.bin[SlotIdxW-1:0];
  assign append_slot = append_i.bin[SlotIdxW-1:0];
  assign append_rank = (tb_q.tick && (append_slot == expire_slot)) ? '0 : list_count[1+append_slot];
  assign remain_count = list_count[0] - CountW'(append_store);
  assign first_count = (tb_q.tick && !move) ? list_count[1+expire_slot] : '0;

  always_comb begin
    for (int h = 0; h < Holds; h++) begin
      timeout[h] = tb_q.tick && hold_valid[h] && (hold_ticks[h] == TicksW'(HoldTicks - 1));
    end
  end

  // A list joined to the free list lands behind what is left of it, and a time-out or release
  // lands behind the expired slot of the same cycle.
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      owner_d[i] = owner_q[i];
      rank_d[i]  = rank_q[i];
      if (tb_q.sync) begin
        owner_d[i] = '0;
        rank_d[i]  = PtrW'(i);
      end else if (owner_q[i] == '0) begin
        if (append_store && (PtrW'(i) == list_head[0])) begin
          owner_d[i] = ListW'(1 + append_slot);
          rank_d[i]  = PtrW'(append_rank);
        end else if (append_store) begin
          rank_d[i] = rank_q[i] - 1'b1;
        end
      end else if (owner_q[i] <= ListW'(Slots)) begin
        if (tb_q.tick && (owner_q[i] == ListW'(1 + expire_slot))) begin
          if (move) begin
            owner_d[i] = ListW'(1 + Slots + move_index);
          end else begin
            owner_d[i] = '0;
            rank_d[i]  = rank_q[i] + PtrW'(remain_count);
          end
        end
      end else begin
        if (timeout[HoldW'(owner_q[i]-ListW'(1+Slots))]
            || (release_take && (owner_q[i] == ListW'(1 + Slots + release_index)))) begin
          owner_d[i] = '0;
          rank_d[i]  = rank_q[i] + PtrW'(remain_count) + PtrW'(first_count);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Depth; i++) begin
        owner_q[i] <= '0;
        rank_q[i]  <= PtrW'(i);
      end
    end else begin
      owner_q <= owner_d;
      rank_q  <= rank_d;
    end
  end

  // OWNERSHIP CHECKS
  // Ranks run from 0 at the head to count - 1 at the tail and step by one along next pointers,
  // and no two entries share a list and a rank. With the owner counts equal to the list counts,
  // each list then holds exactly the entries that name it.
  logic [TotalW-1:0] total_count;
  logic [Lists-1:0][CountW-1:0] owned_count;
  logic [Depth-1:0] entry_ranked;
  logic [Depth-1:0] entry_linked;
  logic [Depth-1:0] entry_unique;
  logic [Lists-1:0] head_ranked;
  logic [Lists-1:0] tail_ranked;
  logic [Lists-1:0] owner_counted;
  logic [Lists-1:0] count_range;
  logic hold_ticks_distinct;
  logic hold_ticks_range;
  logic walker_release_apart;

  always_comb begin
    total_count = '0;
    for (int l = 0; l < Lists; l++) begin
      total_count += TotalW'(list_count[l]);
      count_range[l] = (list_count[l] <= CountW'(Depth));
      head_ranked[l] = (list_count[l] == '0)
          || ((owner_q[list_head[l]] == ListW'(l)) && (rank_q[list_head[l]] == '0));
      tail_ranked[l] = (list_count[l] == '0) || ((owner_q[list_tail[l]] == ListW'(l))
          && (CountW'(rank_q[list_tail[l]]) + 1'b1 == list_count[l]));
      owned_count[l] = '0;
      for (int i = 0; i < Depth; i++) begin
        owned_count[l] += CountW'(owner_q[i] == ListW'(l));
      end
      owner_counted[l] = (owned_count[l] == list_count[l]);
    end

    for (int i = 0; i < Depth; i++) begin
      logic [CountW-1:0] count;
      logic [CountW-1:0] after;
      count = list_count[owner_q[i]];
      after = CountW'(rank_q[i]) + 1'b1;
      entry_ranked[i] = (owner_q[i] < ListW'(Lists)) && (CountW'(rank_q[i]) < count);
      if (after == count) begin
        entry_linked[i] = (list_tail[owner_q[i]] == PtrW'(i));
      end else begin
        entry_linked[i] = (owner_q[next[i]] == owner_q[i]) && (rank_q[next[i]] == PtrW'(after));
      end
      entry_unique[i] = 1'b1;
      for (int j = i + 1; j < Depth; j++) begin
        if ((owner_q[i] == owner_q[j]) && (rank_q[i] == rank_q[j])) begin
          entry_unique[i] = 1'b0;
        end
      end
    end

    hold_ticks_distinct = 1'b1;
    hold_ticks_range = 1'b1;
    for (int h = 0; h < Holds; h++) begin
      if (hold_valid[h] && (32'(hold_ticks[h]) >= HoldTicks)) begin
        hold_ticks_range = 1'b0;
      end
      for (int g = h + 1; g < Holds; g++) begin
        if (hold_valid[h] && hold_valid[g] && (hold_ticks[h] == hold_ticks[g])) begin
          hold_ticks_distinct = 1'b0;
        end
      end
    end
  end

  assign walker_release_apart = !u_buf.release_req || (!tb_q.tick && !tb_q.sync);

  // REACHED STATES
  logic free_empty;
  logic hold_full;
  logic timeout_moved;
  logic release_kept;

  assign free_empty = (list_count[0] == '0);
  assign hold_full = tb_q.tick && hold_need_i && !u_buf.expire_done && !move;
  assign timeout_moved = (timeout != '0) && move && (list_count[1+expire_slot] != '0);
  assign release_kept = release_take && (list_count[1+Slots+release_index] != '0);

`ifdef FORMAL
  // Start from reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Without the walker its releases are free, apart from the gating of its release_o, which
  // keeps them out of tick and sync cycles.
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (walker_release_apart);
      assert (total_count == TotalW'(Depth));
      assert (&owner_counted);
      assert (&count_range);
      assert (&entry_ranked);
      assert (&entry_linked);
      assert (&entry_unique);
      assert (&head_ranked);
      assert (&tail_ranked);
      assert (hold_ticks_distinct);
      assert (hold_ticks_range);

      // An empty free list takes 18 cycles from reset, beyond the bound, so only the
      // simulation twin covers it.
      cover (hold_full);
      cover (timeout_moved);
      cover (release_kept);
    end
  end
`else
  lists_add_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni) total_count == TotalW'(Depth));
  owners_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &owner_counted);
  counts_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &count_range);
  entries_ranked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &entry_ranked);
  entries_linked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &entry_linked);
  entries_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &entry_unique);
  heads_ranked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &head_ranked);
  tails_ranked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &tail_ranked);
  hold_timeouts_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_ticks_distinct);
  hold_ticks_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_ticks_range);
  walker_releases_outside_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walker_release_apart);
  free_list_emptied :
  cover property (@(posedge clk_i) disable iff (!rst_ni) free_empty);
  hold_table_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hold_full);
  hold_timed_out_on_move :
  cover property (@(posedge clk_i) disable iff (!rst_ni) timeout_moved);
  hold_released :
  cover property (@(posedge clk_i) disable iff (!rst_ni) release_kept);
`endif

endmodule
