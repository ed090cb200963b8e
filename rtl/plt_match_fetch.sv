// Prefetched walk requests for one queue entry and the region-order merge.
`include "plt_assert.svh"

module plt_match_fetch
  import plt_pkg::*;
#(
    parameter int unsigned AgeW = 9,
    parameter int unsigned FifoDepth = WindowMax
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          active_i,
    input  logic                                          tick_i,
    input  bin_claim_t                                    claim_i,
    input  logic          [      BinW-1:0]                end_bin_i,
    input  logic          [   WindowW-1:0]                window_i,
    input  logic          [      AgeW-1:0]                age_i,
    input  logic          [ WindowMax-1:0]                lost_i,
    input  logic          [ WindowMax-1:0]                last_i,
    output logic                                          done_o,
    output logic          [NumRegions-1:0][WindowMax-1:0] delivered_o,
    output logic          [NumRegions-1:0]                walk_req_valid_o,
    output walk_request_t [NumRegions-1:0]                walk_req_o,
    input  logic          [NumRegions-1:0]                walk_req_ready_i,
    input  logic          [NumRegions-1:0]                walk_valid_i,
    input  walk_beat_t    [NumRegions-1:0]                walk_beat_i,
    output logic          [NumRegions-1:0]                walk_ready_o,
    output logic                                          merge_valid_o,
    output walk_beat_t                                    merge_beat_o,
    input  logic                                          merge_ready_i
);

  localparam int unsigned WindowIdxW = $clog2(WindowMax);
  localparam int unsigned CountW = WindowIdxW + 1;
  localparam int unsigned BinAgeW = AgeW + 1;
  localparam int unsigned BeatW = $bits(walk_beat_t);

  // A read issued at this age could still be waiting when the hold entry times out, and the
  // label would then match the newer bin moved in at the same tick. Such bins are not requested.
  localparam int unsigned ReadAgeLimit = HoldAgeLimit - 2;

  localparam walk_beat_t ExpiredBeat = '{eos: 1'b1, status: WalkExpired, hit: '0};

  logic [NumRegions-1:0] fifo_in_valid;
  logic [NumRegions-1:0] fifo_in_ready;
  walk_beat_t [NumRegions-1:0] fifo_in_beat;
  logic [NumRegions-1:0] fifo_out_valid;
  logic [NumRegions-1:0] fifo_out_ready;
  walk_beat_t [NumRegions-1:0] fifo_out_beat;
  logic [NumRegions-1:0][CountW-1:0] finished;
  logic [NumRegions-1:0] region_idle;

  // MERGE STATE
  logic [RegionW-1:0] merge_region_q;
  logic [WindowIdxW-1:0] merge_bin_q;  // bins completed by region 7
  logic merge_eos;

  // REQUESTS PER REGION
  // Bins are asked for oldest first, and the next request is loaded in the cycle the walker
  // takes the previous one, so a walker that queues requests never waits for the merge.
  for (genvar r = 0; r < NumRegions; r++) begin : g_region
    logic [CountW-1:0] issued_q;  // bins requested or dropped
    logic [CountW-1:0] finished_q;  // bins whose stream has ended
    logic [CountW-1:0] inflight_q;  // requests taken, stream not ended
    logic request_q;
    logic [BinW-1:0] request_bin_q;
    logic request_last_q;
    logic [BinAgeW-1:0] request_age_q;  // age without this cycle's tick, saturating
    logic request_lost_q;
    logic [WindowIdxW-1:0] request_index_q;
    logic [WindowMax-1:0] delivered_q;
    logic more;
    logic [WindowIdxW-1:0] issue_index;
    logic [BinW-1:0] issue_bin;
    logic [BinAgeW-1:0] issue_age;
    logic issue_held;
    logic request_held;
    logic [WindowIdxW-1:0] end_index;
    logic drop;
    logic stale;
    logic load;
    logic drop_push;
    logic stale_push;
    logic request_taken;
    logic walk_end;
    logic stream_end;
    logic [$clog2(FifoDepth + 1)-1:0] unused_level;

    // Request side
    // Ages count the tick in its own cycle, as the walker's bin counter does, because age_i
    // is only updated one cycle later.
    assign more = active_i && (issued_q < window_i);
    assign issue_index = WindowIdxW'(window_i - issued_q - 1'b1);
    assign issue_bin = end_bin_i - BinW'(issue_index);
    assign issue_age = BinAgeW'(age_i) + BinAgeW'(issue_index) + BinAgeW'(tick_i);
    assign drop = lost_i[issue_index] || (issue_age >= BinAgeW'(ReadAgeLimit));
    assign issue_held = (issue_age >= BinAgeW'(Horizon));

    // A prefetched request can wait in front of a busy walker for any time. It is withdrawn
    // once a sync or the read-age limit has overtaken it, and answered here like a dropped bin,
    // so the walker never resolves a label that may already name a newer bin. The flags are
    // taken from registers to keep the queue entry's age off the walker's request path.
    assign request_held = (request_age_q >= BinAgeW'(Horizon))
        || (tick_i && (request_age_q == BinAgeW'(Horizon - 1)));
    assign stale = request_q && (request_lost_q || (request_age_q >= BinAgeW'(ReadAgeLimit))
                                 || (tick_i && (request_age_q == BinAgeW'(ReadAgeLimit - 1))));
    assign request_taken = request_q && !stale && walk_req_ready_i[r];

    // A dropped or withdrawn bin gets an expired status beat of its own once the streams ahead
    // of it have ended, so the merge sees one stream per region and bin in order.
    assign region_idle[r] = !request_q && (inflight_q == '0);
    assign drop_push = more && drop && region_idle[r] && fifo_in_ready[r];
    assign stale_push = stale && (inflight_q == '0) && fifo_in_ready[r];
    assign load = more && !drop && (!request_q || request_taken || stale_push);

    // Stream side
    assign end_index = WindowIdxW'(window_i - finished_q - 1'b1);
    assign walk_ready_o[r] = (inflight_q != '0) && fifo_in_ready[r];
    assign walk_end = walk_valid_i[r] && walk_ready_o[r] && walk_beat_i[r].eos;
    assign stream_end = walk_end || drop_push || stale_push;
    assign fifo_in_valid[r] = drop_push || stale_push || (walk_valid_i[r] && walk_ready_o[r]);
    assign fifo_in_beat[r] = (drop_push || stale_push) ? ExpiredBeat : walk_beat_i[r];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        issued_q <= '0;
        finished_q <= '0;
        inflight_q <= '0;
        request_q <= 1'b0;
        request_bin_q <= '0;
        request_last_q <= 1'b0;
        request_age_q <= '0;
        request_lost_q <= 1'b0;
        request_index_q <= '0;
        delivered_q <= '0;
      end else if (done_o) begin
        issued_q <= '0;
        finished_q <= '0;
        delivered_q <= '0;
      end else begin
        issued_q   <= issued_q + CountW'(load) + CountW'(drop_push);
        finished_q <= finished_q + CountW'(stream_end);
        inflight_q <= inflight_q + CountW'(request_taken) - CountW'(walk_end);
        if (stream_end) begin
          delivered_q[end_index] <= 1'b1;
        end
        if (load) begin
          request_q <= 1'b1;
          request_index_q <= issue_index;
          request_bin_q <= issue_bin;
          request_last_q <= last_i[issue_index] && !bin_claimed(claim_i, issue_bin, issue_held);
          request_age_q <= issue_age;
          request_lost_q <= 1'b0;
        end else begin
          if (request_taken || stale_push) begin
            request_q <= 1'b0;
          end
          if (bin_claimed(claim_i, request_bin_q, request_held)) begin
            request_last_q <= 1'b0;
          end
          if (tick_i && (request_age_q != '1)) begin
            request_age_q <= request_age_q + 1'b1;
          end
          if (lost_i[request_index_q]) begin
            request_lost_q <= 1'b1;
          end
        end
      end
    end

    // The held flag follows the age while the request waits, so a label that wraps past 256
    // bins still points at its hold entry.
    assign walk_req_valid_o[r] = request_q && !stale;
    assign walk_req_o[r] = '{
            bin: request_bin_q,
            held: request_held,
            last: request_last_q && !bin_claimed(claim_i, request_bin_q, request_held),
            claim: claim_i
        };
    assign delivered_o[r] = delivered_q;
    assign finished[r] = finished_q;

    plt_fifo #(
        .Width(BeatW),
        .Depth(FifoDepth)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (fifo_in_valid[r]),
        .in_ready_o (fifo_in_ready[r]),
        .in_data_i  (fifo_in_beat[r]),
        .out_valid_o(fifo_out_valid[r]),
        .out_ready_i(fifo_out_ready[r]),
        .out_data_o (fifo_out_beat[r]),
        .level_o    (unused_level)
    );

    `PLT_ASSERT(beat_inside_walk, walk_valid_i[r] |-> inflight_q != '0)
    `PLT_ASSERT(streams_accounted, issued_q == finished_q + inflight_q + CountW'(request_q))
    `PLT_ASSERT(issued_in_window, active_i |-> issued_q <= window_i)
    `PLT_ASSERT(idle_at_done, done_o |-> region_idle[r] && (issued_q == window_i))
    `PLT_ASSERT(
        request_age_tracks,
        request_q && (age_i != '1) |-> request_age_q == BinAgeW'(age_i) + BinAgeW'(request_index_q))
    `PLT_COVER(stale_request_answered, stale_push)
    `PLT_COVER(stale_behind_walks, stale && (inflight_q != '0))
    `PLT_COVER(bin_dropped_behind_walks, more && drop && !region_idle[r])
  end

  logic any_request_taken;
  assign any_request_taken = |(walk_req_valid_o & walk_req_ready_i);
  `PLT_COVER(requests_back_to_back, any_request_taken && $past(any_request_taken))

  // A waiting request keeps its bin. Its held and last flags may change, and it is withdrawn
  // only when it has gone stale. Checked outside the region loop, where Verilator 5.052 gave
  // wrong $past values for it.
  function automatic logic requests_held(
      logic [NumRegions-1:0] waiting, logic [NumRegions-1:0] valid,
      walk_request_t [NumRegions-1:0] previous, walk_request_t [NumRegions-1:0] current,
      logic [NumRegions-1:0] withdrawn);
    for (int r = 0; r < NumRegions; r++) begin
      logic changed;
      changed = (previous[r].bin != current[r].bin) || (current[r].last && !previous[r].last);
      if (waiting[r] && (valid[r] ? changed : !withdrawn[r])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  logic [NumRegions-1:0] request_stale;

  for (genvar r = 0; r < NumRegions; r++) begin : g_stale
    assign request_stale[r] = g_region[r].stale;
  end

  `PLT_ASSERT(request_stable, requests_held($past(walk_req_valid_o & ~walk_req_ready_i),
                                            walk_req_valid_o, $past(walk_req_o), walk_req_o,
                                            request_stale))

  // MERGE
  always_comb begin
    fifo_out_ready = '0;
    fifo_out_ready[merge_region_q] = active_i && merge_ready_i;
  end

  assign merge_valid_o = active_i && fifo_out_valid[merge_region_q];
  assign merge_beat_o = fifo_out_beat[merge_region_q];
  assign merge_eos = merge_valid_o && merge_ready_i && merge_beat_o.eos;
  assign done_o = merge_eos && (merge_region_q == RegionW'(NumRegions - 1))
      && (CountW'(merge_bin_q) == window_i - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_region_q <= '0;
      merge_bin_q <= '0;
    end else if (done_o) begin
      merge_region_q <= '0;
      merge_bin_q <= '0;
    end else if (merge_eos) begin
      merge_region_q <= merge_region_q + 1'b1;
      if (merge_region_q == RegionW'(NumRegions - 1)) begin
        merge_bin_q <= merge_bin_q + 1'b1;
      end
    end
  end

  `PLT_ASSERT(streams_in_order, merge_eos |-> finished[merge_region_q] > CountW'(merge_bin_q))
  `PLT_ASSERT(merge_stable, merge_valid_o && !merge_ready_i |=> $stable(merge_beat_o))

endmodule
