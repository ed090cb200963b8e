// Equivalence of mutant M94 in plt_match at 4 queue entries and 2 skip records.
module m94_miter
  import plt_pkg::*;
#(
    parameter int unsigned QueueDepth = 4,
    parameter int unsigned SkipDepth = 2
)
(
    input logic clk_i,
    input logic rst_ni,
    input timebase_t tb_next_i,
    input cfg_t cfg_i,
    input logic [7:0] chip_id_i,
    input accept_t accept_i,
    input logic accept_vetoed_i,
    input logic [NumRegions-1:0] expire_late_i,
    input logic [NumRegions-1:0] walk_req_ready_i,
    input logic [NumRegions-1:0] walk_valid_i,
    input walk_beat_t [NumRegions-1:0] walk_beat_i,
    input logic body_ready_i,
    input logic seal_ready_i
);

  logic gold_queue_high_o, gate_queue_high_o;
  logic [QueueLevelW-1:0] gold_queue_level_o, gate_queue_level_o;
  logic gold_accept_room_o, gate_accept_room_o;
  logic [NumRegions-1:0] gold_hold_need_o, gate_hold_need_o;
  logic [NumRegions-1:0] gold_walk_req_valid_o, gate_walk_req_valid_o;
  walk_request_t [NumRegions-1:0] gold_walk_req_o, gate_walk_req_o;
  logic [NumRegions-1:0] gold_walk_ready_o, gate_walk_ready_o;
  logic gold_body_valid_o, gate_body_valid_o;
  body_word_t gold_body_o, gate_body_o;
  logic gold_seal_valid_o, gate_seal_valid_o;
  logic [WordW-1:0] gold_seal_data_o, gate_seal_data_o;
  logic [NumSlots-1:0] gold_coverage_o, gate_coverage_o;
  logic gold_skipped_o, gate_skipped_o;
  logic gold_frame_o, gate_frame_o;

  plt_match #(
      .QueueDepth(QueueDepth),
      .SkipDepth(SkipDepth)
  ) u_gold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tb_next_i(tb_next_i),
      .cfg_i(cfg_i),
      .chip_id_i(chip_id_i),
      .accept_i(accept_i),
      .accept_vetoed_i(accept_vetoed_i),
      .queue_high_o(gold_queue_high_o),
      .queue_level_o(gold_queue_level_o),
      .accept_room_o(gold_accept_room_o),
      .hold_need_o(gold_hold_need_o),
      .expire_late_i(expire_late_i),
      .walk_req_valid_o(gold_walk_req_valid_o),
      .walk_req_o(gold_walk_req_o),
      .walk_req_ready_i(walk_req_ready_i),
      .walk_valid_i(walk_valid_i),
      .walk_beat_i(walk_beat_i),
      .walk_ready_o(gold_walk_ready_o),
      .body_valid_o(gold_body_valid_o),
      .body_o(gold_body_o),
      .body_ready_i(body_ready_i),
      .seal_valid_o(gold_seal_valid_o),
      .seal_data_o(gold_seal_data_o),
      .seal_ready_i(seal_ready_i),
      .coverage_o(gold_coverage_o),
      .skipped_o(gold_skipped_o),
      .frame_o(gold_frame_o)
  );

  plt_match_mutant #(
      .QueueDepth(QueueDepth),
      .SkipDepth(SkipDepth)
  ) u_gate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tb_next_i(tb_next_i),
      .cfg_i(cfg_i),
      .chip_id_i(chip_id_i),
      .accept_i(accept_i),
      .accept_vetoed_i(accept_vetoed_i),
      .queue_high_o(gate_queue_high_o),
      .queue_level_o(gate_queue_level_o),
      .accept_room_o(gate_accept_room_o),
      .hold_need_o(gate_hold_need_o),
      .expire_late_i(expire_late_i),
      .walk_req_valid_o(gate_walk_req_valid_o),
      .walk_req_o(gate_walk_req_o),
      .walk_req_ready_i(walk_req_ready_i),
      .walk_valid_i(walk_valid_i),
      .walk_beat_i(walk_beat_i),
      .walk_ready_o(gate_walk_ready_o),
      .body_valid_o(gate_body_valid_o),
      .body_o(gate_body_o),
      .body_ready_i(body_ready_i),
      .seal_valid_o(gate_seal_valid_o),
      .seal_data_o(gate_seal_data_o),
      .seal_ready_i(seal_ready_i),
      .coverage_o(gate_coverage_o),
      .skipped_o(gate_skipped_o),
      .frame_o(gate_frame_o)
  );

  // SORTER CUT
  // Both sorters are cut, and their outputs are tied together, so the two copies see one sorter.
  // That holds for the real design as long as the sorter inputs of the two copies stay equal,
  // which is asserted below.
  always_comb begin
    assume (u_gold.merge_ready == u_gate.merge_ready);
    assume (u_gold.sorted_valid == u_gate.sorted_valid);
    assume (u_gold.sorted_beat == u_gate.sorted_beat);
  end

  always_comb begin
    if (rst_ni) begin
      assert (u_gold.merge_valid == u_gate.merge_valid);
      assert (u_gold.merge_beat == u_gate.merge_beat);
      assert (u_gold.sorted_ready == u_gate.sorted_ready);
    end
  end

  // STATE
  // Every register of the two copies is equal, apart from the lost bits of an entry that is not
  // valid and the lost flag of a region without a waiting request. That makes the proof a few
  // steps of induction, given the fetch accounting below.
  logic lost_equal;

  assign lost_equal = (u_gold.lost_q == u_gate.lost_q);

  always_comb begin
    assert (u_gold.tb_q == u_gate.tb_q);
    assert (u_gold.closed_q == u_gate.closed_q);
    assert (u_gold.fetched_q == u_gate.fetched_q);
    assert (u_gold.age_q == u_gate.age_q);
    assert (u_gold.truncated_q == u_gate.truncated_q);
    assert (u_gold.late_q == u_gate.late_q);
    assert (u_gold.expiring_q == u_gate.expiring_q);
    assert (u_gold.hit_count_q == u_gate.hit_count_q);
    assert (u_gold.fetch_q == u_gate.fetch_q);
    assert (u_gold.offset_q == u_gate.offset_q);
    assert (u_gold.younger_q == u_gate.younger_q);
    assert (u_gold.last_q == u_gate.last_q);
    assert (u_gold.claim_q == u_gate.claim_q);
    assert (u_gold.claim_past_q == u_gate.claim_past_q);
    assert (u_gold.settle_q == u_gate.settle_q);
    assert (u_gold.hold_need_q == u_gate.hold_need_q);
    assert (u_gold.reserved_q == u_gate.reserved_q);
    assert (u_gold.seal_valid_q == u_gate.seal_valid_q);
    assert (u_gold.seal_data_q == u_gate.seal_data_q);
    assert (u_gold.frame_pending_q == u_gate.frame_pending_q);
    assert (u_gold.frame_open_q == u_gate.frame_open_q);
    assert (u_gold.u_queue.accept_q == u_gate.u_queue.accept_q);
    assert (u_gold.u_queue.count_q == u_gate.u_queue.count_q);
    assert (u_gold.u_queue.coverage_q == u_gate.u_queue.coverage_q);
    assert (u_gold.u_queue.draining_q == u_gate.u_queue.draining_q);
    assert (u_gold.u_queue.event_count_q == u_gate.u_queue.event_count_q);
    assert (u_gold.u_queue.head_q == u_gate.u_queue.head_q);
    assert (u_gold.u_queue.info_q == u_gate.u_queue.info_q);
    assert (u_gold.u_queue.item_order_q == u_gate.u_queue.item_order_q);
    assert (u_gold.u_queue.next_order_q == u_gate.u_queue.next_order_q);
    assert (u_gold.u_queue.repeat_q == u_gate.u_queue.repeat_q);
    assert (u_gold.u_queue.skip_head_q == u_gate.u_queue.skip_head_q);
    assert (u_gold.u_queue.skip_info_q == u_gate.u_queue.skip_info_q);
    assert (u_gold.u_queue.skip_level_q == u_gate.u_queue.skip_level_q);
    assert (u_gold.u_queue.skip_repeat_q == u_gate.u_queue.skip_repeat_q);
    assert (u_gold.u_queue.skip_tail_q == u_gate.u_queue.skip_tail_q);
    assert (u_gold.u_queue.skipped_q == u_gate.u_queue.skipped_q);
    assert (u_gold.u_queue.sync_entries_q == u_gate.u_queue.sync_entries_q);
    assert (u_gold.u_queue.sync_q == u_gate.u_queue.sync_q);
    assert (u_gold.u_queue.tail_q == u_gate.u_queue.tail_q);
    assert (u_gold.u_queue.valid_q == u_gate.u_queue.valid_q);
    assert (u_gold.u_queue.write_owned_q == u_gate.u_queue.write_owned_q);
    assert (u_gold.u_queue.write_q == u_gate.u_queue.write_q);
    assert (u_gold.u_queue.written_q == u_gate.u_queue.written_q);
    assert (u_gold.u_queue.youngest_fresh_q == u_gate.u_queue.youngest_fresh_q);
    assert (u_gold.u_queue.youngest_is_skip_q == u_gate.u_queue.youngest_is_skip_q);
    assert (u_gold.u_write.bin_index_q == u_gate.u_write.bin_index_q);
    assert (u_gold.u_write.bin_q == u_gate.u_write.bin_q);
    assert (u_gold.u_write.end_bin_q == u_gate.u_write.end_bin_q);
    assert (u_gold.u_write.event_q == u_gate.u_write.event_q);
    assert (u_gold.u_write.hit_count_q == u_gate.u_write.hit_count_q);
    assert (u_gold.u_write.region_q == u_gate.u_write.region_q);
    assert (u_gold.u_write.repeat_q == u_gate.u_write.repeat_q);
    assert (u_gold.u_write.skip_q == u_gate.u_write.skip_q);
    assert (u_gold.u_write.state_q == u_gate.u_write.state_q);
    assert (u_gold.u_write.truncated_q == u_gate.u_write.truncated_q);
    assert (u_gold.u_write.window_q == u_gate.u_write.window_q);
    assert (u_gold.u_write.u_out.level_q == u_gate.u_write.u_out.level_q);
    assert (u_gold.u_write.u_out.rd_ptr_q == u_gate.u_write.u_out.rd_ptr_q);
    assert (u_gold.u_write.u_out.store_q == u_gate.u_write.u_out.store_q);
    assert (u_gold.u_write.u_out.wr_ptr_q == u_gate.u_write.u_out.wr_ptr_q);
    assert (u_gold.u_fetch.merge_bin_q == u_gate.u_fetch.merge_bin_q);
    assert (u_gold.u_fetch.merge_region_q == u_gate.u_fetch.merge_region_q);
    for (int i = 0; i < QueueDepth; i++) begin
      if (u_gold.valid_q[i]) begin
        assert (u_gold.lost_q[i] == u_gate.lost_q[i]);
      end
    end
  end

  // ENTRIES NEVER ALLOCATED
  // Only an entry at or above the tail of the first pass can still hold its reset lost bits.
  always_comb begin
    if (u_gold.u_queue.accept_q.valid) begin
      assert ((u_gold.u_queue.accept_q.window != '0)
          && (u_gold.u_queue.accept_q.window <= WindowW'(WindowMax)));
    end
    if (!lost_equal) begin
      for (int i = 0; i < QueueDepth; i++) begin
        if (i < int'(u_gold.tail_q)) begin
          assert (u_gold.lost_q[i] == u_gate.lost_q[i]);
          assert ((u_gold.info_q[i].window != '0)
              && (u_gold.info_q[i].window <= WindowW'(WindowMax)));
        end
        if (u_gold.valid_q[i]) begin
          assert (i < int'(u_gold.tail_q));
        end
      end
    end
  end

  // FETCH ACCOUNTING
  // A region keeps its lost flag while a request waits, so the fetch pointer must never move on
  // to an entry that was never allocated with a request still waiting. Each region counts its
  // streams, and the ends of stream still in its FIFO tie that count to the merge position.
  for (genvar r = 0; r < NumRegions; r++) begin : g_region
    int eos_count;

    always_comb begin
      assert (u_gold.u_fetch.g_region[r].delivered_q == u_gate.u_fetch.g_region[r].delivered_q);
      assert (u_gold.u_fetch.g_region[r].finished_q == u_gate.u_fetch.g_region[r].finished_q);
      assert (u_gold.u_fetch.g_region[r].inflight_q == u_gate.u_fetch.g_region[r].inflight_q);
      assert (u_gold.u_fetch.g_region[r].issued_q == u_gate.u_fetch.g_region[r].issued_q);
      assert (u_gold.u_fetch.g_region[r].request_age_q == u_gate.u_fetch.g_region[r].request_age_q);
      assert (u_gold.u_fetch.g_region[r].request_bin_q == u_gate.u_fetch.g_region[r].request_bin_q);
      assert (u_gold.u_fetch.g_region[r].request_index_q == u_gate.u_fetch.g_region[r].request_index_q);
      assert (u_gold.u_fetch.g_region[r].request_last_q == u_gate.u_fetch.g_region[r].request_last_q);
      assert (u_gold.u_fetch.g_region[r].request_q == u_gate.u_fetch.g_region[r].request_q);
      assert (u_gold.u_fetch.g_region[r].u_fifo.level_q == u_gate.u_fetch.g_region[r].u_fifo.level_q);
      assert (u_gold.u_fetch.g_region[r].u_fifo.rd_ptr_q == u_gate.u_fetch.g_region[r].u_fifo.rd_ptr_q);
      assert (u_gold.u_fetch.g_region[r].u_fifo.store_q == u_gate.u_fetch.g_region[r].u_fifo.store_q);
      assert (u_gold.u_fetch.g_region[r].u_fifo.wr_ptr_q == u_gate.u_fetch.g_region[r].u_fifo.wr_ptr_q);
      if (u_gold.u_fetch.g_region[r].request_q) begin
        assert (u_gold.u_fetch.g_region[r].request_lost_q
            == u_gate.u_fetch.g_region[r].request_lost_q);
        assert (u_gold.lost_q[u_gold.fetch_q] == u_gate.lost_q[u_gold.fetch_q]);
      end

      eos_count = 0;
      for (int k = 0; k < WindowMax; k++) begin
        if (k < int'(u_gold.u_fetch.g_region[r].u_fifo.level_q)) begin
          eos_count += int'(walk_beat_t'(u_gold.u_fetch.g_region[r].u_fifo.store_q[
              3'(u_gold.u_fetch.g_region[r].u_fifo.rd_ptr_q + 3'(k))]).eos);
        end
      end

      if (!lost_equal) begin
        assert (u_gold.u_fetch.g_region[r].u_fifo.wr_ptr_q
            == u_gold.u_fetch.g_region[r].u_fifo.rd_ptr_q
            + 3'(u_gold.u_fetch.g_region[r].u_fifo.level_q));
        assert (u_gold.u_fetch.g_region[r].u_fifo.level_q <= 4'(WindowMax));
        assert (int'(u_gold.u_fetch.g_region[r].issued_q)
            == int'(u_gold.u_fetch.g_region[r].finished_q)
            + int'(u_gold.u_fetch.g_region[r].inflight_q)
            + int'(u_gold.u_fetch.g_region[r].request_q));
        assert (int'(u_gold.u_fetch.g_region[r].finished_q)
            == int'(u_gold.u_fetch.merge_bin_q) + int'(r < int'(u_gold.u_fetch.merge_region_q))
            + eos_count);
        assert (u_gold.u_fetch.g_region[r].issued_q <= u_gold.info_q[u_gold.fetch_q].window);
        if (u_gold.u_fetch.g_region[r].issued_q != '0) begin
          assert (u_gold.fetch_q < u_gold.tail_q);
        end
      end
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

  // W is 1 to 8 (section Triggers)
  always_comb begin
    if (accept_i.valid) begin
      assume ((accept_i.window != '0) && (accept_i.window <= WindowW'(WindowMax)));
    end
  end

  // OUTPUTS
  always_comb begin
    if (rst_ni) begin
      assert (gold_queue_high_o == gate_queue_high_o);
      assert (gold_queue_level_o == gate_queue_level_o);
      assert (gold_accept_room_o == gate_accept_room_o);
      assert (gold_hold_need_o == gate_hold_need_o);
      assert (gold_walk_req_valid_o == gate_walk_req_valid_o);
      assert (gold_walk_req_o == gate_walk_req_o);
      assert (gold_walk_ready_o == gate_walk_ready_o);
      assert (gold_body_valid_o == gate_body_valid_o);
      assert (gold_body_o == gate_body_o);
      assert (gold_seal_valid_o == gate_seal_valid_o);
      assert (gold_seal_data_o == gate_seal_data_o);
      assert (gold_coverage_o == gate_coverage_o);
      assert (gold_skipped_o == gate_skipped_o);
      assert (gold_frame_o == gate_frame_o);
    end
  end

endmodule
