// Column fast-OR tree with the hot-column throttle.
`include "plt_assert.svh"

module plt_fastor
  import plt_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [NumCols-1:0] col_or_i,
    input  logic [NumCols-1:0] col_mask_i,
    input  logic               throttle_enable_i,
    input  logic [       15:0] throttle_interval_i,  // cycles
    input  logic [        7:0] throttle_count_i,
    output logic               fast_or_o,
    output logic [NumCols-1:0] throttled_o
);

  localparam int unsigned GroupCols = 16;
  localparam int unsigned NumGroups = NumCols / GroupCols;
  localparam int unsigned IntervalW = 16;
  localparam int unsigned BudgetW = 8;

  logic [NumCols-1:0] col_sync;
  logic [NumCols-1:0] col_last_q;
  logic [NumCols-1:0] col_rise;
  logic [NumCols-1:0] col_open;
  logic [NumGroups-1:0] group_or_q;
  logic fast_or_q;
  logic fast_or_last_q;

  logic restart_q;
  logic [IntervalW-1:0] interval_count_q;
  logic interval_end;
  logic [NumCols-1:0][BudgetW-1:0] budget_q;
  logic [NumCols-1:0] budget_empty;
  logic [NumCols-1:0] over_budget;
  logic [NumCols-1:0] hot_q;
  logic [NumCols-1:0] throttled_q;

  `PLT_ASSERT_STATIC(groups_fill_columns, NumGroups * GroupCols == NumCols)

  // SYNCHRONIZERS
  plt_sync #(
      .Width(NumCols)
  ) u_col_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (col_or_i),
      .q_o   (col_sync)
  );

  // OR TREE
  assign col_open = col_sync & ~col_mask_i & ~throttled_q;

  // A pulse is held for a second cycle, so that a tower that samples fast_or_o through its own
  // synchronizer on a clock of another phase cannot miss it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_or_q <= '0;
      fast_or_q <= 1'b0;
      fast_or_last_q <= 1'b0;
    end else begin
      for (int unsigned g = 0; g < NumGroups; g++) begin
        group_or_q[g] <= |col_open[g*GroupCols+:GroupCols];
      end
      fast_or_q <= (|group_or_q) || (fast_or_q && !fast_or_last_q);
      fast_or_last_q <= fast_or_q;
    end
  end

  assign fast_or_o = fast_or_q;

  // THROTTLE INTERVAL
  // The first cycle out of reset ends an empty interval, so every budget is loaded before the first
  // synchronized edge can arrive.
  assign interval_end = restart_q
      || (({1'b0, interval_count_q} + 1'b1) >= {1'b0, throttle_interval_i});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= 1'b1;
      interval_count_q <= '0;
    end else begin
      restart_q <= 1'b0;
      interval_count_q <= interval_end ? '0 : interval_count_q + 1'b1;
    end
  end

  // EDGE BUDGETS
  assign col_rise = col_sync & ~col_last_q;

  always_comb begin
    for (int unsigned c = 0; c < NumCols; c++) begin
      budget_empty[c] = (budget_q[c] == '0);
    end
  end

  assign over_budget = col_rise & budget_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_last_q <= '0;
      budget_q <= '0;
      hot_q <= '0;
      throttled_q <= '0;
    end else begin
      col_last_q <= col_sync;
      for (int unsigned c = 0; c < NumCols; c++) begin
        if (interval_end) begin
          budget_q[c] <= throttle_count_i;
          hot_q[c] <= 1'b0;
          throttled_q[c] <= throttle_enable_i && (hot_q[c] || over_budget[c]);
        end else begin
          if (col_rise[c] && !budget_empty[c]) begin
            budget_q[c] <= budget_q[c] - 1'b1;
          end
          hot_q[c] <= hot_q[c] || over_budget[c];
          throttled_q[c] <= throttle_enable_i && throttled_q[c];
        end
      end
    end
  end

  assign throttled_o = throttled_q;

  // ASSERTIONS
  `PLT_ASSERT(hot_column_spent_budget, (hot_q & ~budget_empty) == '0)
  `PLT_ASSERT(throttle_off_clears, !$past(throttle_enable_i) |-> throttled_q == '0)
  `PLT_ASSERT(fast_or_two_cycles, $rose(fast_or_q) |=> fast_or_q)
  `PLT_ASSERT_KNOWN(fast_or_known, fast_or_q)
  `PLT_ASSERT_KNOWN(throttled_known, throttled_q)

endmodule
