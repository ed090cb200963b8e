// List ownership harness for the hit buffer at 16 entries and 8 bins.
module plt_buf_formal
  import plt_pkg::*;
#(
    parameter int unsigned Depth = 16,
    parameter int unsigned Slots = 8,
    parameter int unsigned Holds = 8,
    parameter int unsigned HoldTicks = 4,
    localparam int unsigned Lists = 1 + Slots + Holds,
    localparam int unsigned PtrW = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned TicksW = $clog2(HoldTicks)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input timebase_t                      tb_i,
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
      .tb_i            (tb_i),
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

  // LIST WALK
  // The lists are walked back to back, 16 steps in all: step j lies in list l when it falls
  // between the running count before l and that count plus l's own. A list starts at its head,
  // follows next pointers and must end at its tail. With the counts adding up to 16, reaching
  // all 16 entries means that every entry sits on exactly one list.
  localparam int unsigned TotalW = $clog2(Lists * (Depth + 1));

  logic [Lists-1:0][TotalW-1:0] list_start;
  logic [TotalW-1:0] total_count;
  logic [Depth-1:0] reached;
  logic [Lists-1:0] tail_at_end;
  logic hold_ticks_distinct;
  logic lists_partition;

  always_comb begin
    logic [PtrW-1:0] entry;

    total_count = '0;
    for (int l = 0; l < Lists; l++) begin
      list_start[l] = total_count;
      total_count += TotalW'(list_count[l]);
    end

    reached = '0;
    tail_at_end = '1;
    entry = '0;
    for (int j = 0; j < Depth; j++) begin
      entry = next[entry];
      for (int l = 0; l < Lists; l++) begin
        if ((list_count[l] != '0) && (list_start[l] == TotalW'(j))) begin
          entry = list_head[l];
        end
      end
      reached[entry] = 1'b1;
      for (int l = 0; l < Lists; l++) begin
        if ((list_count[l] != '0) && (list_start[l] + TotalW'(list_count[l]) == TotalW'(j + 1))
            && (entry != list_tail[l])) begin
          tail_at_end[l] = 1'b0;
        end
      end
    end

    hold_ticks_distinct = 1'b1;
    for (int h = 0; h < Holds; h++) begin
      for (int g = h + 1; g < Holds; g++) begin
        if (hold_valid[h] && hold_valid[g] && (hold_ticks[h] == hold_ticks[g])) begin
          hold_ticks_distinct = 1'b0;
        end
      end
    end
  end

  assign lists_partition = (total_count == TotalW'(Depth)) && (&reached) && (&tail_at_end);

`ifdef FORMAL
  // Start from reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assert (total_count == TotalW'(Depth));
      assert (&reached);
      assert (&tail_at_end);
      assert (hold_ticks_distinct);
    end
  end
`else
  every_entry_on_one_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lists_partition);
  hold_timeouts_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_ticks_distinct);
`endif

endmodule
