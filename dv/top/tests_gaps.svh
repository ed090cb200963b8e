  // GAP TESTS
  task automatic run_gaps_test(string name, longint length, output bit found);
    found = 1'b1;
    case (name)
      "throttle_change": test_throttle_change();
      "layer_noise": test_layer_noise(length);
      "accept_order": test_accept_order();
      default: found = 1'b0;
    endcase
  endtask

  // THROTTLE SETTINGS IN FLIGHT
  localparam int ProbeColumn = 77;
  localparam int ProbeTolerance = 3;  // read spacing plus one

  // Rising edges of the column lines in the last cycles, as the model sampled them
  localparam int EdgeHistory = 16;
  bit [NumCols-1:0] column_edges[EdgeHistory];

  always @(negedge clk)
    if (model != null && model.now >= 0)
      column_edges[model.now%EdgeHistory] = model.or_history[0] & ~model.or_history[1];

  // The model counts no edges while its phase is unknown. The edges since the margin before the new
  // boundary may belong to either interval, so they go into the zone count.
  function automatic void throttle_rearm(longint boundary);
    model.set_throttle_phase(boundary);
    for (int c = 0; c < NumCols; c++) begin
      int count = 0;
      for (longint t = boundary - ThrottleMargin; t <= model.now; t++)
        count += int'(column_edges[t%EdgeHistory][c]);
      model.edges_zone[c] = count;
    end
  endfunction

  task automatic write_throttle(int interval, int count);
    chip_config.throttle_interval = interval;
    chip_config.throttle_count = count;
    config_write(ThrottleAddr);
  endtask

  // One more edge than the count, each a one-cycle pulse.
  task automatic probe_burst(int count);
    for (int i = 0; i <= count; i++) begin
      u_matrix.pulse(ProbeColumn, 1);
      cycles(3);
    end
  endtask

  // Reads the probe column's THROTTLED bit until it shows value, and gives the cycle in which the
  // showing read was sampled, or -1 once the limit has passed.
  task automatic probe_wait(bit value, longint limit, output longint seen);
    logic [ApbDataW-1:0] data;
    seen = -1;
    while (current() <= limit) begin
      longint sample = current();
      apb_read(ThrottledAddr + 12'(4 * (ProbeColumn / 32)), data);
      if (data[ProbeColumn%32] == value) begin
        seen = sample;
        return;
      end
    end
  endtask

  // The probe column rests after its burst, so it is freed one interval after it was throttled.
  task automatic probe_release(longint rise, int interval);
    longint fall;
    probe_wait(1'b0, rise + interval + 4 * ThrottleMargin, fall);
    if (fall < 0 || fall - rise < interval - ProbeTolerance ||
        fall - rise > interval + ProbeTolerance)
      fail("throttle", model.now, $sformatf(
           "probe column throttled in cycle %0d and freed in cycle %0d, the interval is %0d",
           rise,
           fall,
           interval
           ));
  endtask

  task automatic throttle_checks(int count, int hot, ref int known, ref int hot_set,
                                 ref int hot_clear);
    for (int i = 0; i < count; i++) begin
      cycles(100 + rng.below(40));
      check_throttled(hot, known, hot_set, hot_clear);
      if (i % 8 == 3) plan_accept(current() + 1);
    end
  endtask

  // The probe burst comes right after a boundary and before the write, so its edges all belong to
  // the interval in which the write falls. That interval ends no later than its old end or one new
  // interval after the write, whichever is later, and the probe is throttled from then on.
  task automatic change_interval(int interval, int new_interval, int count);
    longint phase = model.throttle_phase;
    longint boundary = phase + ((current() - phase) / interval + 1) * interval;
    longint old_next = boundary + interval;
    longint write_cycle;
    longint latest;
    longint rise;
    logic [ApbDataW-1:0] data;
    until_cycle(boundary + 2 * ThrottleMargin);
    probe_burst(count);
    cycles(rng.below(int'(old_next - 80 - current())));
    apb_read(ThrottledAddr + 12'(4 * (ProbeColumn / 32)), data);
    if (data[ProbeColumn%32])
      fail("throttle", model.now, "probe column throttled before the end of its burst's interval");
    write_throttle(new_interval, count);
    write_cycle = model.now;
    model.change_throttle_interval(new_interval);
    latest = old_next > write_cycle + new_interval ? old_next : write_cycle + new_interval;
    probe_wait(1'b1, latest + 2 * ThrottleMargin, rise);
    $display(
        "  throttle: interval %0d to %0d in cycle %0d, old boundary %0d, probe throttled in cycle %0d",
        interval, new_interval, write_cycle, old_next, rise);
    if (rise < 0) begin
      fail("throttle", model.now, $sformatf(
           "interval changed from %0d to %0d in cycle %0d: probe column not throttled by cycle %0d",
           interval,
           new_interval,
           write_cycle,
           latest + 2 * ThrottleMargin
           ));
      return;
    end
    throttle_rearm(rise);
    probe_release(rise, new_interval);
  endtask

  task automatic test_throttle_change();
    int intervals[4] = '{800, 1300, 500, 700};
    int counts[4] = '{8, 12, 5, 9};
    int interval = intervals[0];
    int count = counts[0];
    int hot = 200;
    int known = 0;
    int hot_set = 0;
    int hot_clear = 0;
    int warm = 0;
    tb_config_t setup = base_config();
    longint rise = -1;
    column_rng = new(longint'(seed) * 13 + 7);
    u_matrix.set_traffic(2.0e6, 40, 0.0, 0.0);
    u_serdes.set_ready(100, 4);
    setup.throttle_enable = 1'b0;
    setup.throttle_interval = interval;
    setup.throttle_count = count;
    setup.col_mask[ProbeColumn] = 1'b0;
    setup.col_mask[hot] = 1'b0;
    program_config(setup);
    wait_live();

    // ENABLE AND FIRST PHASE
    chip_config.throttle_enable = 1'b1;
    config_write(CtrlAddr);
    for (int attempt = 0; attempt < 3 && rise < 0; attempt++) begin
      probe_burst(count);
      probe_wait(1'b1, current() + interval + 2 * ThrottleMargin, rise);
    end
    if (rise < 0) begin
      fail("throttle", model.now, "probe column never shown throttled after three bursts");
      return;
    end
    throttle_rearm(rise);
    probe_release(rise, interval);

    // COLUMN ACTIVITY
    // Warm columns sit around the ratios of count to interval used below.
    column_period[hot] = 20;
    while (warm < 12) begin
      int col = rng.below(NumCols);
      if (col == hot || col == ProbeColumn || column_rate[col] > 0.0 || chip_config.col_mask[col])
        continue;
      column_rate[col] = 0.004 + 0.001 * real'(warm);
      warm++;
    end
    for (int col = 0; col < NumCols; col++)
      if (column_rate[col] == 0.0 && col != hot && col != ProbeColumn)
        column_rate[col] = 0.03 / NumCols;
    column_activity = 1'b1;
    throttle_checks(30, hot, known, hot_set, hot_clear);

    // CHANGES
    for (int step = 1; step < 7; step++) begin
      int index = (step + 1) / 2;
      if (step % 2 == 1) begin
        cycles(rng.below(interval));
        $display("  throttle: count %0d to %0d in cycle %0d", count, counts[index], current());
        write_throttle(interval, counts[index]);
        model.keep_throttle_count(count);
        count = counts[index];
      end else begin
        change_interval(interval, intervals[index], count);
        interval = intervals[index];
      end
      throttle_checks(4 * interval / 120 + 6, hot, known, hot_set, hot_clear);
    end

    // HOT COLUMN STOPS
    column_period[hot] = 0;
    throttle_checks(20, hot, known, hot_set, hot_clear);
    column_activity = 1'b0;
    $display("  throttle: %0d column states compared, hot column throttled %0d and free %0d times",
             known, hot_set, hot_clear);
    if (hot_set < 20 || hot_clear < 3)
      fail("test", model.now, "the hot column was not seen both throttled and free");
    drain();
  endtask

  // LAYER NOISE IN MASTER MODE
  // Every coincidence that the sampled layer lines make is judged here. Where the specification
  // leaves the outcome open, the branch splits, and each accept_o edge or its absence removes the
  // branches that disagree.
  localparam int VetoMargin = 8;  // cycles around a busy change in which a veto may go either way
  localparam int BranchLimit = 64;

  class gap_branch;
    longint last_taken = -100000;
    longint taken;
    longint vetoes;
    longint due[$];

    function gap_branch copy();
      gap_branch twin = new;
      twin.last_taken = last_taken;
      twin.taken = taken;
      twin.vetoes = vetoes;
      twin.due = due;
      return twin;
    endfunction

    function bit same(gap_branch other);
      return last_taken == other.last_taken && vetoes == other.vetoes && due == other.due;
    endfunction
  endclass

  bit noise_on;
  int noise_stretch;
  int noise_layers;
  int noise_dead;
  int noise_latency;
  logic [NumLayers-1:0] noise_enable = '0;
  gap_branch branches[$];
  longint noise_cycle = -1;
  logic [NumLayers-1:0] layer_last;
  longint layer_rise[NumLayers] = '{default: -100000};
  bit group_last;
  longint coinc_seen[$];
  bit busy_history[longint];
  bit accept_last;
  longint noise_coincidences;
  longint noise_splits;
  longint noise_announced[longint];

  function automatic bit layer_group(logic [NumLayers-1:0] stretched);
    for (int l = 0; l + noise_layers <= NumLayers; l++) begin
      bit all = 1'b1;
      for (int m = l; m < l + noise_layers; m++) all &= stretched[m];
      if (all) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Busy is answered AnswerYes if busy_o or ext_busy_i was high throughout the margin around the
  // cycle, AnswerNo if both were low throughout.
  function automatic answer_e busy_around(longint at);
    bit any_high = 1'b0;
    bit all_high = 1'b1;
    for (longint c = at - VetoMargin; c <= at + VetoMargin; c++) begin
      bit high = busy_history.exists(c) && busy_history[c];
      any_high |= high;
      all_high &= high;
    end
    return all_high ? AnswerYes : any_high ? AnswerMaybe : AnswerNo;
  endfunction

  function automatic void decide(longint at);
    answer_e busy_state = busy_around(at);
    gap_branch next[$];
    noise_coincidences++;
    foreach (branches[i]) begin
      gap_branch b = branches[i];
      longint since = at - b.last_taken;
      bit may_veto = busy_state != AnswerNo || since <= noise_dead;
      bit may_take = busy_state != AnswerYes && since >= noise_dead;
      if (may_veto && may_take) begin
        gap_branch twin = b.copy();
        twin.vetoes++;
        next.push_back(twin);
        noise_splits++;
      end
      if (may_take) begin
        b.last_taken = at;
        b.taken++;
        b.due.push_back(at + BinCycles * noise_latency);
        if (!noise_announced.exists(at + BinCycles * noise_latency)) begin
          noise_announced[at+BinCycles*noise_latency] = 1'b1;
          model.expect_master(at + BinCycles * noise_latency, noise_latency, 1'b1);
        end
      end else begin
        b.vetoes++;
      end
      next.push_back(b);
    end
    branches.delete();
    foreach (next[i]) begin
      bit twin = 1'b0;
      foreach (branches[j]) twin |= branches[j].same(next[i]);
      if (!twin) branches.push_back(next[i]);
    end
    if (branches.size() > BranchLimit) begin
      fail("layers", at, $sformatf(
           "%0d open outcomes, more than the judge follows", branches.size()));
      while (branches.size() > 1) void'(branches.pop_back());
    end
  endfunction

  // An accept_o edge must be due in a branch, and a branch whose due cycle passes without one
  // drops.
  function automatic void observe(bit rise);
    gap_branch kept[$];
    foreach (branches[i]) begin
      gap_branch b = branches[i];
      bit keep = 1'b1;
      if (b.due.size() > 0 && b.due[0] == noise_cycle) begin
        keep = rise;
        if (rise) void'(b.due.pop_front());
      end else if (rise) begin
        keep = 1'b0;
      end
      if (keep) kept.push_back(b);
    end
    if (kept.size() == 0) begin
      if (rise) fail("layers", noise_cycle, "accept_o rose where no allowed outcome has an accept");
      else fail("layers", noise_cycle, "accept_o stayed low where every allowed outcome has one");
      // carry on from the first branch, taking the chip's outcome for this cycle
      foreach (branches[i]) begin
        if (branches[i].due.size() > 0 && branches[i].due[0] == noise_cycle)
          void'(branches[i].due.pop_front());
        if (rise) branches[i].taken++;
      end
      while (branches.size() > 1) void'(branches.pop_back());
      return;
    end
    branches = kept;
  endfunction

  always @(posedge clk) begin
    logic [NumLayers-1:0] stretched;
    bit group;
    noise_cycle++;
    busy_history[noise_cycle] = busy || ext_busy;
    if (busy_history.exists(noise_cycle - 64)) busy_history.delete(noise_cycle - 64);
    for (int l = 0; l < NumLayers; l++) begin
      if (layer_or[l] && !layer_last[l]) layer_rise[l] = noise_cycle;
      stretched[l] = noise_enable[l] && noise_cycle - layer_rise[l] < noise_stretch;
    end
    layer_last = layer_or;
    group = noise_on && layer_group(stretched);
    if (group && !group_last) coinc_seen.push_back(noise_cycle);
    group_last = group;
    while (coinc_seen.size() > 0 && coinc_seen[0] + VetoMargin <= noise_cycle)
      decide(coinc_seen.pop_front());
    if (noise_on || branches.size() > 0) observe(accept_out && !accept_last);
    accept_last = accept_out;
  end

  // Settings are changed only while the lines rest and no coincidence is pending.
  task automatic noise_settings(int stretch, int layers, int dead, logic [NumLayers-1:0] enable);
    u_layers.set_noise(0.0);
    cycles(1100);
    noise_on = 1'b0;
    set_coinc(stretch, layers, dead);
    chip_config.layer_enable = enable;
    config_write(CtrlAddr);
    cycles(40);
    noise_stretch = stretch;
    noise_layers = layers;
    noise_dead = dead;
    noise_enable = enable;
    noise_on = 1'b1;
  endtask

  // Particles over one to four layers, some through disabled layers, on top of random pulses on
  // every line, with ext_busy_i raised once.
  task automatic noise_round(longint length, real noise_rate);
    longint stop = current() + length;
    longint busy_from = current() + length / 3 + rng.below(int'(length / 3));
    longint busy_to = busy_from + rng.range(100, 600);
    u_layers.set_noise(noise_rate);
    while (current() < stop) begin
      @(negedge clk);
      if (current() == busy_from) ext_busy = 1'b1;
      if (current() == busy_to) ext_busy = 1'b0;
      if (rng.chance(1.0 / 700.0)) begin
        int count = rng.range(1, 4);
        void'(u_layers.particle(rng.range(0, NumLayers - count), count, current() + 2, 2));
      end
    end
    ext_busy = 1'b0;
  endtask

  task automatic test_layer_noise(longint length);
    gap_branch start = new;
    longint round_length = length / 4;
    if (round_length < 5000) round_length = 5000;
    u_matrix.set_traffic(4.0e6, 40, 0.0, 0.0);
    u_serdes.set_ready(100, 4);
    u_layers.set_shape(2, 12, 2);
    program_config(master_config(40, 4, 50));
    noise_latency = 40;
    branches.push_back(start);
    wait_live();

    noise_settings(8, 3, 16, '1);
    noise_round(round_length, 3.0e6);
    noise_settings(4, 2, 120, 16'hF7BF);
    noise_round(round_length, 1.5e6);
    noise_settings(16, 4, 300, '1);
    noise_round(round_length, 6.0e6);
    noise_settings(12, 3, 8, 16'hFEFF);
    noise_round(round_length, 4.0e6);
    u_layers.set_noise(0.0);
    cycles(1100);
    noise_on = 1'b0;
    until_cycle(noise_cycle + BinCycles * noise_latency + 40);

    if (branches.size() == 0) begin
      fail("layers", model.now, "no outcome left");
      return;
    end
    foreach (branches[i])
      if (branches[i].vetoes != branches[0].vetoes || branches[i].due.size() != 0)
        fail("layers", model.now, "outcomes still open after the last accept was due");
    expected_vetoes = int'(branches[0].vetoes);
    $display(
        "  layer noise: %0d coincidences, %0d taken, %0d vetoed, %0d open outcomes, %0d accept_o edges",
        noise_coincidences, branches[0].taken, branches[0].vetoes, noise_splits,
        model.master_matched);
    if (branches[0].taken < 20 || branches[0].vetoes < 5)
      fail("test", model.now, "too few accepts or vetoes to judge the coincidence logic");
    drain();
  endtask

  // ACCEPTS NEAR A SYNC AND A TRIGGER WRITE
  // An accept sampled within 4 cycles of a sync or of a trigger write may fall on either side of
  // it.
  // Each such accept is kept here with the outcomes that the specification allows, and the first
  // header words of its frame pick one of them before the model checks the frame.
  localparam int OrderBand = 4;

  typedef struct {
    int number;
    int latency;
    int window;
    bit [WindowLimit-1:0] lost_certain;
    bit [WindowLimit-1:0] lost_possible;
    bit [WindowLimit-1:0] sync_late;
    bit sync_trunc;
    bit late_open;
  } outcome_t;

  class gap_order;
    tb_event e;
    bit by_sync;  // else by a trigger write
    int offset;  // accept cycle minus sync or write cycle
    outcome_t outcome[2];  // before and after
    bit allowed[2];
    int chosen = -1;
  endclass

  gap_order orders[$];
  string order_seen[string];  // offsets per cause and side

  function automatic outcome_t outcome_of(tb_event e);
    outcome_t o;
    o.number = int'(e.number);
    o.latency = e.latency;
    o.window = e.window;
    o.lost_certain = e.lost_certain;
    o.lost_possible = e.lost_possible;
    o.sync_late = e.sync_late;
    o.sync_trunc = e.sync_trunc;
    o.late_open = 1'b0;
    return o;
  endfunction

  function automatic void apply_outcome(tb_event e, outcome_t o);
    int accept_bin = (e.end_bin + e.latency) & 8'hFF;
    e.number = o.number;
    e.latency = o.latency;
    e.window = o.window;
    e.end_abs = e.accept_abs - o.latency;
    e.end_bin = (accept_bin - o.latency) & 8'hFF;
    e.lost_certain = o.lost_certain;
    e.lost_possible = o.lost_possible;
    e.sync_late = o.sync_late;
    e.sync_trunc = o.sync_trunc;
    if (o.late_open)
      for (int k = 0; k < o.window; k++) model.get_bin(e.end_abs - k).late_possible = 1'b1;
  endfunction

  function automatic tb_event accepted_at(longint cycle);
    foreach (model.pending[i]) if (model.pending[i].accept_cycle == cycle) return model.pending[i];
    fail("test", model.now, $sformatf("no accept registered in cycle %0d", cycle));
    return null;
  endfunction

  // Moves the events accepted after the sync along when the open accept changes sides.
  function automatic void renumber_after(gap_order r, int step);
    bit behind = 1'b0;
    foreach (model.pending[i]) begin
      if (behind) model.pending[i].number = (model.pending[i].number + step) & 16'hFFFF;
      if (model.pending[i] == r.e) behind = 1'b1;
    end
    model.event_count += step;
  endfunction

  function automatic string side_name(int side);
    if (side == 0) return "before";
    return "after";
  endfunction

  function automatic string cause_name(bit by_sync);
    if (by_sync) return "sync";
    return "trigger write";
  endfunction

  function automatic void judge_frame(tb_frame f);
    gap_order r;
    int side = -1;
    int current_side;
    if (orders.size() == 0 || model.pending.size() == 0 || model.pending[0] != orders[0].e) return;
    r = orders.pop_front();
    current_side = r.outcome[1].number == int'(r.e.number) && r.outcome[1].window == r.e.window &&
        r.outcome[1].latency == r.e.latency ? 1 : 0;
    for (int s = 0; s < 2; s++) begin
      int accept_bin = (r.e.end_bin + r.e.latency) & 8'hFF;
      bit match;
      if (r.by_sync) match = int'(f.head0.event_num) == r.outcome[s].number;
      else
        match = int'(f.head1.end_bin) == ((accept_bin - r.outcome[s].latency) & 8'hFF) &&
            int'(f.head1.window) == r.outcome[s].window;
      if (match && (side < 0 || s == current_side)) side = s;
    end
    // The model reports a frame that fits neither side. A window that takes L from one side and W
    // from the other is named here as well.
    if (side < 0) begin
      int accept_bin = (r.e.end_bin + r.e.latency) & 8'hFF;
      for (int s = 0; s < 2 && !r.by_sync; s++)
        if (int'(f.head1.end_bin) == ((accept_bin - r.outcome[s].latency) & 8'hFF) &&
            int'(f.head1.window) == r.outcome[1-s].window)
          fail("order", model.now, $sformatf(
               "accept %0d cycles from the trigger write took L = %0d from %s it and W = %0d from %s it",
               r.offset,
               r.outcome[s].latency,
               side_name(s),
               r.outcome[1-s].window,
               side_name(1 - s)
               ));
      return;
    end
    if (!r.allowed[side]) begin
      fail("order", model.now, $sformatf(
           "event of the accept %0d cycles from the %s came %s it, allowed only %0d cycles or closer",
           r.offset,
           cause_name(r.by_sync),
           side_name(side),
           OrderBand
           ));
      return;
    end
    r.chosen = side;
    order_seen[{cause_name(r.by_sync), ", ", side_name(side)}] = {
      order_seen[{cause_name(r.by_sync), ", ", side_name(side)}], $sformatf(" %0d", r.offset)
    };
    if (side != current_side) begin
      if (r.by_sync) renumber_after(r, side == 1 ? 1 : -1);
      apply_outcome(r.e, r.outcome[side]);
    end
  endfunction

  tb_frame judged_frame;

  always @(negedge clk) begin
    if (model != null && model.frame != null && model.frame_state == FrameBody &&
        model.frame != judged_frame) begin
      judged_frame = model.frame;
      judge_frame(model.frame);
    end
    if (model != null && orders.size() > 0) begin
      bit waiting;
      waiting = 1'b0;
      foreach (model.pending[i]) waiting |= model.pending[i] == orders[0].e;
      if (!waiting) begin
        fail("order", model.now, $sformatf(
             "the accept %0d cycles from a %s left without a frame that fits either order",
             orders[0].offset,
             cause_name(orders[0].by_sync)
             ));
        void'(orders.pop_front());
      end
    end
  end

  function automatic void note_sync_order(longint accept_cycle, longint sync_cycle,
                                          int number_before);
    gap_order r = new;
    tb_event e = accepted_at(accept_cycle);
    int model_side = accept_cycle >= sync_cycle + 3 ? 1 : 0;
    if (e == null) return;
    r.e = e;
    r.by_sync = 1'b1;
    r.offset = int'(accept_cycle - sync_cycle);
    r.allowed[0] = r.offset <= OrderBand;
    r.allowed[1] = r.offset >= -OrderBand;
    r.outcome[model_side] = outcome_of(e);
    // before: the sync finds the event pending, so its bins may be cut and those within the
    // horizon are late
    if (model_side == 1) begin
      r.outcome[0] = outcome_of(e);
      r.outcome[0].number = number_before;
      r.outcome[0].lost_certain = '0;
      r.outcome[0].lost_possible = '1;
      r.outcome[0].sync_trunc = 1'b1;
      // E then lies in the new time base, where the specification gives no horizon for the sync
      r.outcome[0].sync_late = '0;
      r.outcome[0].late_open = 1'b1;
    end else begin
      // after: a window wholly in the quarantine of the new count
      r.outcome[1] = outcome_of(e);
      r.outcome[1].number = 0;
      r.outcome[1].lost_certain = '1;
      r.outcome[1].lost_possible = '0;
      r.outcome[1].sync_trunc = 1'b0;
      r.outcome[1].sync_late = '0;
    end
    for (int s = 0; s < 2; s++) begin
      r.outcome[s].lost_certain &= WindowLimit'((1 << e.window) - 1);
      r.outcome[s].lost_possible &= WindowLimit'((1 << e.window) - 1);
    end
    orders.push_back(r);
  endfunction

  function automatic void note_write_order(longint accept_cycle, longint write_cycle,
                                           int latency_before, int window_before, int latency_after,
                                           int window_after);
    gap_order r = new;
    tb_event e = accepted_at(accept_cycle);
    if (e == null) return;
    r.e = e;
    r.by_sync = 1'b0;
    r.offset = int'(accept_cycle - write_cycle);
    r.allowed[0] = r.offset <= OrderBand;
    r.allowed[1] = r.offset >= -OrderBand;
    for (int s = 0; s < 2; s++) begin
      r.outcome[s] = outcome_of(e);
      r.outcome[s].latency = s == 0 ? latency_before : latency_after;
      r.outcome[s].window = s == 0 ? window_before : window_after;
      r.outcome[s].lost_certain = '0;
      r.outcome[s].lost_possible = '0;
      for (int k = 0; k < r.outcome[s].window; k++) begin
        longint bin_index = e.accept_abs - r.outcome[s].latency - k;
        case (model.live(bin_index, e.accept_abs - bin_index))
          AnswerNo: r.outcome[s].lost_certain[k] = 1'b1;
          AnswerMaybe: r.outcome[s].lost_possible[k] = 1'b1;
          default: ;
        endcase
      end
    end
    orders.push_back(r);
  endfunction

  task automatic test_accept_order();
    int latencies[2] = '{50, 62};
    int windows[2] = '{4, 7};
    int setting = 0;
    u_matrix.set_traffic(5.0e6, 40, 0.0, 0.0);
    u_serdes.set_ready(100, 4);
    program_config(base_config(latencies[0], windows[0], 50));
    wait_live();
    model.order_open = 1'b1;

    // SYNC
    for (int offset = -8; offset <= 8; offset++) begin
      longint first_cycle;
      longint sync_cycle;
      longint accept_cycle;
      longint sync_abs;
      tb_event first;
      while (model.pending.size() > 0 || orders.size() > 0) @(negedge clk);
      wait_live();
      first_cycle = current() + 2;
      plan_accept(first_cycle);
      sync_cycle = current() + 60;
      accept_cycle = sync_cycle + offset;
      until_cycle(first_cycle + 1);
      first = accepted_at(first_cycle);
      plan_accept(accept_cycle);
      until_cycle(sync_cycle);
      sync_pulse();
      sync_abs = model.abs_bin;
      until_cycle((accept_cycle > sync_cycle ? accept_cycle : sync_cycle) + 4);
      if (first != null) note_sync_order(accept_cycle, sync_cycle, int'(first.number) + 1);
      // a live accept after the quarantine continues the numbering
      until_bin(sync_abs + model.quarantine + model.latency + model.window + 2);
      plan_accept(current() + 1);
      cycles(20);
    end
    while (model.pending.size() > 0 || orders.size() > 0) @(negedge clk);
    wait_live();

    // TRIGGER WRITE
    // Each offset is run once in each direction of the change.
    for (int round = 0; round < 66; round++) begin
      int offset = round / 2 - 16;
      longint write_cycle = current() + 30;
      longint accept_cycle = write_cycle + offset;
      int next = 1 - setting;
      plan_accept(accept_cycle);
      chip_config.latency = latencies[next];
      chip_config.window = windows[next];
      until_cycle(write_cycle - 1);
      config_write(TriggerAddr);
      if (model.now != write_cycle)
        fail("test", model.now, $sformatf("trigger write not answered in cycle %0d", write_cycle));
      until_cycle((accept_cycle > write_cycle ? accept_cycle : write_cycle) + 2);
      note_write_order(accept_cycle, write_cycle, latencies[setting], windows[setting],
                       latencies[next], windows[next]);
      setting = next;
      cycles(120 + rng.below(60));
    end
    drain();
    model.order_open = 1'b0;
    if (orders.size() != 0)
      fail("test", model.now, $sformatf("%0d open accepts never framed", orders.size()));
    foreach (order_seen[key]) $display("  accept order, %s at offsets%s", key, order_seen[key]);
  endtask
