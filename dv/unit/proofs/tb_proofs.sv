// Random stimulus for the two proof harnesses, so their properties also run as concurrent SVA.
module tb_proofs;
  import plt_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned Cycles = 200_000;
  localparam int unsigned Seed = 31;
  localparam int unsigned Quarantine = 4;  // bins after reset before any bin is live
  localparam int unsigned MaxHits = 3;  // hits per walker stream
  localparam int unsigned SyncGap = 4;  // cycles from one sync to the next at least
  localparam int unsigned SyncBin = 8;  // cycles from a sync to the first tick

  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle;

  always #1.25 clk = ~clk;

  // TIMEBASE
  // Bins are a few cycles long at random so that lists churn faster than at 8 cycles per bin.
  // The match harness takes the time base of the next cycle, so it is generated one cycle ahead.
  timebase_t   tb;
  timebase_t   tb_ahead;
  int unsigned since;
  int unsigned bin_cycles;
  int unsigned bin_left;
  int unsigned sync_gap;
  int unsigned sync_odds;  // one sync in this many cycles

  task automatic step_timebase(int unsigned at_cycle);
    tb_ahead.tick = 1'b0;
    tb_ahead.sync = 1'b0;
    tb_ahead.word_tick = ((at_cycle % WordCycles) == 0);
    if (sync_gap != 0) begin
      sync_gap--;
    end
    if ((sync_gap == 0) && ($urandom_range(sync_odds - 1) == 0)) begin
      tb_ahead.sync = 1'b1;
      tb_ahead.bin = '0;
      since = 0;
      bin_left = SyncBin - 1;
      sync_gap = SyncGap;
    end else if (bin_left == 0) begin
      tb_ahead.tick = 1'b1;
      tb_ahead.bin++;
      if (since < 255) since++;
      bin_left = bin_cycles;
    end else begin
      bin_left--;
    end
    tb_ahead.live_any = (since >= Quarantine);
    tb_ahead.live_max = tb_ahead.live_any
        ? BinW'((since - Quarantine > 127) ? 127 : since - Quarantine) : '0;
  endtask

  // BUFFER HARNESS
  // The buffer takes the shared time base, with a rare sync of its own.
  timebase_t buf_tb;  // as the buffer holds it in this cycle
  timebase_t buf_tb_next;
  logic [LateLimitW-1:0] buf_late_limit;
  buf_append_t buf_append;
  logic buf_hold_need;
  logic buf_walk_req_valid;
  walk_request_t buf_walk_req;
  logic buf_walk_ready;

  plt_buf_formal u_buf_formal (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tb_next_i       (buf_tb_next),
      .late_limit_i    (buf_late_limit),
      .append_i        (buf_append),
      .hold_need_i     (buf_hold_need),
      .walk_req_valid_i(buf_walk_req_valid),
      .walk_req_i      (buf_walk_req),
      .walk_ready_i    (buf_walk_ready)
  );

  // MATCH HARNESS
  cfg_t cfg;
  accept_t accept;
  logic [NumRegions-1:0] expire_late;
  logic [NumRegions-1:0] walk_req_ready;
  logic [NumRegions-1:0] walk_valid;
  walk_beat_t [NumRegions-1:0] walk_beat;
  logic accept_vetoed;
  logic body_ready;
  logic seal_ready;

  plt_match_formal u_match_formal (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tb_next_i       (tb_ahead),
      .cfg_i           (cfg),
      .accept_i        (accept),
      .accept_vetoed_i (accept_vetoed),
      .expire_late_i   (expire_late),
      .walk_req_ready_i(walk_req_ready),
      .walk_valid_i    (walk_valid),
      .walk_beat_i     (walk_beat),
      .body_ready_i    (body_ready),
      .seal_ready_i    (seal_ready)
  );

  // WALKER MODEL
  // Each region answers an accepted request with a stream of up to three hits and a status
  // beat, and holds a beat until it is taken.
  logic [NumRegions-1:0] streaming;
  logic [NumRegions-1:0] beat_taken;
  logic [NumRegions-1:0] request_taken;
  int unsigned hits_left[NumRegions];

  function automatic walk_beat_t next_beat(int unsigned region);
    walk_beat_t beat;
    beat.hit = buf_hit_t'($urandom);
    beat.eos = (hits_left[region] == 0);
    beat.status = beat.eos ? walk_status_e'($urandom_range(2)) : WalkComplete;
    return beat;
  endfunction

  task automatic step_walkers();
    for (int r = 0; r < NumRegions; r++) begin
      if (beat_taken[r]) begin
        walk_valid[r] = 1'b0;
        if (walk_beat[r].eos) begin
          streaming[r] = 1'b0;
        end else begin
          hits_left[r]--;
        end
      end
      if (request_taken[r]) begin
        streaming[r] = 1'b1;
        hits_left[r] = $urandom_range(MaxHits);
      end
      if (streaming[r] && !walk_valid[r] && ($urandom_range(3) != 0)) begin
        walk_valid[r] = 1'b1;
        walk_beat[r]  = next_beat(r);
      end
      walk_req_ready[r] = !streaming[r] && !tb.tick && !tb.sync && ($urandom_range(1) == 0);
    end
  endtask

  // ACCEPTS
  // Gaps range from every other cycle to a few hundred cycles, so the queue and the skip records
  // fill and drain many times. As in the trigger unit, an accept is sent only if the queue had
  // room in the cycle before, and an edge without room is a vetoed edge that is numbered in slave
  // mode and dropped in master mode.
  int unsigned accept_gap;
  int unsigned stall_left;  // cycles the derandomizer stays full
  logic room;
  int unsigned vetoed_count;
  int unsigned held_syncs;  // syncs that found events in the queue

  task automatic step_accepts();
    accept = '0;
    accept_vetoed = 1'b0;
    if (accept_gap == 0) begin
      if (room) begin
        accept.valid = tb.live_any;
      end else begin
        accept_vetoed = tb.live_any && ($urandom_range(1) == 0);
        if (accept_vetoed) vetoed_count++;
      end
      accept.bin = tb.bin;
      accept.latency = LatencyW'($urandom_range(LatencyMax, LatencyMin));
      case ($urandom_range(
          3
      ))
        0: accept_gap = $urandom_range(8, 1);
        1: accept_gap = $urandom_range(60, 1);
        default: accept_gap = $urandom_range(600, 1);
      endcase
      // Edges without room come again within a few cycles, so that vetoed edges are frequent
      // while the queue and the records are full.
      if (!room) begin
        accept_gap = $urandom_range(12, 1);
      end
    end else begin
      accept_gap--;
    end
    if ($urandom_range(4999) == 0) begin
      cfg.window = WindowW'($urandom_range(WindowMax + 1));
      cfg.late_limit = LateLimitW'($urandom_range(LatencyMax, 0));
    end

    // W limited as the trigger unit does
    if (accept.valid) begin
      accept.window = (cfg.window == '0) ? WindowW'(1) : cfg.window;
      if (accept.window > WindowW'(WindowMax)) accept.window = WindowW'(WindowMax);
      accept.late_limit = cfg.late_limit;
    end
  endtask

  // BUFFER STIMULUS
  logic buf_request_taken;

  task automatic step_buffer();
    int unsigned age;
    buf_append = '0;
    if ($urandom_range(2) == 0) begin
      age = ($urandom_range(9) == 0) ? $urandom_range(255) : $urandom_range(10);
      buf_append.valid = 1'b1;
      buf_append.bin = buf_tb.bin - BinW'(age);
      buf_append.hit = buf_hit_t'($urandom);
    end
    buf_hold_need = ($urandom_range(1) == 0);
    if (!buf_walk_req_valid || buf_request_taken) begin
      buf_walk_req_valid = ($urandom_range(3) == 0);
      buf_walk_req.bin   = buf_tb.bin - BinW'($urandom_range(15));
      buf_walk_req.held  = ($urandom_range(1) == 0);
      buf_walk_req.last  = ($urandom_range(1) == 0);
    end
    buf_walk_ready = ($urandom_range(3) != 0);
    if ($urandom_range(999) == 0) begin
      buf_late_limit = LateLimitW'($urandom_range(12));
    end
  endtask

  // BUFFER STATES REACHED
  int unsigned free_empty_cycles = 0;
  int unsigned hold_full_cycles = 0;
  int unsigned timeout_moves = 0;
  int unsigned releases = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      free_empty_cycles <= free_empty_cycles + 32'(u_buf_formal.free_empty);
      hold_full_cycles <= hold_full_cycles + 32'(u_buf_formal.hold_full);
      timeout_moves <= timeout_moves + 32'(u_buf_formal.timeout_moved);
      releases <= releases + 32'(u_buf_formal.release_kept);
    end
  end

  // RUN
  initial begin
    void'($urandom(Seed));
    rst_n = 1'b0;
    cycle = 0;
    tb = '0;
    tb_ahead = '0;
    buf_tb = '0;
    buf_tb_next = '0;
    since = 0;
    bin_cycles = 7;
    bin_left = 0;
    sync_gap = 0;
    sync_odds = 20_000;
    cfg = CfgReset;
    accept = '0;
    accept_vetoed = 1'b0;
    room = 1'b0;
    vetoed_count = 0;
    held_syncs = 0;
    accept_gap = 20;
    stall_left = 0;
    expire_late = '0;
    walk_req_ready = '0;
    walk_valid = '0;
    walk_beat = '0;
    streaming = '0;
    beat_taken = '0;
    request_taken = '0;
    buf_request_taken = 1'b0;
    hits_left = '{default: 0};
    body_ready = 1'b0;
    seal_ready = 1'b0;
    buf_late_limit = LateLimitW'(6);
    buf_append = '0;
    buf_hold_need = 1'b0;
    buf_walk_req_valid = 1'b0;
    buf_walk_req = '0;
    buf_walk_ready = 1'b0;

    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    step_timebase(0);

    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      #0.5;
      if ((cycle % 20_000) == 0) begin
        bin_cycles = $urandom_range(7, 1);
        sync_odds  = ($urandom_range(1) == 0) ? 500 : 20_000;
      end

      tb = tb_ahead;
      step_timebase(cycle + 1);
      buf_tb = buf_tb_next;
      buf_tb_next = tb_ahead;
      if ($urandom_range(19_999) == 0) begin
        buf_tb_next.sync = 1'b1;
        buf_tb_next.tick = 1'b0;
      end
      step_walkers();
      step_accepts();
      step_buffer();
      expire_late = tb.tick ? NumRegions'($urandom) : '0;
      seal_ready  = ($urandom_range(3) != 0);
      if (stall_left != 0) begin
        stall_left--;
        body_ready = 1'b0;
      end else begin
        body_ready = ($urandom_range(7) != 0);
        if ($urandom_range(2999) == 0) begin
          stall_left = $urandom_range(6000);
        end
      end

      // Handshakes are sampled just ahead of the next edge and acted on after it
      #1.5;
      beat_taken = walk_valid & u_match_formal.walk_ready;
      request_taken = u_match_formal.walk_req_valid & walk_req_ready;
      room = u_match_formal.accept_room;
      if (tb.sync && (u_match_formal.queue_level != '0)) held_syncs++;
      buf_request_taken = buf_walk_req_valid && u_buf_formal.walk_req_ready;
    end

    $display("tb_proofs: %0d accepts, %0d frames, %0d entries sealed during their repeats",
             u_match_formal.accepts_q, u_match_formal.frames_q, u_match_formal.sealed_early_q);
    $display("tb_proofs: %0d vetoed edges, %0d syncs with events queued", vetoed_count, held_syncs);
    if (u_match_formal.frames_q < 16) begin
      $fatal(1, "too few frames to exercise the queue");
    end
    if (u_match_formal.sealed_early_q == 0) begin
      $fatal(1, "no entry was sealed during its repeated frames");
    end
    if ((vetoed_count == 0) || (held_syncs == 0)) begin
      $fatal(1, "no vetoed edge or no sync with events queued");
    end
    $display(
        "tb_proofs: buffer free list empty in %0d cycles, hold table full at %0d ticks, %0d time-outs on a move, %0d releases",
        free_empty_cycles, hold_full_cycles, timeout_moves, releases);
    if ((free_empty_cycles == 0) || (hold_full_cycles == 0) || (timeout_moves == 0)
        || (releases == 0)) begin
      $fatal(
          1,
          "the buffer harness missed an empty free list, a full hold table, a time-out or a release");
    end
    $display("PASS tb_proofs");
    $finish;
  end

endmodule
