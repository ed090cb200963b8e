// Equivalence of mutant M32 in plt_buf_walk at the sizes of the buffer proof.
module m32_miter
  import plt_pkg::*;
#(
    parameter int unsigned Depth = 16,
    parameter int unsigned Slots = 8,
    parameter int unsigned Holds = 2,
    localparam int unsigned PtrW = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned SlotIdxW = $clog2(Slots),
    localparam int unsigned HoldW = (Holds > 1) ? $clog2(Holds) : 1,
    localparam int unsigned LocationW = (SlotIdxW > HoldW) ? SlotIdxW : HoldW
) (
    input logic clk_i,
    input logic rst_ni,
    input timebase_t tb_i,
    input logic write_i,
    input logic [PtrW-1:0] write_addr_i,
    input logic [BinW-1:0] write_bin_i,
    input buf_hit_t write_hit_i,
    input logic walk_req_valid_i,
    input walk_request_t walk_req_i,
    input logic walk_ready_i,
    input logic [PtrW-1:0] slot_head_i,
    input logic [CountW-1:0] slot_count_i,
    input logic slot_truncated_i,
    input logic [Holds-1:0] hold_valid_i,
    input logic [Holds-1:0][BinW-1:0] hold_bin_i,
    input logic [PtrW-1:0] hold_head_i,
    input logic [CountW-1:0] hold_count_i,
    input logic hold_truncated_i,
    input logic [PtrW-1:0] next_ptr_i,
    input logic move_i,
    input logic [HoldW-1:0] move_index_i,
    input logic [Holds-1:0] timeout_i
);

  logic gold_walk_req_ready, gate_walk_req_ready;
  logic gold_walk_valid, gate_walk_valid;
  walk_beat_t gold_walk_beat, gate_walk_beat;
  logic gold_read_set, gate_read_set;
  logic [SlotIdxW-1:0] gold_read_slot, gate_read_slot;
  logic [SlotIdxW-1:0] gold_slot_index, gate_slot_index;
  logic [HoldW-1:0] gold_hold_index, gate_hold_index;
  logic [PtrW-1:0] gold_ptr, gate_ptr;
  logic gold_read, gate_read;
  logic gold_expire_done, gate_expire_done;
  logic gold_release, gate_release;
  logic [HoldW-1:0] gold_release_index, gate_release_index;
  logic gold_location_valid, gate_location_valid;
  logic gold_location_hold, gate_location_hold;
  logic [LocationW-1:0] gold_location_index, gate_location_index;

  plt_buf_walk #(
      .Depth(Depth),
      .Slots(Slots),
      .Holds(Holds)
  ) u_gold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tb_i(tb_i),
      .write_i(write_i),
      .write_addr_i(write_addr_i),
      .write_bin_i(write_bin_i),
      .write_hit_i(write_hit_i),
      .walk_req_valid_i(walk_req_valid_i),
      .walk_req_i(walk_req_i),
      .walk_req_ready_o(gold_walk_req_ready),
      .walk_valid_o(gold_walk_valid),
      .walk_beat_o(gold_walk_beat),
      .walk_ready_i(walk_ready_i),
      .read_set_o(gold_read_set),
      .read_slot_o(gold_read_slot),
      .slot_index_o(gold_slot_index),
      .slot_head_i(slot_head_i),
      .slot_count_i(slot_count_i),
      .slot_truncated_i(slot_truncated_i),
      .hold_valid_i(hold_valid_i),
      .hold_bin_i(hold_bin_i),
      .hold_index_o(gold_hold_index),
      .hold_head_i(hold_head_i),
      .hold_count_i(hold_count_i),
      .hold_truncated_i(hold_truncated_i),
      .ptr_o(gold_ptr),
      .next_ptr_i(next_ptr_i),
      .read_o(gold_read),
      .move_i(move_i),
      .move_index_i(move_index_i),
      .timeout_i(timeout_i),
      .expire_done_o(gold_expire_done),
      .release_o(gold_release),
      .release_index_o(gold_release_index),
      .location_valid_o(gold_location_valid),
      .location_hold_o(gold_location_hold),
      .location_index_o(gold_location_index)
  );

  plt_buf_walk_mutant #(
      .Depth(Depth),
      .Slots(Slots),
      .Holds(Holds)
  ) u_gate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tb_i(tb_i),
      .write_i(write_i),
      .write_addr_i(write_addr_i),
      .write_bin_i(write_bin_i),
      .write_hit_i(write_hit_i),
      .walk_req_valid_i(walk_req_valid_i),
      .walk_req_i(walk_req_i),
      .walk_req_ready_o(gate_walk_req_ready),
      .walk_valid_o(gate_walk_valid),
      .walk_beat_o(gate_walk_beat),
      .walk_ready_i(walk_ready_i),
      .read_set_o(gate_read_set),
      .read_slot_o(gate_read_slot),
      .slot_index_o(gate_slot_index),
      .slot_head_i(slot_head_i),
      .slot_count_i(slot_count_i),
      .slot_truncated_i(slot_truncated_i),
      .hold_valid_i(hold_valid_i),
      .hold_bin_i(hold_bin_i),
      .hold_index_o(gate_hold_index),
      .hold_head_i(hold_head_i),
      .hold_count_i(hold_count_i),
      .hold_truncated_i(hold_truncated_i),
      .ptr_o(gate_ptr),
      .next_ptr_i(next_ptr_i),
      .read_o(gate_read),
      .move_i(move_i),
      .move_index_i(move_index_i),
      .timeout_i(timeout_i),
      .expire_done_o(gate_expire_done),
      .release_o(gate_release),
      .release_index_o(gate_release_index),
      .location_valid_o(gate_location_valid),
      .location_hold_o(gate_location_hold),
      .location_index_o(gate_location_index)
  );

  // STATE
  // Every register of the two copies is equal, and the truncated bit is equal whenever a list has
  // been started or found empty. That makes the proof a few steps of induction.
  always_comb begin
    assert (u_gold.count_q == u_gate.count_q);
    assert (u_gold.finished_q == u_gate.finished_q);
    assert (u_gold.parity_error_q == u_gate.parity_error_q);
    assert (u_gold.ptr_q == u_gate.ptr_q);
    assert (u_gold.ready_q == u_gate.ready_q);
    assert (u_gold.remaining_q == u_gate.remaining_q);
    assert (u_gold.stage_eos_q == u_gate.stage_eos_q);
    assert (u_gold.stage_status_q == u_gate.stage_status_q);
    assert (u_gold.stage_valid_q == u_gate.stage_valid_q);
    assert (u_gold.started_q == u_gate.started_q);
    assert (u_gold.tag_count_q == u_gate.tag_count_q);
    assert (u_gold.tag_read_q == u_gate.tag_read_q);
    assert (u_gold.tag_write_q == u_gate.tag_write_q);
    assert (u_gold.u_fifo.store_q == u_gate.u_fifo.store_q);
    assert (u_gold.u_fifo.rd_ptr_q == u_gate.u_fifo.rd_ptr_q);
    assert (u_gold.u_fifo.wr_ptr_q == u_gate.u_fifo.wr_ptr_q);
    assert (u_gold.u_fifo.level_q == u_gate.u_fifo.level_q);
    assert (u_gold.u_ram.g_flops.rdata_q == u_gate.u_ram.g_flops.rdata_q);
    for (int e = 0; e < 2; e++) begin
      assert (u_gold.request_q[e] == u_gate.request_q[e]);
      assert (u_gold.release_q[e] == u_gate.release_q[e]);
      assert (u_gold.lag_q[e] == u_gate.lag_q[e]);
    end
    for (int t = 0; t < 4; t++) begin
      assert (u_gold.tag_q[t] == u_gate.tag_q[t]);
    end
    for (int a = 0; a < Depth; a++) begin
      assert (u_gold.u_ram.g_flops.mem_q[a] == u_gate.u_ram.g_flops.mem_q[a]);
    end
    if (u_gold.started_q || u_gold.finished_q) begin
      assert (u_gold.truncated_q == u_gate.truncated_q);
    end
  end

  // START IN RESET
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // The stream word counts only with its valid
  always_comb begin
    if (rst_ni) begin
      assert (gold_walk_req_ready == gate_walk_req_ready);
      assert (gold_walk_valid == gate_walk_valid);
      assert (!gold_walk_valid || (gold_walk_beat == gate_walk_beat));
      assert (gold_read_set == gate_read_set);
      assert (gold_read_slot == gate_read_slot);
      assert (gold_slot_index == gate_slot_index);
      assert (gold_hold_index == gate_hold_index);
      assert (gold_ptr == gate_ptr);
      assert (gold_read == gate_read);
      assert (gold_expire_done == gate_expire_done);
      assert (gold_release == gate_release);
      assert (gold_release_index == gate_release_index);
      assert (gold_location_valid == gate_location_valid);
      assert (gold_location_hold == gate_location_hold);
      assert (gold_location_index == gate_location_index);
    end
  end

endmodule
