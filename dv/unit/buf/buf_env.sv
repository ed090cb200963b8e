module buf_env
  import plt_pkg::*;
#(
    parameter int unsigned Depth = 256,
    parameter int unsigned Slots = 128,
    parameter int unsigned Holds = 8,
    parameter int unsigned Seed = 1,
    parameter int unsigned Cycles = 100000,
    parameter string Name = "buf"
) (
    input  logic clk_i,
    output logic done_o
);

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned HoldTicks = HoldAgeLimit - Horizon;
  localparam int unsigned SlotIdxW = $clog2(Slots);
  localparam int unsigned FifoDepth = 4;  // beats that can follow a free
  localparam int unsigned WalkTimeout = 40000;

  typedef struct {
    buf_hit_t hit;
    bit corrupt;
  } entry_t;

  typedef struct {
    string name;
    int length;
    int append_pct;
    int hot_pct;
    int late_pct;
    int beyond_pct;
    int hold_pct;
    int last_pct;
    int request_pct;
    int held_request_pct;
    int ready_pct;
    int sync_permille;
    int reset_permille;
    int late_limit_min;
    int late_limit_max;
  } knobs_t;

  // DUT
  logic rst_n;
  timebase_t tb;
  logic [LateLimitW-1:0] late_limit;
  buf_append_t append;
  append_status_t status;
  logic hold_need;
  logic expire_late;
  logic walk_req_valid;
  walk_request_t walk_req;
  logic walk_req_ready;
  logic walk_valid;
  walk_beat_t walk_beat;
  logic walk_ready;

  plt_buf #(
      .Depth(Depth),
      .Slots(Slots),
      .Holds(Holds)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .tb_i            (tb),
      .late_limit_i    (late_limit),
      .append_i        (append),
      .status_o        (status),
      .hold_need_i     (hold_need),
      .expire_late_o   (expire_late),
      .walk_req_valid_i(walk_req_valid),
      .walk_req_i      (walk_req),
      .walk_req_ready_o(walk_req_ready),
      .walk_valid_o    (walk_valid),
      .walk_beat_o     (walk_beat),
      .walk_ready_i    (walk_ready)
  );

  // TIME BASE
  int bin_phase;
  int since;
  int quarantine;
  int cycle;
  logic [BinW-1:0] cluster_bin;

  // MODEL STATE
  entry_t slot_list[Slots][$];
  bit slot_truncated[Slots];
  bit slot_late[Slots];
  bit slot_read[Slots];
  bit hold_valid[Holds];
  logic [BinW-1:0] hold_bin[Holds];
  entry_t hold_list[Holds][$];
  bit hold_truncated[Holds];
  int hold_ticks[Holds];
  int free_count;
  bit model_idle;

  // MODEL WALK
  bit walk_active;
  entry_t walk_list[$];
  bit walk_truncated;
  bit walk_miss;
  bit walk_last;
  bit walk_location_valid;
  bit walk_location_hold;
  int walk_location_index;
  bit walk_freed;
  bit walk_release_pending;
  buf_hit_t walk_received[$];
  int walk_hits_after_free;
  int walk_accept_cycle;
  int walk_first_hit_cycle;
  int walk_stall_cycles;
  bit walk_stall_pending[2];
  string walk_description;

  // STIMULUS STATE
  knobs_t knobs;
  bit request_taken;
  bit first_after_reset;
  bit status_expected;
  append_result_e status_result;
  walk_beat_t beat_held;
  bit beat_was_stalled;

  // COUNTS
  int append_counts[4];
  int walk_counts[3];
  int walks_with_hits;
  int walk_hits_total;
  int longest_walk;
  int moved_during_walk;
  int lost_to_expiry;
  int lost_to_timeout;
  int lost_to_sync;
  int expired_mid_walk;
  int late_hold_lookups;
  int holds_full_seen;
  int timeouts_seen;
  int releases_seen;
  int deferred_releases;
  int corrupt_injected;
  int syncs;
  int resets;

  function automatic void fail(string message);
    $fatal(1, "%s: cycle %0d: %s", Name, cycle, message);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [BinW-1:0] age_of(logic [BinW-1:0] bin);
    return tb.bin - bin;
  endfunction

  function automatic int slot_of(logic [BinW-1:0] bin);
    return int'(bin[SlotIdxW-1:0]);
  endfunction

  function automatic bit is_live(logic [BinW-1:0] bin);
    int age;
    age = int'(age_of(bin));
    return tb.live_any && !tb.sync && (age <= int'(tb.live_max)) && (age < Slots);
  endfunction

  function automatic int hold_lookup(logic [BinW-1:0] bin);
    for (int h = 0; h < Holds; h++) begin
      if (hold_valid[h] && (hold_bin[h] == bin)) return h;
    end
    return -1;
  endfunction

  function automatic void model_clear();
    for (int s = 0; s < Slots; s++) begin
      slot_list[s].delete();
      slot_truncated[s] = 0;
      slot_late[s] = 0;
      slot_read[s] = 0;
    end
    for (int h = 0; h < Holds; h++) begin
      hold_valid[h] = 0;
      hold_list[h].delete();
    end
    free_count = Depth;
  endfunction

  function automatic void walk_lose(ref int reason_count);
    if (walk_location_valid && !walk_freed) begin
      walk_freed = 1;
      reason_count++;
    end
    walk_location_valid = 0;
  endfunction

  function automatic void release_hold(int h);
    if (!hold_valid[h]) fail("release of a free hold entry in the model");
    hold_valid[h] = 0;
    free_count += hold_list[h].size();
    hold_list[h].delete();
    releases_seen++;
  endfunction

  // STIMULUS
  function automatic void pick_knobs(int index);
    knobs = '{
        name: "random",
        length: 6000,
        append_pct: 35,
        hot_pct: 60,
        late_pct: 8,
        beyond_pct: 8,
        hold_pct: 30,
        last_pct: 50,
        request_pct: 30,
        held_request_pct: 30,
        ready_pct: 70,
        sync_permille: 0,
        reset_permille: 0,
        late_limit_min: 25,
        late_limit_max: 100
    };
    if (Slots < Horizon) begin
      knobs.late_limit_min = 0;
      knobs.late_limit_max = Slots;
    end
    case (index % 8)
      1: begin
        knobs.name = "overflow";
        knobs.append_pct = 100;
        knobs.hold_pct = 80;
        knobs.request_pct = 5;
        knobs.ready_pct = 50;
      end
      2: begin
        knobs.name = "holds";
        knobs.length = 2 * HoldTicks * BinCycles + 2000;
        knobs.append_pct = 20;
        knobs.hold_pct = 100;
        knobs.last_pct = 0;
        knobs.held_request_pct = 80;
      end
      3: begin
        knobs.name = "release";
        knobs.hold_pct = 100;
        knobs.last_pct = 100;
        knobs.request_pct = 60;
        knobs.held_request_pct = 70;
      end
      4: begin
        knobs.name = "sync";
        knobs.length = 8000;
        knobs.sync_permille = 2;
        knobs.ready_pct = 40;
        knobs.hold_pct = 60;
      end
      5: begin
        knobs.name = "reset";
        knobs.length = 8000;
        knobs.reset_permille = 1;
        knobs.ready_pct = 50;
      end
      6: begin
        knobs.name = "quiet";
        knobs.append_pct = 0;
        knobs.hold_pct = 100;
        knobs.ready_pct = 100;
        knobs.request_pct = 50;
      end
      7: begin
        knobs.name = "slow reader";
        knobs.length = 2 * HoldTicks * BinCycles + 2000;
        knobs.ready_pct = 3;
        knobs.hold_pct = 100;
        knobs.held_request_pct = 80;
        knobs.request_pct = 80;
      end
      default: ;
    endcase
  endfunction

  function automatic logic [BinW-1:0] pick_append_bin();
    int roll;
    int reach;
    int age;
    roll  = $urandom_range(99);
    reach = (int'(late_limit) < Slots - 1) ? int'(late_limit) : Slots - 1;
    if (roll < knobs.beyond_pct) begin
      age = $urandom_range(255, Slots - 1);
    end else if (roll < knobs.beyond_pct + knobs.late_pct) begin
      age = $urandom_range(Slots - 1, reach);
    end else if (roll < knobs.beyond_pct + knobs.late_pct + 4) begin
      age = reach + $urandom_range(1);
    end else if (chance(knobs.hot_pct)) begin
      // Clusters keep one bin busy while it is in time, so that lists grow long
      if (int'(age_of(cluster_bin)) > reach / 2) cluster_bin = tb.bin;
      age = int'(age_of(cluster_bin));
    end else begin
      age = $urandom_range(reach);
    end
    return tb.bin - BinW'(age);
  endfunction

  function automatic void pick_request();
    int roll;
    int h;
    int age;
    walk_req.last = chance(knobs.last_pct);
    walk_req.held = 0;
    roll = $urandom_range(99);
    h = $urandom_range(Holds - 1);
    if ((roll < knobs.held_request_pct) && hold_valid[h]) begin
      walk_req.bin  = hold_bin[h];
      walk_req.held = !chance(10);
    end else if (roll < knobs.held_request_pct + 10) begin
      walk_req.bin  = BinW'($urandom);
      walk_req.held = chance(50);
    end else if (roll < knobs.held_request_pct + 15) begin
      walk_req.bin = tb.bin - BinW'(Slots - 1);
    end else begin
      // Mostly closed bins, as the match unit asks for them
      for (int tries = 0; tries < 8; tries++) begin
        if (chance(70) && (int'(late_limit) < Slots - 1)) begin
          age = $urandom_range(Slots - 1, int'(late_limit) + 1);
        end else begin
          age = $urandom_range(Slots - 1);
        end
        walk_req.bin = tb.bin - BinW'(age);
        if (slot_list[slot_of(walk_req.bin)].size() != 0) break;
      end
    end
  endfunction

  task automatic drive_cycle();
    bit do_sync;

    if (chance(1) && chance(20)) begin
      late_limit = LateLimitW'($urandom_range(knobs.late_limit_max, knobs.late_limit_min));
    end

    // Time base
    do_sync = (knobs.sync_permille != 0) &&
        (($urandom_range(999) < knobs.sync_permille) ||
         (walk_active && (walk_received.size() > 0) &&
          (walk_list.size() > walk_received.size() + 4) && chance(5)));
    tb.word_tick = (cycle % WordCycles) == 0;
    tb.sync = 0;
    tb.tick = 0;
    if (do_sync) begin
      // A zero quarantine makes the sync cycle itself live
      if ((Slots < Horizon) && chance(30)) late_limit = '0;
      tb.sync = 1;
      tb.bin = '0;
      bin_phase = 0;
      since = 0;
      quarantine = int'(late_limit);
      syncs++;
    end else begin
      bin_phase++;
      if (bin_phase == BinCycles) begin
        bin_phase = 0;
        tb.tick   = 1;
        tb.bin++;
        if (since < 255) since++;
      end
    end
    tb.live_any = since >= quarantine;
    tb.live_max = (since < quarantine) ? '0 : BinW'((since - quarantine > 127) ? 127 : since - quarantine);

    // Append, at most every other cycle
    if (!append.valid && (first_after_reset || chance(knobs.append_pct))) begin
      append.valid = 1;
      append.bin   = pick_append_bin();
    end else begin
      append.valid = 0;
      append.bin   = BinW'($urandom);
    end
    append.hit = buf_hit_t'($urandom);

    // Hold need counts in tick cycles only
    hold_need  = tb.tick ? chance(knobs.hold_pct) : chance(50);

    // Walk request, held until accepted
    if (request_taken) begin
      walk_req_valid = 0;
      request_taken  = 0;
    end
    if (!walk_req_valid && (first_after_reset || chance(knobs.request_pct))) begin
      walk_req_valid = 1;
      pick_request();
    end

    walk_ready = chance(knobs.ready_pct);
    first_after_reset = 0;
  endtask

  task automatic inject_parity_error();
    int s;
    int entry;
    s = $urandom_range(Slots - 1);
    if ((slot_list[s].size() < 2) || slot_list[s][0].corrupt) return;
    if (walk_active && !walk_location_hold && (walk_location_index == s)) return;
    entry = int'(dut.slot_q[s].list.head);
    dut.u_walk.u_ram.mem_q[entry][0] = !dut.u_walk.u_ram.mem_q[entry][0];
    slot_list[s][0].corrupt = 1;
    corrupt_injected++;
  endtask

  task automatic do_reset(int length);
    rst_n = 0;
    resets++;
    model_clear();
    walk_active = 0;
    walk_release_pending = 0;
    status_expected = 0;
    beat_was_stalled = 0;
    model_idle = 0;
    tb = '0;
    bin_phase = 0;
    since = 0;
    append = '0;
    walk_req_valid = 0;
    request_taken = 0;
    repeat (length) begin
      @(posedge clk_i);
      if (walk_req_ready || walk_valid || status.valid) fail("port active in reset");
      @(negedge clk_i);
    end
    rst_n = 1;
    first_after_reset = 1;
  endtask

  // CHECKS
  function automatic void check_walk_end(walk_status_e result);
    entry_t expected[$];
    bit any_corrupt;
    any_corrupt = 0;
    foreach (walk_list[i]) begin
      if (walk_list[i].corrupt) any_corrupt = 1;
      else expected.push_back(walk_list[i]);
    end
    if (walk_received.size() > expected.size()) fail("walk returned more hits than its list");
    foreach (walk_received[i]) begin
      if (walk_received[i] != expected[i].hit) begin
        fail($sformatf(
             "walk hit %0d is %h, expected %h (%s)",
             i,
             walk_received[i],
             expected[i].hit,
             walk_description
             ));
      end
    end
    case (result)
      WalkComplete, WalkTruncated: begin
        if (walk_miss) fail({"walk of a missing list did not expire: ", walk_description});
        if (walk_received.size() != expected.size()) fail({"walk ended early: ", walk_description});
        if ((result == WalkTruncated) != (walk_truncated || any_corrupt)) begin
          fail($sformatf(
               "walk status %s, truncated %0d (%s)", result.name(), walk_truncated, walk_description
               ));
        end
      end
      WalkExpired: begin
        if (!walk_miss && !walk_freed) begin
          fail({"walk expired while its list is still held: ", walk_description});
        end
        if (walk_freed && (walk_hits_after_free > FifoDepth)) begin
          fail($sformatf("%0d hits streamed after the list was freed", walk_hits_after_free));
        end
        if (walk_freed && (walk_received.size() < expected.size())) expired_mid_walk++;
      end
      default: fail("bad walk status");
    endcase
    walk_counts[result]++;
    if (walk_received.size() != 0) walks_with_hits++;
    walk_hits_total += walk_received.size();
    if (walk_received.size() > longest_walk) longest_walk = walk_received.size();
  endfunction

  // MODEL UPDATE
  task automatic sample_cycle();
    int expire_slot;
    entry_t expire_list[$];
    bit expire_truncated;
    bit accept;
    bit eos_out;
    bit walk_tracked;
    int move_index;
    append_result_e result;
    int age;
    int s;

    expire_slot = slot_of(tb.bin);

    // Outputs
    if (status_expected) begin
      if (!status.valid || (status.result != status_result)) begin
        fail($sformatf(
             "append status %0d/%s, expected %s",
             status.valid,
             status.result.name(),
             status_result.name()
             ));
      end
    end else if (status.valid) begin
      fail("append status without an append");
    end
    if (expire_late != (tb.tick && slot_late[expire_slot])) fail("expire_late_o mismatch");
    if (walk_req_ready != (model_idle && !tb.tick && !tb.sync)) begin
      fail($sformatf("walk_req_ready_o is %0d", walk_req_ready));
    end
    if (beat_was_stalled && (!walk_valid || (walk_beat != beat_held)))
      fail("beat changed under stall");
    beat_was_stalled = walk_valid && !walk_ready;
    beat_held = walk_beat;

    // Stream, with one hit per cycle unless appends or backpressure intervene
    eos_out = 0;
    if (walk_valid && !walk_active) fail("beat outside a walk");
    if (walk_valid && walk_ready) begin
      if (walk_beat.eos) begin
        eos_out = 1;
        check_walk_end(walk_beat.status);
        walk_active = 0;
      end else begin
        if (walk_received.size() == 0) begin
          walk_first_hit_cycle = cycle;
          walk_stall_cycles = int'(walk_stall_pending[0]) + int'(walk_stall_pending[1]);
        end
        walk_received.push_back(walk_beat.hit);
        if (walk_freed) walk_hits_after_free++;
        if (!walk_freed && (cycle - walk_first_hit_cycle > walk_received.size() - 1
                            + walk_stall_cycles)) begin
          fail($sformatf(
               "walk too slow: %0d hits in %0d cycles with %0d stalls",
               walk_received.size(),
               cycle - walk_first_hit_cycle + 1,
               walk_stall_cycles
               ));
        end
      end
    end
    if (walk_active && (walk_received.size() != 0)) begin
      walk_stall_cycles += int'(!walk_ready) + int'(append.valid);
    end
    walk_stall_pending[0] = walk_stall_pending[1];
    walk_stall_pending[1] = append.valid;
    if (walk_active && (cycle - walk_accept_cycle > WalkTimeout)) fail("walk hangs");

    // A walk follows its list until its release is done
    walk_tracked = walk_active || eos_out || walk_release_pending;

    // Expiring slot leaves the table first
    if (tb.tick) begin
      expire_list = slot_list[expire_slot];
      expire_truncated = slot_truncated[expire_slot];
      slot_list[expire_slot].delete();
      slot_truncated[expire_slot] = 0;
      slot_late[expire_slot] = 0;
      slot_read[expire_slot] = 0;
    end

    // Append decision
    status_expected = append.valid;
    if (append.valid) begin
      age = int'(age_of(append.bin));
      s   = slot_of(append.bin);
      if (!is_live(append.bin)) begin
        result = AppendBeyond;
      end else if ((age > int'(late_limit)) || slot_read[s]) begin
        result = AppendLate;
        slot_late[s] = 1;
      end else if (free_count == 0) begin
        result = AppendOverflow;
        slot_truncated[s] = 1;
      end else begin
        result = AppendStored;
        slot_list[s].push_back('{hit: append.hit, corrupt: 0});
        free_count--;
      end
      status_result = result;
      append_counts[result]++;
    end

    // Walk accept, after the append of the same cycle
    accept = walk_req_valid && walk_req_ready;
    if (accept) begin
      walk_active = 1;
      walk_accept_cycle = cycle;
      walk_last = walk_req.last;
      walk_received.delete();
      walk_freed = 0;
      walk_hits_after_free = 0;
      walk_release_pending = 0;
      walk_list.delete();
      walk_truncated = 0;
      age = int'(age_of(walk_req.bin));
      if (!walk_req.held && is_live(walk_req.bin)) begin
        s = slot_of(walk_req.bin);
        walk_location_valid = 1;
        walk_location_hold = 0;
        walk_location_index = s;
        walk_list = slot_list[s];
        walk_truncated = slot_truncated[s];
        slot_read[s] = 1;
      end else if (walk_req.held || (age >= Slots)) begin
        walk_location_index = hold_lookup(walk_req.bin);
        walk_location_hold  = 1;
        walk_location_valid = walk_location_index >= 0;
        if (walk_location_valid) begin
          walk_list = hold_list[walk_location_index];
          walk_truncated = hold_truncated[walk_location_index];
          if (!walk_req.held) late_hold_lookups++;
        end
      end else begin
        walk_location_valid = 0;
      end
      walk_miss = !walk_location_valid;
      walk_description = $sformatf(
          "bin %0d held %0d last %0d age %0d live_max %0d live_any %0d at cycle %0d, %0d hits",
          walk_req.bin,
          walk_req.held,
          walk_req.last,
          age,
          tb.live_max,
          tb.live_any,
          cycle,
          walk_list.size()
      );
      request_taken = 1;
    end

    // Tick: time-outs, then the expiring list is held or freed
    if (tb.tick) begin
      for (int h = 0; h < Holds; h++) begin
        if (hold_valid[h]) begin
          if (hold_ticks[h] == HoldTicks - 1) begin
            hold_valid[h] = 0;
            free_count += hold_list[h].size();
            hold_list[h].delete();
            timeouts_seen++;
            if (walk_tracked && walk_location_valid && walk_location_hold
                && (walk_location_index == h)) begin
              walk_lose(lost_to_timeout);
            end
          end else begin
            hold_ticks[h]++;
          end
        end
      end
      move_index = -1;
      if (hold_need) begin
        for (int h = Holds - 1; h >= 0; h--) begin
          if (!hold_valid[h]) move_index = h;
        end
        if (move_index < 0) holds_full_seen++;
      end
      if (move_index >= 0) begin
        hold_valid[move_index] = 1;
        hold_bin[move_index] = tb.bin - BinW'(Slots);
        hold_list[move_index] = expire_list;
        hold_truncated[move_index] = expire_truncated;
        hold_ticks[move_index] = 0;
      end else begin
        free_count += expire_list.size();
      end
      if (walk_tracked && walk_location_valid && !walk_location_hold
          && (walk_location_index == expire_slot)) begin
        if (move_index >= 0) begin
          walk_location_hold  = 1;
          walk_location_index = move_index;
          moved_during_walk++;
        end else begin
          walk_lose(lost_to_expiry);
        end
      end
    end

    // Release after the last reader, a cycle late when it meets a tick
    if (walk_release_pending && !tb.tick) begin
      walk_release_pending = 0;
      if (!tb.sync && walk_location_valid && walk_location_hold) begin
        release_hold(walk_location_index);
        deferred_releases++;
      end
    end
    if (eos_out && walk_last) begin
      if (tb.tick || tb.sync) begin
        walk_release_pending = 1;
      end else if (walk_location_valid && walk_location_hold) begin
        release_hold(walk_location_index);
      end
    end

    // Sync flushes everything
    if (tb.sync) begin
      model_clear();
      if (walk_tracked) walk_lose(lost_to_sync);
    end

    model_idle = !walk_active && !walk_release_pending;
  endtask

  // MAIN
  initial begin
    int phase;
    int phase_end;
    int unsigned seed_offset;

    done_o = 0;
    seed_offset = 0;
    void'($value$plusargs("seed=%d", seed_offset));
    void'($urandom(Seed + seed_offset));
    rst_n = 0;
    tb = '0;
    append = '0;
    hold_need = 0;
    walk_req_valid = 0;
    walk_req = '0;
    walk_ready = 0;
    late_limit = LateLimitW'((Slots < Horizon) ? Slots / 2 : 50);
    quarantine = int'(late_limit);
    cluster_bin = '0;
    cycle = 0;
    phase = 0;
    pick_knobs(0);
    phase_end = knobs.length;
    walk_stall_pending = '{0, 0};
    @(negedge clk_i);
    do_reset(3);

    while (cycle < Cycles) begin
      if (cycle >= phase_end) begin
        phase++;
        pick_knobs(phase);
        phase_end = cycle + knobs.length;
      end
      if ((knobs.reset_permille != 0) && ($urandom_range(999) < knobs.reset_permille)) begin
        do_reset($urandom_range(3, 1));
      end
      drive_cycle();
      if (chance(1) && chance(30)) inject_parity_error();
      @(posedge clk_i);
      sample_cycle();
      cycle++;
      @(negedge clk_i);
    end

    $display("%s: %0d cycles in %0d phases, appends stored %0d late %0d beyond %0d overflow %0d",
             Name, cycle, phase + 1, append_counts[AppendStored], append_counts[AppendLate],
             append_counts[AppendBeyond], append_counts[AppendOverflow]);
    $display("%s: walks complete %0d truncated %0d expired %0d, %0d hits in %0d walks, longest %0d",
             Name, walk_counts[WalkComplete], walk_counts[WalkTruncated], walk_counts[WalkExpired],
             walk_hits_total, walks_with_hits, longest_walk);
    $display("%s: walks moved to hold %0d, lost to expiry %0d time-out %0d sync %0d, cut %0d", Name,
             moved_during_walk, lost_to_expiry, lost_to_timeout, lost_to_sync, expired_mid_walk);
    $display(
        "%s: late hold lookups %0d, hold table full %0d, time-outs %0d, releases %0d (%0d late)",
        Name, late_hold_lookups, holds_full_seen, timeouts_seen, releases_seen, deferred_releases);
    $display("%s: parity errors %0d, syncs %0d, resets %0d", Name, corrupt_injected, syncs, resets);
    done_o = 1;
  end

endmodule
