module buf_env
  import plt_pkg::*;
#(
    parameter int unsigned Depth = 256,
    parameter int unsigned Slots = 128,
    parameter int unsigned Holds = 8,
    parameter int unsigned Seed = 1,
    parameter int unsigned Cycles = 100000,
    parameter bit Figures = 0,
    parameter string Name = "buf"
) (
    input  logic clk_i,
    output logic done_o
);

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned HoldTicks = HoldAgeLimit - Horizon;
  localparam int unsigned SlotIdxW = $clog2(Slots);
  localparam int unsigned FifoDepth = 4;  // beats that can follow a free
  localparam int unsigned HoldNeedLag = 2;  // cycles a delivered last reader still counts
  localparam int unsigned QueuedRequests = 2;
  localparam int unsigned EmptyStreamCycles = 2;
  localparam int unsigned WalkTimeout = 40000;

  typedef struct {
    buf_hit_t hit;
    bit corrupt;
  } entry_t;

  class walk_record;
    logic [BinW-1:0] bin;
    bit held;
    bit last;
    int accept_cycle;
    entry_t list[$];
    int expected;  // hits without a parity error
    bit truncated;
    bit miss;
    bit location_valid;
    bit location_hold;
    int location_index;
    bit lost;
    bit must_finish;  // its list was freed for it, so every read had been issued
    bit released;
    bit must_release;
    bit alone;  // nothing was outstanding when it was taken
    walk_status_e result;
    int eos_valid_cycle;
    int pop_cycle;
    buf_hit_t received[$];
    int hits_after_loss;
    int first_hit_cycle;
    int last_hit_cycle;
    int stall_cycles;
    string description;
  endclass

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
  timebase_t tb;  // as the buffer holds it in this cycle
  timebase_t tb_next;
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
      .tb_next_i       (tb_next),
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

  // The hold decision at a tick and the release of a hold entry depend on when the walker has
  // issued its reads, which the ports do not show. They are taken from the buffer and checked
  // against the rules they must follow.
  logic dut_move;
  logic [$clog2(Holds > 1 ? Holds : 2)-1:0] dut_move_index;
  logic dut_release;
  logic [$clog2(Holds > 1 ? Holds : 2)-1:0] dut_release_index;

  assign dut_move = dut.move;
  assign dut_move_index = dut.move_index;
  assign dut_release = dut.release_take;
  assign dut_release_index = dut.release_index;

  // TIME BASE
  int bin_phase;
  int next_phase;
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

  // MODEL WALKS
  walk_record walks[$];  // taken, status beat not yet out, in request order
  walk_record recent[$];  // last readers of a slot whose status beat left lately
  walk_record release_due[$];  // last readers whose release can still follow their status beat
  walk_record finished;  // the walk whose status beat left in this cycle
  bit ready_owed;

  // STIMULUS STATE
  knobs_t knobs;
  bit request_taken;
  bit first_after_reset;
  bit status_expected;
  append_result_e status_result;
  walk_beat_t beat_held;
  bit beat_was_stalled;
  bit stall_pending[2];
  bit scripted;
  walk_request_t script[$];
  bit script_ready;
  bit script_hold_need;
  bit script_append;
  logic [BinW-1:0] script_append_bin;
  event sampled;
  int phase;
  int phase_end;
  walk_record script_done[$];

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
  int lost_to_release;
  int expired_mid_walk;
  int late_hold_lookups;
  int holds_full_seen;
  int holds_saved;
  int timeouts_seen;
  int releases_seen;
  int releases_before_status;
  int accepts_behind;
  int most_outstanding;
  int corrupt_injected;
  int syncs;
  int resets;
  int trace_from = -1;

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

  function automatic int holds_in_use();
    int used;
    used = 0;
    for (int h = 0; h < Holds; h++) used += int'(hold_valid[h]);
    return used;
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

  function automatic void lose(walk_record w, ref int reason_count);
    if (w.location_valid && !w.lost) begin
      w.lost = 1;
      reason_count++;
    end
    w.location_valid = 0;
  endfunction

  function automatic bit at_slot(walk_record w, int s);
    return w.location_valid && !w.location_hold && (w.location_index == s);
  endfunction

  function automatic bit at_hold(walk_record w, int h);
    return w.location_valid && w.location_hold && (w.location_index == h);
  endfunction

  // Every read is issued once the last good hit is out and no bad one follows it
  function automatic bit reads_done(walk_record w);
    return (w.list.size() > 0) && !w.list[w.list.size()-1].corrupt
        && (w.received.size() == w.expected);
  endfunction

  // A reader of the hold entry queued behind walk position, too early to be missed
  function automatic bit later_reader(int position, int h);
    foreach (walks[i]) begin
      if ((i > position) && at_hold(walks[i], h) && (walks[i].accept_cycle <= cycle - 3)) return 1;
    end
    return 0;
  endfunction

  // More good hits are owed than the stage and the FIFO can hold
  function automatic bit reads_owed(walk_record w);
    return w.expected - w.received.size() > FifoDepth;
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

  function automatic walk_request_t pick_request();
    walk_request_t request;
    int roll;
    int h;
    int age;
    request = '0;
    request.last = chance(knobs.last_pct);
    request.held = 0;
    roll = $urandom_range(99);
    h = $urandom_range(Holds - 1);
    if ((roll < knobs.held_request_pct) && hold_valid[h]) begin
      request.bin  = hold_bin[h];
      request.held = !chance(10);
    end else if (roll < knobs.held_request_pct + 10) begin
      request.bin  = BinW'($urandom);
      request.held = chance(50);
    end else if (roll < knobs.held_request_pct + 15) begin
      request.bin = tb.bin - BinW'(Slots - 1);
    end else begin
      // Mostly closed bins, as the match unit asks for them
      for (int tries = 0; tries < 8; tries++) begin
        if (chance(70) && (int'(late_limit) < Slots - 1)) begin
          age = $urandom_range(Slots - 1, int'(late_limit) + 1);
        end else begin
          age = $urandom_range(Slots - 1);
        end
        request.bin = tb.bin - BinW'(age);
        if (slot_list[slot_of(request.bin)].size() != 0) break;
      end
    end
    return request;
  endfunction

  // The buffer loads its time base one cycle ahead, so the sync and the late limit it takes for
  // its quarantine are decided in the cycle before the sync.
  function automatic void time_step(bit do_sync);
    tb = tb_next;
    bin_phase = next_phase;

    tb_next.word_tick = ((cycle + 1) % WordCycles) == 0;
    tb_next.sync = 0;
    tb_next.tick = 0;
    if (do_sync) begin
      // A zero quarantine makes the sync cycle itself live
      if ((Slots < Horizon) && chance(30)) late_limit = '0;
      tb_next.sync = 1;
      tb_next.bin = '0;
      next_phase = 0;
      since = 0;
      quarantine = int'(late_limit);
      syncs++;
    end else begin
      next_phase++;
      if (next_phase == BinCycles) begin
        next_phase   = 0;
        tb_next.tick = 1;
        tb_next.bin++;
        if (since < 255) since++;
      end
    end
    tb_next.live_any = since >= quarantine;
    tb_next.live_max = (since < quarantine) ? '0 :
        BinW'((since - quarantine > 127) ? 127 : since - quarantine);
  endfunction

  function automatic void drive_request(bit present);
    if (request_taken) begin
      walk_req_valid = 0;
      request_taken  = 0;
    end
    if (!walk_req_valid && present) begin
      walk_req_valid = 1;
      walk_req = scripted ? script.pop_front() : pick_request();
    end
  endfunction

  task automatic drive_cycle();
    bit do_sync;

    if (chance(1) && chance(20)) begin
      late_limit = LateLimitW'($urandom_range(knobs.late_limit_max, knobs.late_limit_min));
    end

    do_sync = (knobs.sync_permille != 0) &&
        (($urandom_range(999) < knobs.sync_permille) ||
         ((walks.size() > 0) && (walks[0].received.size() > 0) &&
          (walks[0].expected > walks[0].received.size() + 4) && chance(5)));
    time_step(do_sync);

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

    drive_request(first_after_reset || chance(knobs.request_pct));
    walk_ready = chance(knobs.ready_pct);
    first_after_reset = 0;
  endtask

  // Directed cycles: no appends unless asked, requests from the script back to back
  task automatic drive_script();
    time_step(0);
    append = '0;
    if (script_append) begin
      append.valid = 1;
      append.bin   = script_append_bin;
      append.hit   = buf_hit_t'($urandom);
    end
    hold_need = script_hold_need;
    drive_request(script.size() != 0);
    walk_ready = script_ready;
    first_after_reset = 0;
  endtask

  task automatic inject_parity_error();
    int s;
    int entry;
    s = $urandom_range(Slots - 1);
    if ((slot_list[s].size() < 2) || slot_list[s][0].corrupt) return;
    foreach (walks[i]) begin
      if (at_slot(walks[i], s)) return;
    end
    entry = int'(dut.slot_q[s].list.head);
    dut.u_walk.u_ram.mem_q[entry][0] = !dut.u_walk.u_ram.mem_q[entry][0];
    slot_list[s][0].corrupt = 1;
    corrupt_injected++;
  endtask

  task automatic do_reset(int length);
    rst_n = 0;
    resets++;
    model_clear();
    walks.delete();
    recent.delete();
    release_due.delete();
    status_expected = 0;
    beat_was_stalled = 0;
    ready_owed = 0;
    tb = '0;
    tb_next = '0;
    bin_phase = 0;
    next_phase = 0;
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
  function automatic void check_walk_end(walk_record w, walk_status_e result);
    entry_t expected[$];
    bit any_corrupt;
    bit all_in;
    any_corrupt = 0;
    foreach (w.list[i]) begin
      if (w.list[i].corrupt) any_corrupt = 1;
      else expected.push_back(w.list[i]);
    end
    if (w.received.size() > expected.size()) fail("walk returned more hits than its list");
    foreach (w.received[i]) begin
      if (w.received[i] != expected[i].hit) begin
        fail(
            $sformatf(
            "walk hit %0d is %h, expected %h (%s)", i, w.received[i], expected[i].hit, w.description
            ));
      end
    end
    all_in = w.received.size() == expected.size();
    if (w.lost && (w.hits_after_loss > FifoDepth)) begin
      fail($sformatf(
           "%0d hits streamed after the list was freed (%s)", w.hits_after_loss, w.description));
    end
    case (result)
      WalkComplete, WalkTruncated: begin
        if (w.miss) fail({"walk of a missing list did not expire: ", w.description});
        if (!all_in) fail({"walk ended early: ", w.description});
        if ((result == WalkTruncated) != (w.truncated || any_corrupt)) begin
          fail($sformatf(
               "walk status %s, truncated %0d (%s)", result.name(), w.truncated, w.description));
        end
      end
      WalkExpired: begin
        if (!w.miss && !w.lost)
          fail({"walk expired while its list is still held: ", w.description});
        if (w.must_finish || w.released) begin
          fail({"walk expired although its reads were done: ", w.description});
        end
        if (w.lost && !all_in) expired_mid_walk++;
      end
      default: fail("bad walk status");
    endcase
    if (w.alone && (w.list.size() == 0) && (w.eos_valid_cycle - w.accept_cycle > EmptyStreamCycles)) begin
      fail($sformatf(
           "empty stream taken alone at %0d gave its status beat at %0d",
           w.accept_cycle,
           w.eos_valid_cycle
           ));
    end
    w.result = result;
    walk_counts[result]++;
    if (w.received.size() != 0) walks_with_hits++;
    walk_hits_total += w.received.size();
    if (w.received.size() > longest_walk) longest_walk = w.received.size();
  endfunction

  // A last reader gives the hold entry it reads back once its reads are issued, unless a later
  // request for the same entry is queued. The release can trail its status beat by a cycle.
  function automatic void status_left(walk_record w);
    if (!w.last || !w.location_valid || w.lost) return;
    if (w.location_hold && !w.released) begin
      w.must_release = 1;
      foreach (walks[i]) begin
        if (at_hold(walks[i], w.location_index)) w.must_release = 0;
      end
      release_due.push_back(w);
    end else if (!w.location_hold) begin
      recent.push_back(w);
    end
  endfunction

  // MODEL UPDATE
  task automatic sample_cycle();
    int expire_slot;
    entry_t expire_list[$];
    bit expire_truncated;
    bit accept;
    int move_index;
    bit need;
    bit free_allowed;
    bit free_required;
    bit same_cycle_reader;
    append_result_e result;
    int age;
    int s;
    int h;
    int owner;
    walk_record w;

    expire_slot = slot_of(tb.bin);
    finished = null;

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
    if (ready_owed && !walk_req_ready) begin
      fail($sformatf("walk_req_ready_o low with %0d requests outstanding", walks.size()));
    end
    if (beat_was_stalled && (!walk_valid || (walk_beat != beat_held))) begin
      fail("beat changed under stall");
    end
    beat_was_stalled = walk_valid && !walk_ready;
    beat_held = walk_beat;

    // Stream, with one hit per cycle unless appends or backpressure intervene
    if (walk_valid && (walks.size() == 0)) fail("beat outside a walk");
    if (walk_valid && walk_beat.eos && (walks[0].eos_valid_cycle < 0)) begin
      walks[0].eos_valid_cycle = cycle;
    end
    if (walk_valid && walk_ready) begin
      w = walks[0];
      if (walk_beat.eos) begin
        check_walk_end(w, walk_beat.status);
        w.pop_cycle = cycle;
        void'(walks.pop_front());
        finished = w;
        status_left(w);
        if (scripted) script_done.push_back(w);
      end else begin
        if (w.received.size() == 0) begin
          w.first_hit_cycle = cycle;
          w.stall_cycles = int'(stall_pending[0]) + int'(stall_pending[1]);
        end
        w.received.push_back(walk_beat.hit);
        w.last_hit_cycle = cycle;
        if (w.lost) w.hits_after_loss++;
        if (!w.lost && (cycle - w.first_hit_cycle > w.received.size() - 1 + w.stall_cycles)) begin
          fail($sformatf(
               "walk too slow: %0d hits in %0d cycles with %0d stalls",
               w.received.size(),
               cycle - w.first_hit_cycle + 1,
               w.stall_cycles
               ));
        end
      end
    end
    if ((walks.size() > 0) && (walks[0].received.size() != 0)) begin
      walks[0].stall_cycles += int'(!walk_ready) + int'(append.valid);
    end
    stall_pending[0] = stall_pending[1];
    stall_pending[1] = append.valid;
    if ((walks.size() > 0) && (cycle - walks[0].accept_cycle > WalkTimeout)) fail("walk hangs");
    while ((recent.size() > 0) && (cycle - recent[0].pop_cycle > HoldNeedLag)) begin
      void'(recent.pop_front());
    end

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

    accept = walk_req_valid && walk_req_ready;

    if (tb.tick) begin
      // Time-outs
      for (h = 0; h < Holds; h++) begin
        if (hold_valid[h]) begin
          if (hold_ticks[h] == HoldTicks - 1) begin
            hold_valid[h] = 0;
            free_count += hold_list[h].size();
            hold_list[h].delete();
            timeouts_seen++;
            foreach (walks[i]) begin
              if (at_hold(walks[i], h)) lose(walks[i], lost_to_timeout);
            end
            for (int i = release_due.size() - 1; i >= 0; i--) begin
              if (release_due[i].location_index == h) release_due.delete(i);
            end
          end else begin
            hold_ticks[h]++;
          end
        end
      end

      // Held or freed. A last reader that has issued its reads lets the bin go even when
      // hold_need_i still asks for it.
      move_index = -1;
      for (h = Holds - 1; h >= 0; h--) begin
        if (!hold_valid[h]) move_index = h;
      end
      need = hold_need && (move_index >= 0);
      if (hold_need && (move_index < 0)) holds_full_seen++;
      same_cycle_reader = accept && (walk_req.bin == BinW'(tb.bin - BinW'(Slots)));
      free_allowed = 0;
      free_required = 0;
      foreach (walks[i]) begin
        if (walks[i].last && at_slot(walks[i], expire_slot) && !reads_owed(walks[i])) begin
          free_allowed = 1;
          if (reads_done(walks[i])) begin
            free_required = 1;
            for (int j = 0; j < walks.size(); j++) begin
              if ((j != i) && at_slot(walks[j], expire_slot)) free_required = 0;
            end
          end
        end
      end
      foreach (recent[i]) begin
        if (at_slot(recent[i], expire_slot)) begin
          free_allowed  = 1;
          free_required = 1;
          foreach (walks[j]) begin
            if (at_slot(walks[j], expire_slot)) free_required = 0;
          end
        end
      end
      foreach (walks[i]) begin
        if (at_slot(walks[i], expire_slot) && reads_owed(walks[i])) free_allowed = 0;
      end
      if (same_cycle_reader) begin
        free_allowed  = 0;
        free_required = 0;
      end

      if (dut_move) begin
        if (!need) fail("expiring bin held without need");
        if (int'(dut_move_index) != move_index) begin
          fail($sformatf("bin held in entry %0d, expected %0d", dut_move_index, move_index));
        end
        if (free_required) fail("bin held although its last reader had issued every read");
        hold_valid[move_index] = 1;
        hold_bin[move_index] = tb.bin - BinW'(Slots);
        hold_list[move_index] = expire_list;
        hold_truncated[move_index] = expire_truncated;
        hold_ticks[move_index] = 0;
        foreach (walks[i]) begin
          if (at_slot(walks[i], expire_slot)) begin
            walks[i].location_hold  = 1;
            walks[i].location_index = move_index;
            moved_during_walk++;
          end
        end
      end else begin
        if (need && !free_allowed) fail("expiring bin freed while a reader still needs it");
        if (need) begin
          holds_saved++;
          foreach (walks[i]) begin
            if (at_slot(walks[i], expire_slot)) walks[i].must_finish = 1;
          end
        end
        free_count += expire_list.size();
        foreach (walks[i]) begin
          if (at_slot(walks[i], expire_slot)) lose(walks[i], lost_to_expiry);
        end
      end
      for (int i = recent.size() - 1; i >= 0; i--) begin
        if (at_slot(recent[i], expire_slot)) recent.delete(i);
      end
    end

    // Walk accept, after the append and the hold decision of the same cycle
    if (accept) begin
      w = new();
      w.bin = walk_req.bin;
      w.held = walk_req.held;
      w.last = walk_req.last;
      w.accept_cycle = cycle;
      w.alone = walks.size() == 0;
      w.eos_valid_cycle = -1;
      w.first_hit_cycle = -1;
      age = int'(age_of(walk_req.bin));
      if (!walk_req.held && is_live(walk_req.bin)) begin
        s = slot_of(walk_req.bin);
        w.location_valid = 1;
        w.location_index = s;
        w.list = slot_list[s];
        w.truncated = slot_truncated[s];
        slot_read[s] = 1;
      end else if (!tb.sync && (walk_req.held || (age >= Slots))) begin
        w.location_index = hold_lookup(walk_req.bin);
        w.location_hold  = 1;
        w.location_valid = w.location_index >= 0;
        if (w.location_valid) begin
          w.list = hold_list[w.location_index];
          w.truncated = hold_truncated[w.location_index];
          if (!walk_req.held) late_hold_lookups++;
        end
      end
      w.miss = !w.location_valid;
      w.expected = 0;
      foreach (w.list[i]) w.expected += int'(!w.list[i].corrupt);
      w.description = $sformatf(
          "bin %0d held %0d last %0d age %0d live_max %0d live_any %0d at cycle %0d, %0d hits",
          walk_req.bin,
          walk_req.held,
          walk_req.last,
          age,
          tb.live_max,
          tb.live_any,
          cycle,
          w.list.size()
      );
      if (walks.size() != 0) accepts_behind++;
      walks.push_back(w);
      if (walks.size() > most_outstanding) most_outstanding = walks.size();
      request_taken = 1;
    end

    // Release of a hold entry by its last reader
    if (dut_release) begin
      h = int'(dut_release_index);
      if (tb.tick || tb.sync) fail("release in a tick or sync cycle");
      if (!hold_valid[h]) fail("release of a free hold entry");
      // The releaser is the oldest last reader with no later reader queued before its decision,
      // which comes one or two cycles before the release.
      w = null;
      owner = -1;
      foreach (release_due[i]) begin
        if ((w == null) && at_hold(release_due[i], h) && !later_reader(-1, h)) begin
          w = release_due[i];
        end
      end
      foreach (walks[i]) begin
        if ((w == null) && walks[i].last && at_hold(walks[i], h) && !later_reader(i, h)) begin
          w = walks[i];
          owner = i;
        end
      end
      if (w == null) begin
        fail($sformatf("hold entry %0d released without a last reader free to release it", h));
      end
      if ((owner >= 0) && (w.received.size() + FifoDepth < w.expected)) begin
        fail({"hold entry released before its reads were issued: ", w.description});
      end
      if (owner >= 0) releases_before_status++;
      foreach (walks[i]) begin
        if ((walks[i] != w) && at_hold(walks[i], h)) lose(walks[i], lost_to_release);
      end
      hold_valid[h] = 0;
      free_count += hold_list[h].size();
      hold_list[h].delete();
      releases_seen++;
      w.released = 1;
      w.location_valid = 0;
      // One release serves every reader that was due to give the entry back
      for (int i = release_due.size() - 1; i >= 0; i--) begin
        if ((release_due[i] == w) || at_hold(release_due[i], h)) release_due.delete(i);
      end
    end
    // A release held back by a tick is dropped when a sync follows, because the sync frees the
    // entry itself.
    for (int i = release_due.size() - 1; i >= 0; i--) begin
      if (cycle >= release_due[i].pop_cycle + 1) begin
        if (release_due[i].must_release && !tb.sync) begin
          fail({"last reader left its hold entry: ", release_due[i].description});
        end
        release_due.delete(i);
      end
    end

    // Sync flushes everything
    if (tb.sync) begin
      model_clear();
      foreach (walks[i]) lose(walks[i], lost_to_sync);
      recent.delete();
      release_due.delete();
    end

    ready_owed = walks.size() < QueuedRequests;

    // Cycle trace on request
    if ((trace_from >= 0) && (cycle >= trace_from) && (cycle < trace_from + 40)) begin
      $display(
          "%s %0d: tick %0d sync %0d acc %0d bin %0d held %0d last %0d | valid %0d rdy %0d eos %0d | move %0d free %0d rel %0d/%0d | cnt %0d head %0d/%0d/%0d rq %0d/%0d %0d/%0d walks %0d due %0d",
          Name, cycle, tb.tick, tb.sync, accept, walk_req.bin, walk_req.held, walk_req.last,
          walk_valid, walk_ready, walk_beat.eos, dut_move, dut.expire_done, dut_release,
          dut_release_index, dut.u_walk.count_q, dut.u_walk.head.location.valid,
          dut.u_walk.head.location.hold, dut.u_walk.head.location.index,
          dut.u_walk.release_q[0].valid, dut.u_walk.release_q[0].index,
          dut.u_walk.release_q[1].valid, dut.u_walk.release_q[1].index, walks.size(),
          release_due.size());
    end
  endtask

  // DIRECTED STREAMS
  // The engine below runs every cycle, and a directed step only sets its inputs and waits.
  task automatic step_script(bit do_append = 0, logic [BinW-1:0] append_bin = '0);
    script_append = do_append;
    script_append_bin = append_bin;
    @(sampled);
    script_append = 0;
  endtask

  task automatic idle(int count);
    repeat (count) step_script();
  endtask

  function automatic bit request_open();
    return (script.size() != 0) || (walk_req_valid && !request_taken);
  endfunction

  task automatic drain();
    int start;
    start = cycle;
    while (request_open() || (walks.size() != 0)) begin
      step_script();
      if (cycle - start > 5000) fail("directed streams do not drain");
    end
  endtask

  task automatic fill_bin(int hits, output logic [BinW-1:0] bin);
    bin = tb.bin;
    repeat (hits) begin
      step_script(1, bin);
      step_script();
    end
  endtask

  function automatic int cycles_before_tick();
    return BinCycles - 1 - bin_phase;
  endfunction

  task automatic wait_age(logic [BinW-1:0] bin, int age);
    while (int'(age_of(bin)) != age) step_script();
  endtask

  function automatic int cycles_to_expiry(logic [BinW-1:0] bin);
    return (Slots - 1 - int'(age_of(bin))) * BinCycles + cycles_before_tick();
  endfunction

  // Stop with the given number of plain cycles left before the tick that expires the bin
  task automatic wait_expiry(logic [BinW-1:0] bin, int lead);
    while ((int'(age_of(bin)) >= Slots) || (cycles_to_expiry(bin) != lead)) step_script();
  endtask

  task automatic tick_with_need();
    if (cycles_before_tick() != 0) fail("directed tick is not due");
    script_hold_need = 1;
    step_script();
    script_hold_need = 0;
  endtask

  function automatic walk_record find_walk(logic [BinW-1:0] bin);
    foreach (walks[i]) begin
      if (walks[i].bin == bin) return walks[i];
    end
    return null;
  endfunction

  task automatic expect_stream(walk_record w, walk_status_e result, int hits, string what);
    if (w == null) fail({what, ": stream not found"});
    if ((w.result != result) || (w.received.size() != hits)) begin
      fail($sformatf(
           "%s: %s with %0d hits, expected %s with %0d",
           what,
           w.result.name(),
           w.received.size(),
           result.name(),
           hits
           ));
    end
  endtask

  task automatic run_figures();
    logic [BinW-1:0] filled[8];
    logic [BinW-1:0] moving;
    logic [BinW-1:0] freed;
    logic [BinW-1:0] lagged[3];
    logic [BinW-1:0] released;
    logic [BinW-1:0] aliased;
    logic [BinW-1:0] head_bin;
    walk_record w;
    walk_record previous;
    int hits;
    int latency_max;
    int spacing_max;
    int hit_spans;
    int idle_between;
    int taken_on_status;
    int taken_on_hits;
    int holds_before;
    int saved_before;
    int releases_before;
    int hold_index;
    real empty_cost;
    real hit_rate;

    scripted = 1;
    script_ready = 1;
    script_hold_need = 0;
    idle((int'(late_limit) + 8) * BinCycles);

    // Empty streams back to back
    script_done.delete();
    for (int i = 0; i < 64; i++) begin
      script.push_back('{bin: tb.bin - BinW'(i % 3), held: 1'b0, last: 1'b0, claim: '0});
    end
    drain();
    latency_max = 0;
    spacing_max = 0;
    foreach (script_done[i]) begin
      w = script_done[i];
      if (w.eos_valid_cycle - w.accept_cycle > latency_max) begin
        latency_max = w.eos_valid_cycle - w.accept_cycle;
      end
      if ((i > 0) && (w.accept_cycle - script_done[i-1].accept_cycle > spacing_max)) begin
        spacing_max = w.accept_cycle - script_done[i-1].accept_cycle;
      end
    end
    empty_cost = real'(script_done[63].pop_cycle - script_done[0].pop_cycle + 1) / 64.0;
    $display(
        "%s: figure: 64 empty streams back to back, %0.2f cycles each, status beat %0d cycles after the request at most, requests %0d cycle apart at most",
        Name, empty_cost, latency_max, spacing_max);
    if (latency_max > EmptyStreamCycles) fail("empty stream slower than 2 cycles");
    if (spacing_max != 1) fail("back-to-back requests were not taken in consecutive cycles");
    if (script_done[63].pop_cycle - script_done[0].pop_cycle != 63) begin
      fail("empty streams are not one per cycle");
    end

    // Full streams on a quiet region, queued back to back
    for (int k = 0; k < 8; k++) fill_bin(16, filled[k]);
    script_done.delete();
    for (int k = 0; k < 8; k++) begin
      script.push_back('{bin: filled[k], held: 1'b0, last: 1'b0, claim: '0});
      if (k == 3)
        script.push_back('{bin: tb.bin - BinW'(Slots - 2), held: 1'b0, last: 1'b0, claim: '0});
    end
    drain();
    hits = 0;
    hit_spans = 0;
    idle_between = 0;
    foreach (script_done[i]) begin
      w = script_done[i];
      hits += w.received.size();
      if (w.received.size() != 0) begin
        hit_spans += w.last_hit_cycle - w.first_hit_cycle + 1;
        idle_between += w.pop_cycle - w.last_hit_cycle - 1;
      end
      if (i > 0) begin
        previous = script_done[i-1];
        if (w.accept_cycle < previous.pop_cycle) begin
          idle_between += ((w.received.size() != 0) ? w.first_hit_cycle : w.pop_cycle)
              - previous.pop_cycle - 1;
        end
      end
    end
    hit_rate = real'(hits) / real'(hit_spans);
    $display(
        "%s: figure: %0d hits in 9 queued streams on a quiet region, %0.2f hits per cycle, %0d idle cycles between beats of queued streams",
        Name, hits, hit_rate, idle_between);
    if (hits != 128) fail("quiet-region streams lost hits");
    if (hit_spans != hits) fail("quiet region below one hit per cycle");
    if (idle_between != 0) fail("idle cycles between queued streams");

    // Requests while the output stalls
    script_ready = 0;
    for (int i = 0; i < 8; i++) begin
      script.push_back('{bin: tb.bin - BinW'(Slots - 2), held: 1'b0, last: 1'b0, claim: '0});
    end
    idle(100);
    taken_on_status = walks.size();
    script_ready = 1;
    drain();
    script_ready = 0;
    for (int k = 0; k < 6; k++)
      script.push_back('{bin: filled[k], held: 1'b0, last: 1'b0, claim: '0});
    idle(300);
    taken_on_hits = walks.size();
    while (request_open() || (walks.size() != 0)) begin
      script_ready = chance(15);
      step_script();
    end
    script_ready = 1;
    $display(
        "%s: figure: with the output stalled, %0d requests taken behind empty streams and %0d behind a full one",
        Name, taken_on_status, taken_on_hits);
    if (taken_on_status != FifoDepth + QueuedRequests) begin
      fail("status beats in the output FIFO held back requests");
    end
    if (taken_on_hits != QueuedRequests) fail("no request queued behind a stalled stream");

    // Bins for the expiry cases, 16 bins apart
    fill_bin(16, moving);
    idle(12 * BinCycles);
    fill_bin(16, freed);
    idle(12 * BinCycles);
    for (int k = 0; k < 3; k++) begin
      fill_bin(6, lagged[k]);
      idle(14 * BinCycles);
    end
    fill_bin(2, released);
    idle(6 * BinCycles);
    fill_bin(8, aliased);

    // A queued request follows its bin into a hold entry
    wait_age(moving, Slots - 5);
    fill_bin(8, head_bin);
    wait_expiry(moving, 5);
    script_ready = 0;
    script.push_back('{bin: head_bin, held: 1'b0, last: 1'b0, claim: '0});
    script.push_back('{bin: moving, held: 1'b0, last: 1'b0, claim: '0});
    idle(5);
    tick_with_need();
    w = find_walk(moving);
    if ((w == null) || !w.location_valid || !w.location_hold) begin
      fail("queued request did not follow its bin into the hold table");
    end
    script_done.delete();
    script_ready = 1;
    drain();
    expect_stream(script_done[1], WalkComplete, 16, "queued request of a held bin");

    // A queued request loses a bin that is freed
    wait_age(freed, Slots - 5);
    fill_bin(8, head_bin);
    wait_expiry(freed, 5);
    script_ready = 0;
    script.push_back('{bin: head_bin, held: 1'b0, last: 1'b0, claim: '0});
    script.push_back('{bin: freed, held: 1'b0, last: 1'b0, claim: '0});
    idle(6);
    script_done.delete();
    script_ready = 1;
    drain();
    expect_stream(script_done[1], WalkExpired, 0, "queued request of a freed bin");

    // A last reader whose status beat left the cycle before the tick
    wait_expiry(lagged[0], 14);
    script.push_back('{bin: lagged[0], held: 1'b0, last: 1'b1, claim: '0});
    w = null;
    while ((w == null) || (w.received.size() != 6)) begin
      step_script();
      if (w == null) w = find_walk(lagged[0]);
    end
    script_ready = 0;
    while (cycles_to_expiry(lagged[0]) != 1) step_script();
    script_ready = 1;
    step_script();
    script_ready = 0;
    holds_before = holds_in_use();
    saved_before = holds_saved;
    tick_with_need();
    script_ready = 1;
    if ((holds_in_use() != holds_before) || (holds_saved != saved_before + 1)) begin
      fail("bin held although its last reader finished the cycle before");
    end

    // A last reader whose status beat is still in the FIFO at the tick
    wait_expiry(lagged[1], 14);
    script_done.delete();
    script.push_back('{bin: lagged[1], held: 1'b0, last: 1'b1, claim: '0});
    w = null;
    while ((w == null) || (w.received.size() != 6)) begin
      step_script();
      if (w == null) w = find_walk(lagged[1]);
    end
    script_ready = 0;
    while (cycles_to_expiry(lagged[1]) != 0) step_script();
    holds_before = holds_in_use();
    tick_with_need();
    if ((holds_in_use() != holds_before) || (holds_saved != saved_before + 2)) begin
      fail("bin held although its last reader had issued every read");
    end
    script_ready = 1;
    drain();
    expect_stream(script_done[0], WalkComplete, 6, "last reader of a freed bin");

    // Three cycles after the status beat, hold_need_i decides again
    wait_expiry(lagged[2], 22);
    script.push_back('{bin: lagged[2], held: 1'b0, last: 1'b1, claim: '0});
    drain();
    if (cycles_to_expiry(lagged[2]) < HoldNeedLag + 1) fail("lag case ran late");
    while (cycles_to_expiry(lagged[2]) != 0) step_script();
    holds_before = holds_in_use();
    tick_with_need();
    if (holds_in_use() != holds_before + 1) fail("hold_need_i ignored after the lag");

    // A held bin goes back to the free list while its last reader's beats wait
    wait_expiry(released, 0);
    tick_with_need();
    if (hold_lookup(released) < 0) fail("bin for the release case was not held");
    idle(4);
    script_ready = 0;
    releases_before = releases_before_status;
    script.push_back('{bin: released, held: 1'b1, last: 1'b1, claim: '0});
    idle(12);
    if ((hold_lookup(
            released
        ) >= 0) || (releases_before_status != releases_before + 1) || (find_walk(
            released
        ) == null)) begin
      fail("hold entry not released before its status beat left");
    end
    script_done.delete();
    script_ready = 1;
    drain();
    expect_stream(script_done[0], WalkComplete, 2, "last reader of a held bin");

    // A claim on the label of a held bin, as a window one label wrap younger makes, arrives while
    // the last reader waits on the stalled output. The reader must still release the entry.
    wait_expiry(aliased, 0);
    tick_with_need();
    if (hold_lookup(aliased) < 0) fail("bin for the claim case was not held");
    idle(4);
    script_ready = 0;
    releases_before = releases_seen;
    script.push_back('{bin: aliased, held: 1'b1, last: 1'b1, claim: '0});
    idle(12);
    w = find_walk(aliased);
    if ((w == null) || (w.received.size() != 0) || (hold_lookup(aliased) < 0)) begin
      fail("last reader of the claim case is not waiting on its hold entry");
    end
    walk_req.claim = '{valid: 1'b1, end_bin: aliased + 1'b1, window: WindowW'(2)};
    step_script();
    walk_req.claim = '0;
    script_done.delete();
    script_ready = 1;
    drain();
    expect_stream(script_done[0], WalkComplete, 8, "last reader of a held bin after a claim");
    if ((hold_lookup(aliased) >= 0) || (releases_seen != releases_before + 1)) begin
      fail("claim on a held label kept the hold entry from its release");
    end

    // A queued request loses a held bin that times out
    hold_index = hold_lookup(moving);
    if (hold_index < 0) fail("held bin missing before its time-out");
    while (hold_ticks[hold_index] != HoldTicks - 4) step_script();
    fill_bin(8, head_bin);
    while ((hold_ticks[hold_index] != HoldTicks - 1) || (cycles_before_tick() != 5)) begin
      step_script();
    end
    script_ready = 0;
    script.push_back('{bin: head_bin, held: 1'b0, last: 1'b0, claim: '0});
    script.push_back('{bin: moving, held: 1'b1, last: 1'b0, claim: '0});
    idle(6);
    if (hold_lookup(moving) >= 0) fail("held bin did not time out");
    script_done.delete();
    script_ready = 1;
    drain();
    expect_stream(script_done[1], WalkExpired, 0, "queued request of a timed-out bin");

    $display(
        "%s: figure: hold entries saved by last readers that had finished %0d of 2, releases before the status beat left %0d",
        Name, holds_saved, releases_before_status);
  endtask

  // ENGINE
  // The only caller of the per-cycle model, so that the simulator inlines it once.
  initial begin
    int unsigned seed_offset;

    seed_offset = 0;
    void'($value$plusargs("seed=%d", seed_offset));
    if (Name == "small") void'($value$plusargs("trace_small=%d", trace_from));
    if (Name == "full") void'($value$plusargs("trace_full=%d", trace_from));
    void'($urandom(Seed + seed_offset));
    rst_n = 0;
    tb = '0;
    tb_next = '0;
    append = '0;
    hold_need = 0;
    walk_req_valid = 0;
    walk_req = '0;
    walk_ready = 0;
    late_limit = LateLimitW'((Slots < Horizon) ? Slots / 2 : 50);
    quarantine = int'(late_limit);
    cluster_bin = '0;
    cycle = 0;
    script_append = 0;
    stall_pending = '{0, 0};
    phase = 0;
    pick_knobs(0);
    phase_end = knobs.length;
    @(negedge clk_i);
    do_reset(3);

    while (scripted || (cycle < Cycles)) begin
      if (scripted) begin
        drive_script();
      end else begin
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
      end
      @(posedge clk_i);
      sample_cycle();
      cycle++;
      ->sampled;
      @(negedge clk_i);
    end

    // The time base stops with the stimulus, so no tick stays high while the other instance runs
    tb_next.tick = 0;
    tb_next.sync = 0;
  end

  // MAIN
  initial begin
    done_o   = 0;
    scripted = Figures;
    @(sampled);
    if (Figures) begin
      run_figures();
      phase_end = cycle + knobs.length;
      scripted  = 0;
    end
    while (cycle < Cycles) @(sampled);

    $display("%s: %0d cycles in %0d phases, appends stored %0d late %0d beyond %0d overflow %0d",
             Name, cycle, phase + 1, append_counts[AppendStored], append_counts[AppendLate],
             append_counts[AppendBeyond], append_counts[AppendOverflow]);
    $display("%s: walks complete %0d truncated %0d expired %0d, %0d hits in %0d walks, longest %0d",
             Name, walk_counts[WalkComplete], walk_counts[WalkTruncated], walk_counts[WalkExpired],
             walk_hits_total, walks_with_hits, longest_walk);
    $display("%s: requests taken behind another %0d, most outstanding %0d", Name, accepts_behind,
             most_outstanding);
    $display(
        "%s: walks moved to hold %0d, lost to expiry %0d time-out %0d release %0d sync %0d, cut %0d",
        Name, moved_during_walk, lost_to_expiry, lost_to_timeout, lost_to_release, lost_to_sync,
        expired_mid_walk);
    $display(
        "%s: late hold lookups %0d, hold table full %0d, saved %0d, time-outs %0d, releases %0d (%0d before the status beat)",
        Name, late_hold_lookups, holds_full_seen, holds_saved, timeouts_seen, releases_seen,
        releases_before_status);
    $display("%s: parity errors %0d, syncs %0d, resets %0d", Name, corrupt_injected, syncs, resets);
    done_o = 1;
  end

endmodule
