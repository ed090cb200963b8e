// Equivalence of plt_match_write and a mutant copy, with the skip flag compared as plt_match reads it.
module plt_match_write_miter
  import plt_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic       [        7:0] chip_id_i,
    input logic                     item_valid_i,
    input logic                     item_skip_i,
    input logic       [ EventW-1:0] item_event_i,
    input logic       [   BinW-1:0] item_end_bin_i,
    input logic       [WindowW-1:0] item_window_i,
    input logic       [ EventW-1:0] item_repeat_i,
    input logic                     sort_valid_i,
    input walk_beat_t               sort_beat_i,
    input logic                     body_ready_i
);

  logic gold_item_done, gate_item_done;
  logic gold_item_skip, gate_item_skip;
  logic gold_entry_done, gate_entry_done;
  logic [HitCountW-1:0] gold_hit_count, gate_hit_count;
  logic [WindowMax-1:0] gold_truncated, gate_truncated;
  logic gold_sort_ready, gate_sort_ready;
  logic gold_body_valid, gate_body_valid;
  body_word_t gold_body, gate_body;

  plt_match_write u_gold (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .chip_id_i     (chip_id_i),
      .item_valid_i  (item_valid_i),
      .item_skip_i   (item_skip_i),
      .item_event_i  (item_event_i),
      .item_end_bin_i(item_end_bin_i),
      .item_window_i (item_window_i),
      .item_repeat_i (item_repeat_i),
      .item_done_o   (gold_item_done),
      .item_skip_o   (gold_item_skip),
      .entry_done_o  (gold_entry_done),
      .hit_count_o   (gold_hit_count),
      .truncated_o   (gold_truncated),
      .sort_valid_i  (sort_valid_i),
      .sort_beat_i   (sort_beat_i),
      .sort_ready_o  (gold_sort_ready),
      .body_valid_o  (gold_body_valid),
      .body_o        (gold_body),
      .body_ready_i  (body_ready_i)
  );

  plt_match_write_mutant u_gate (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .chip_id_i     (chip_id_i),
      .item_valid_i  (item_valid_i),
      .item_skip_i   (item_skip_i),
      .item_event_i  (item_event_i),
      .item_end_bin_i(item_end_bin_i),
      .item_window_i (item_window_i),
      .item_repeat_i (item_repeat_i),
      .item_done_o   (gate_item_done),
      .item_skip_o   (gate_item_skip),
      .entry_done_o  (gate_entry_done),
      .hit_count_o   (gate_hit_count),
      .truncated_o   (gate_truncated),
      .sort_valid_i  (sort_valid_i),
      .sort_beat_i   (sort_beat_i),
      .sort_ready_o  (gate_sort_ready),
      .body_valid_o  (gate_body_valid),
      .body_o        (gate_body),
      .body_ready_i  (body_ready_i)
  );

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

  // plt_match reads item_skip_o only together with item_done_o
  always_comb begin
    if (rst_ni) begin
      assert (gold_item_done == gate_item_done);
      assert (!gold_item_done || (gold_item_skip == gate_item_skip));
      assert (gold_entry_done == gate_entry_done);
      assert (gold_hit_count == gate_hit_count);
      assert (gold_truncated == gate_truncated);
      assert (gold_sort_ready == gate_sort_ready);
      assert (gold_body_valid == gate_body_valid);
      assert (!gold_body_valid || (gold_body == gate_body));
    end
  end

endmodule
