  // GAP TESTS
  task automatic run_gaps_test(string name, longint length, output bit found);
    found = 1'b1;
    case (name)
      "throttle_change": test_throttle_change();
      "layer_noise": test_layer_noise(length);
      "accept_order": test_accept_order();
      "late_change_accept": test_late_change_accept();
      "master_write_order": test_master_write_order();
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

  // One more edge than the count, each pulse as short as the line rules allow.
  task automatic probe_burst(int count);
    for (int i = 0; i <= count; i++) begin
      u_matrix.pulse(ProbeColumn, LinePulseMin);
      cycles(2 * LinePulseMin);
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
  longint short_busy_pulses;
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
  // every line, with ext_busy_i raised once for 100 to 600 cycles and in short pulses of 1 to 8.
  task automatic noise_round(longint length, real noise_rate);
    longint stop = current() + length;
    longint busy_from = current() + length / 3 + rng.below(int'(length / 3));
    longint busy_to = busy_from + rng.range(100, 600);
    longint short_to = -1;
    u_layers.set_noise(noise_rate);
    while (current() < stop) begin
      @(negedge clk);
      if (current() == busy_from) ext_busy = 1'b1;
      if (current() == busy_to) ext_busy = 1'b0;
      if (current() == short_to) ext_busy = 1'b0;
      if (!ext_busy && current() < busy_from - 20 && line_rng.chance(1.0 / 2500.0)) begin
        ext_busy = 1'b1;
        short_to = current() + line_rng.range(1, 8);
        short_busy_pulses++;
      end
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
    u_layers.set_shape(1, 12, 2);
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
        "  layer noise: %0d coincidences, %0d taken, %0d vetoed, %0d open outcomes, %0d accept_o edges, %0d short ext_busy_i pulses",
        noise_coincidences, branches[0].taken, branches[0].vetoes, noise_splits,
        model.master_matched, short_busy_pulses);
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
    int late_limit;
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
    int chosen = -1;  // 2 while the frame leaves the side open
  endclass

  gap_order orders[$];
  string order_seen[string];  // offsets per cause and side

  function automatic outcome_t outcome_of(tb_event e);
    outcome_t o;
    o.number = int'(e.number);
    o.latency = e.latency;
    o.window = e.window;
    o.late_limit = e.late_limit;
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
    e.late_limit = o.late_limit;
    e.end_abs = e.accept_abs - o.latency;
    e.end_bin = (accept_bin - o.latency) & 8'hFF;
    e.lost_certain = o.lost_certain;
    e.lost_possible = o.lost_possible;
    e.sync_late = o.sync_late;
    e.sync_trunc = o.sync_trunc;
    if (o.late_open)
      for (int k = 0; k < o.window; k++) begin
        tb_bin b = model.get_bin(e.end_abs - k);
        b.late_possible = 1'b1;
        b.late_forced = 1'b1;
      end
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
    bit fits[2];
    if (orders.size() == 0 || model.pending.size() == 0 || model.pending[0] != orders[0].e) return;
    r = orders.pop_front();
    current_side = r.outcome[1].number == int'(r.e.number) && r.outcome[1].window == r.e.window &&
        r.outcome[1].latency == r.e.latency ? 1 : 0;
    for (int s = 0; s < 2; s++) begin
      int accept_bin = (r.e.end_bin + r.e.latency) & 8'hFF;
      if (r.by_sync) fits[s] = int'(f.head0.event_num) == r.outcome[s].number;
      else
        fits[s] = int'(f.head1.end_bin) == ((accept_bin - r.outcome[s].latency) & 8'hFF) &&
            int'(f.head1.window) == r.outcome[s].window;
    end
    // A write that keeps L and W gives both sides the same header. The side is then known only
    // outside the band, and inside it the lower late limit stays in force for the model.
    if (fits[0] && fits[1]) begin
      if (r.allowed[0] && r.allowed[1]) begin
        r.chosen = 2;
        order_seen[{cause_name(r.by_sync), ", open"}] = {
          order_seen[{cause_name(r.by_sync), ", open"}], $sformatf(" %0d", r.offset)
        };
        note_close(r);
        return;
      end
      side = r.allowed[0] ? 0 : 1;
    end else if (fits[0]) begin
      side = 0;
    end else if (fits[1]) begin
      side = 1;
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
    if (r.outcome[0].late_limit != r.outcome[1].late_limit) begin
      r.e.late_limit = r.outcome[side].late_limit;
      model.rejudge(r.e);
      note_close(r);
    end
  endfunction

  // READ AFTER THE CLOSE
  // An event is read only after its window has closed, so no hit word of its frame can reach the
  // link before the tick at which the age of E passes its late limit.
  tb_event close_event;
  longint close_abs;
  longint close_checked;

  function automatic void note_close(gap_order r);
    close_event = r.e;
    close_abs = r.e.end_abs + r.e.late_limit + 1;
  endfunction

  tb_frame judged_frame;

  always @(negedge clk) begin
    if (model != null && model.frame != null && model.frame_state == FrameBody &&
        model.frame != judged_frame) begin
      judged_frame = model.frame;
      close_event  = null;
      judge_frame(model.frame);
    end
    if (model != null && close_event != null && model.frame == judged_frame &&
        model.frame.hits.size() > 0) begin
      close_checked++;
      if (model.abs_bin < close_abs)
        fail("order", model.now, $sformatf(
             "event %0d sent a hit word at E age %0d, its late limit %0d has not passed",
             close_event.number,
             model.abs_bin - close_event.end_abs,
             close_event.late_limit
             ));
      close_event = null;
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

  function automatic gap_order note_write_order(longint accept_cycle, longint write_cycle,
                                                int latency_before, int window_before,
                                                int latency_after, int window_after,
                                                int late_before = -1, int late_after = -1);
    gap_order r = new;
    tb_event e = accepted_at(accept_cycle);
    if (e == null) return null;
    r.e = e;
    r.by_sync = 1'b0;
    r.offset = int'(accept_cycle - write_cycle);
    r.allowed[0] = r.offset <= OrderBand;
    r.allowed[1] = r.offset >= -OrderBand;
    for (int s = 0; s < 2; s++) begin
      r.outcome[s] = outcome_of(e);
      r.outcome[s].latency = s == 0 ? latency_before : latency_after;
      r.outcome[s].window = s == 0 ? window_before : window_after;
      if (late_before >= 0) r.outcome[s].late_limit = s == 0 ? late_before : late_after;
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
    // Until the frame shows the side, the model takes the lower late limit of the allowed sides,
    // which allows every hit that the earlier close could make late.
    if (r.allowed[0] && r.allowed[1])
      e.late_limit = r.outcome[0].late_limit < r.outcome[1].late_limit ? r.outcome[0].late_limit :
          r.outcome[1].late_limit;
    else e.late_limit = r.outcome[r.allowed[0] ? 0 : 1].late_limit;
    orders.push_back(r);
    return r;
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
      void'(note_write_order(accept_cycle, write_cycle, latencies[setting], windows[setting],
                             latencies[next], windows[next]));
      setting = next;
      cycles(120 + rng.below(60));
    end
    drain();
    model.order_open = 1'b0;
    if (orders.size() != 0)
      fail("test", model.now, $sformatf("%0d open accepts never framed", orders.size()));
    foreach (order_seen[key]) $display("  accept order, %s at offsets%s", key, order_seen[key]);
  endtask

  // LATE LIMIT CHANGED NEXT TO AN ACCEPT
  // Each round writes a new late limit from 8 cycles before to 8 cycles after an accept, raised and
  // lowered in turn. Three writes in four also change W, so the frame header shows which side of
  // the write the accept fell on, and its late limit must come from the same side.
  localparam int LateRounds = 34;
  localparam int LateLatency = 30;

  typedef struct {
    longint at;
    longint bin_abs;
  } aged_hit_t;

  // Directed hits go out in time order, because a region serves its directed hits in the order sent.
  function automatic void plan_aged(ref aged_hit_t plan[$], input longint bin_abs, input int age);
    aged_hit_t item;
    int index = plan.size();
    item.bin_abs = bin_abs;
    item.at = model.cycle_of(bin_abs + age, rng.range(0, 3)) - CapLatency;
    while (index > 0 && plan[index-1].at > item.at) index--;
    plan.insert(index, item);
  endfunction

  task automatic test_late_change_accept();
    int limit = 25;
    int window = 3;
    int offsets[2][$];
    gap_order rounds[$];
    bit raising[$];
    int between_hits = 0;
    int raised_taken = 0;
    u_matrix.set_traffic(3.0e6, 40, 0.05, 0.0);
    u_serdes.set_ready(100, 4);
    program_config(base_config(LateLatency, window, limit));
    wait_live();
    model.order_open = 1'b1;

    // every offset once in each direction, in random order
    for (int direction = 0; direction < 2; direction++) begin
      for (int offset = -8; offset <= 8; offset++) offsets[direction].push_back(offset);
      offsets[direction].shuffle();
    end

    for (int round = 0; round < LateRounds; round++) begin
      bit raise = round % 2 == 0;
      int offset = offsets[round%2].pop_front();
      bit shows_side = (round / 2) % 4 != 3;
      int next_limit;
      int next_window = window;
      int low;
      int high;
      int widest;
      longint end_abs = model.abs_bin + 10;
      longint accept_cycle = model.cycle_of(end_abs + LateLatency, rng.range(1, 6));
      longint write_cycle = accept_cycle - offset;
      aged_hit_t plan[$];
      gap_order r;

      if (raise) next_limit = round % 8 == 0 ? 100 : rng.range(limit + 25, 100);
      else next_limit = round % 8 == 1 ? 25 : rng.range(25, limit - 25);
      if (shows_side) while (next_window == window) next_window = rng.range(1, 6);
      low = limit < next_limit ? limit : next_limit;
      high = limit < next_limit ? next_limit : limit;
      widest = window > next_window ? window : next_window;

      // stored before the accept, between the two limits after the write, and beyond both
      // Only every other bin gets hits beyond both limits, so that a raised limit taken by the
      // accept leaves the other bins without a late flag.
      for (int k = 0; k < widest; k++) begin
        int first_between = low + 3 > LateLatency + k + 3 ? low + 3 : LateLatency + k + 3;
        repeat (2) plan_aged(plan, end_abs - k, rng.range(2, 18));
        if (first_between <= high - 3)
          repeat (3) begin
            plan_aged(plan, end_abs - k, rng.range(first_between, high - 3));
            between_hits++;
          end
        if (high + 3 <= 124 && k % 2 == 1) plan_aged(plan, end_abs - k, rng.range(high + 3, 124));
        plan_aged(plan, end_abs - k, rng.range(130, 140));
      end
      foreach (plan[i])
        void'(send(rng.below(NumCols), rng.below(NumRows), plan[i].bin_abs, rng.below(64),
                   plan[i].at, 1'b0));

      plan_accept(accept_cycle);
      chip_config.window = next_window;
      chip_config.late_limit = next_limit;
      until_cycle(write_cycle - 1);
      config_write(TriggerAddr);
      if (model.now != write_cycle)
        fail("test", model.now, $sformatf("trigger write not answered in cycle %0d", write_cycle));
      until_cycle((accept_cycle > write_cycle ? accept_cycle : write_cycle) + 2);
      r = note_write_order(accept_cycle, write_cycle, LateLatency, window, LateLatency, next_window,
                           limit, next_limit);
      if (r != null) begin
        rounds.push_back(r);
        raising.push_back(raise);
      end
      if (model.trace)
        $display("LATE round %0d: limit %0d to %0d, W %0d to %0d, accept %0d cycles from the write",
                 round, limit, next_limit, window, next_window, offset);
      window = next_window;
      limit = next_limit;
      until_bin(end_abs + 150);
    end
    drain();
    model.order_open = 1'b0;

    if (orders.size() != 0)
      fail("test", model.now, $sformatf("%0d open accepts never framed", orders.size()));
    foreach (order_seen[key]) $display("  late limit change, %s at offsets%s", key, order_seen[key]);
    // A raised limit taken by the accept is the case that makes every hit between the limits a
    // required one.
    foreach (rounds[i])
      if (raising[i] && rounds[i].chosen == 1) raised_taken++;
    $display(
        "  late limit change: %0d rounds, %0d hits between the limits, %0d raised limits taken by their accept, %0d hit words checked against the close, %0d of %0d window bins not late",
        rounds.size(), between_hits, raised_taken, close_checked,
        model.window_bins - model.late_bins, model.window_bins);
    if (rounds.size() != LateRounds || raised_taken < 3 || close_checked < LateRounds / 2)
      fail("test", model.now, "too few rounds reached the cases the test is for");
  endtask

  // MASTER MODE WRITE ORDER
  // Trigger, layer enable and mode writes around coincidences and around accept_o. A write within
  // CoincBand cycles of a completing edge may fall on either side of the coincidence, and one within
  // OrderBand cycles of accept_o on either side of the accept.
  localparam int CoincBand = 8;
  localparam int MasterLatencies[3] = '{25, 32, 40};

  longint master_rises[$];
  longint master_rise_last = -1;
  longint veto_low;
  longint veto_high;
  int pending_vetoes;  // coincidences planned in a pending change of L

  // W of a master accept is the W in force in the first cycle of accept_o. The side that its
  // coincidence alone would give is kept to count the accepts that tell the two apart.
  typedef struct {
    gap_order r;
    bit at_accept[2];
    bit at_coincidence[2];
  } window_reading_t;

  window_reading_t window_readings[$];
  int window_rounds[string];

  always @(negedge clk)
    if (model != null && model.master && model.accept_out_last && model.accept_out_run == 1 &&
        model.now != master_rise_last) begin
      master_rise_last = model.now;
      master_rises.push_back(model.now);
    end

  function automatic bit rose_at(longint cycle);
    foreach (master_rises[i]) if (master_rises[i] == cycle) return 1'b1;
    return 1'b0;
  endfunction

  // A particle over exactly three layers, so that disabling one of them breaks its coincidence. A
  // few hits go into the bins of the window that ends at its completing edge.
  function automatic longint order_particle(longint at, int first = -1);
    longint edge_cycle;
    longint edge_abs;
    int edge_phase;
    if (first < 0) first = rng.range(0, NumLayers - 3);
    edge_cycle = u_layers.particle(first, 3, at, 3);
    model.predict(edge_cycle, edge_abs, edge_phase);
    repeat (3) begin
      longint stamp = edge_abs - rng.below(3);
      void'(send(rng.below(NumCols), rng.below(NumRows), stamp, rng.below(64),
                 model.cycle_of(stamp + rng.range(3, 6), rng.below(BinCycles)), 1'b0));
    end
    return edge_cycle;
  endfunction

  task automatic veto_check(string what);
    logic [ApbDataW-1:0] value;
    cycles(16);
    apb_read(CntVetoAddr, value);
    if (value < veto_low || value > veto_high)
      fail("trigger", model.now, $sformatf(
           "%s: CNT_VETO reads %0d, expected %0d to %0d", what, value, veto_low, veto_high));
    veto_low  = value;
    veto_high = value;
  endtask

  function automatic void add_vetoes(int low, int high);
    veto_low  += low;
    veto_high += high;
  endfunction

  // Notes the accept of a coincidence with a W write near it. Only a write within OrderBand cycles
  // of the first cycle of accept_o may fall on either side. A W written with a new L takes effect
  // with the write like any other W, even while the L waits for a coincidence in flight.
  function automatic void note_window(longint edge_cycle, longint accept_cycle, longint write_cycle,
                                      int latency, int window_before, int window_after);
    window_reading_t item;
    item.r = note_write_order(accept_cycle, write_cycle, latency, window_before, latency,
                              window_after);
    if (item.r == null) return;
    item.at_accept[0] = accept_cycle - write_cycle <= OrderBand;
    item.at_accept[1] = accept_cycle - write_cycle >= -OrderBand;
    item.at_coincidence[0] = edge_cycle - write_cycle <= CoincBand;
    item.at_coincidence[1] = edge_cycle - write_cycle >= -CoincBand;
    for (int s = 0; s < 2; s++) item.r.allowed[s] = item.at_accept[s];
    window_readings.push_back(item);
  endfunction

  task automatic trigger_write(longint write_cycle, int latency, int window);
    chip_config.latency = latency;
    chip_config.window = window;
    until_cycle(write_cycle - 1);
    config_write(TriggerAddr);
    if (model.now != write_cycle)
      fail("test", model.now, $sformatf("trigger write not answered in cycle %0d", write_cycle));
  endtask

  function automatic int other_window(int window);
    int next = window;
    while (next == window) next = rng.range(1, 8);
    return next;
  endfunction

  // W alone, written near the coincidence or near accept_o, and a coincidence soon after the write,
  // which a write that keeps L must not veto.
  task automatic order_window_round(bit near_accept);
    int latency = chip_config.latency;
    int window = chip_config.window;
    int next_window = other_window(window);
    longint edge_cycle = order_particle(current() + 20);
    longint accept_cycle = edge_cycle + BinCycles * latency;
    longint write_cycle = near_accept ? accept_cycle + rng.range(-8, 8) :
        edge_cycle + rng.range(-12, 12);
    longint follow_start = write_cycle + CoincBand + 1 > edge_cycle + 30 ?
        write_cycle + CoincBand + 1 : edge_cycle + 30;
    longint follow_edge = order_particle(follow_start + rng.below(20));
    model.expect_master(accept_cycle, latency);
    model.expect_master(follow_edge + BinCycles * latency, latency);
    trigger_write(write_cycle, latency, next_window);
    until_cycle((accept_cycle > write_cycle ? accept_cycle : write_cycle) + 2);
    note_window(edge_cycle, accept_cycle, write_cycle, latency, window, next_window);
    until_cycle(follow_edge + BinCycles * latency + 40);
    window_rounds[near_accept ? "W near accept_o" : "W near the coincidence"]++;
    veto_check("W write");
  endtask

  // L and W, written before, at or after a coincidence, or near its accept_o. A coincidence in
  // flight holds the new L back and vetoes coincidences until its accept is due.
  task automatic order_latency_round(int variant);
    int latency = chip_config.latency;
    int window = chip_config.window;
    int next_latency = latency;
    int next_window = other_window(window);
    longint edge_cycle;
    longint old_accept;
    longint new_accept;
    longint write_cycle;
    longint follow_start;
    longint follow_edge;
    longint follow_accept;
    longint veto_start = -1;
    longint first_veto;
    longint last_veto;
    bit in_flight;
    bit write_first;
    bit follow_open = 1'b0;
    longint taken_accept = -1;
    int taken_latency;
    while (next_latency == latency) next_latency = MasterLatencies[rng.below(3)];

    edge_cycle = order_particle(current() + 20 + rng.below(8));
    old_accept = edge_cycle + BinCycles * latency;
    new_accept = edge_cycle + BinCycles * next_latency;
    case (variant)
      0: write_cycle = edge_cycle + rng.range(-16, -CoincBand - 1);
      1: write_cycle = edge_cycle + rng.range(-CoincBand, CoincBand);
      2: write_cycle = edge_cycle + rng.range(CoincBand + 1, 40);
      default: write_cycle = old_accept + rng.range(-16, 8);
    endcase
    if (write_cycle < current() + 2) write_cycle = current() + 2;
    in_flight = write_cycle - edge_cycle > CoincBand;
    write_first = edge_cycle - write_cycle > CoincBand;

    // the next coincidence, and one during the pending change well ahead of it
    if (in_flight) follow_start = old_accept + rng.range(-40, 24);
    else if (write_first) follow_start = edge_cycle + rng.range(30, 100);
    else
      follow_start = (old_accept > new_accept ? old_accept : new_accept) + rng.range(CoincBand + 1, 24);
    if (follow_start < write_cycle + CoincBand + 1) follow_start = write_cycle + CoincBand + 1;
    if (in_flight) begin
      first_veto = write_cycle + CoincBand + 1 > edge_cycle + 30 ? write_cycle + CoincBand + 1 :
          edge_cycle + 30;
      last_veto = (old_accept - 20 < follow_start - 40) ? old_accept - 20 : follow_start - 40;
      if (first_veto <= last_veto) veto_start = first_veto + rng.below(int'(last_veto - first_veto + 1));
    end
    if (veto_start >= 0) begin
      void'(order_particle(veto_start));
      add_vetoes(1, 1);
      pending_vetoes++;
    end
    follow_edge = order_particle(follow_start);
    follow_accept = follow_edge + BinCycles * next_latency;

    if (write_first) model.expect_master(new_accept, next_latency);
    else if (in_flight) model.expect_master(old_accept, latency);
    else begin
      model.expect_master(old_accept, latency, 1'b1);
      model.expect_master(new_accept, next_latency, 1'b1);
    end
    if (in_flight && follow_edge <= old_accept - CoincBand - 1) begin
      add_vetoes(1, 1);
      pending_vetoes++;
    end else if (in_flight && follow_edge <= old_accept + CoincBand) begin
      follow_open = 1'b1;
      model.expect_master(follow_accept, next_latency, 1'b1);
    end else begin
      model.expect_master(follow_accept, next_latency);
    end

    trigger_write(write_cycle, next_latency, next_window);
    until_cycle((old_accept > new_accept ? old_accept : new_accept) + 2);
    if (write_cycle + 2 > current()) until_cycle(write_cycle + 2);

    // the coincidence near the write
    if (rose_at(old_accept) && rose_at(new_accept))
      fail("trigger", model.now, $sformatf(
           "one coincidence gave accept_o in cycles %0d and %0d", old_accept, new_accept));
    if (rose_at(old_accept)) begin
      taken_accept  = old_accept;
      taken_latency = latency;
    end else if (rose_at(new_accept)) begin
      taken_accept  = new_accept;
      taken_latency = next_latency;
    end else begin
      add_vetoes(1, 1);
    end
    if (taken_accept >= 0)
      note_window(edge_cycle, taken_accept, write_cycle, taken_latency, window, next_window);

    until_cycle(follow_accept + 40);
    if (follow_open && !rose_at(follow_accept)) add_vetoes(1, 1);
    if (model.trace)
      $display(
          "ORDER L %0d to %0d: write %0d cycles from the edge, %0d from its L = %0d accept; taken L %0d; vetoed %0d, next coincidence %0d cycles from the old accept",
          latency, next_latency, write_cycle - edge_cycle, write_cycle - old_accept, latency,
          taken_accept >= 0 ? taken_latency : 0, veto_start >= 0, follow_edge - old_accept);
    window_rounds[in_flight ? "L with the coincidence in flight" : write_first ?
        "L before the coincidence" : "L at the coincidence"]++;
    veto_check("L write");
  endtask

  // One layer of the particle's three disabled near its edges, an unrelated layer disabled, or a
  // layer of the particle disabled while its coincidence is in flight.
  task automatic order_layer_round(int variant);
    int latency = chip_config.latency;
    int first = rng.range(1, NumLayers - 4);
    int layer = first + rng.below(3);
    longint start = current() + 40;
    longint edge_cycle = order_particle(start, first);
    longint accept_cycle = edge_cycle + BinCycles * latency;
    longint write_cycle;
    bit breaks = variant != 1;
    case (variant)
      0: write_cycle = edge_cycle + rng.range(-24, 16);
      1: begin
        write_cycle = edge_cycle + rng.range(-8, 8);
        layer = first < NumLayers / 2 ? NumLayers - 1 : 0;
      end
      default: write_cycle = edge_cycle + rng.range(CoincBand + 1, BinCycles * latency - CoincBand);
    endcase
    if (write_cycle < current() + 2) write_cycle = current() + 2;
    if (!breaks || write_cycle - edge_cycle > CoincBand) model.expect_master(accept_cycle, latency);
    else if (start - write_cycle <= CoincBand) model.expect_master(accept_cycle, latency, 1'b1);
    chip_config.layer_enable[layer] = 1'b0;
    until_cycle(write_cycle - 1);
    config_write(CtrlAddr);
    until_cycle(accept_cycle + 40);
    chip_config.layer_enable = '1;
    config_write(CtrlAddr);
    window_rounds[$sformatf("layer enable, variant %0d", variant)]++;
    veto_check("layer enable write");
  endtask

  // Master to slave with the coincidence in flight or near it, coincidences and accept_o echoes on
  // accept_i while the change waits, then a slave accept and back to master.
  task automatic order_mode_round(bit in_flight);
    int latency = chip_config.latency;
    longint edge_cycle = order_particle(current() + 20);
    longint accept_cycle = edge_cycle + BinCycles * latency;
    longint write_cycle;
    longint veto_start = -1;
    longint echo_cycle = -1;
    longint first_echo;
    bit open = 1'b0;
    if (in_flight)
      write_cycle = edge_cycle + rng.range(CoincBand + 1, BinCycles * latency + 12);
    else write_cycle = edge_cycle + rng.range(-24, CoincBand);
    if (write_cycle < current() + 2) write_cycle = current() + 2;

    if (write_cycle - edge_cycle > CoincBand) begin
      longint first_veto = write_cycle + CoincBand + 1 > edge_cycle + 30 ?
          write_cycle + CoincBand + 1 : edge_cycle + 30;
      model.expect_master(accept_cycle, latency);
      if (first_veto <= accept_cycle - 20) begin
        veto_start = first_veto + rng.below(int'(accept_cycle - 20 - first_veto + 1));
        void'(order_particle(veto_start));
        add_vetoes(1, 1);
      end
      // an echo of accept_o first sampled at most 17 cycles after its first cycle
      first_echo = (write_cycle > accept_cycle ? write_cycle : accept_cycle) + OrderBand + 1;
      if (first_echo <= accept_cycle + 17) begin
        echo_cycle = first_echo + rng.below(int'(accept_cycle + 17 - first_echo + 1));
        plan_accept(echo_cycle);
        add_vetoes(1, 1);
      end
    end else if (edge_cycle - write_cycle > CoincBand) begin
      // slave mode at the coincidence, which the specification does not count either way
      add_vetoes(0, 1);
    end else begin
      open = 1'b1;
      model.expect_master(accept_cycle, latency, 1'b1);
    end

    chip_config.master = 1'b0;
    until_cycle(write_cycle - 1);
    config_write(CtrlAddr);
    until_cycle(accept_cycle + 40);
    if (open && !rose_at(accept_cycle)) add_vetoes(0, 1);
    model.master = 1'b0;
    plan_accept(current() + 20);
    cycles(100);
    chip_config.master = 1'b1;
    config_write(CtrlAddr);
    model.master = 1'b1;
    cycles(40);
    window_rounds[in_flight ? "mode with the coincidence in flight" :
        "mode near the coincidence"]++;
    veto_check("mode write");
  endtask

  task automatic test_master_write_order();
    int told = 0;
    logic [ApbDataW-1:0] value;
    u_matrix.set_traffic(3.0e6, 40, 0.0, 0.0);
    u_serdes.set_ready(100, 4);
    u_layers.set_shape(4, 12, 2);
    program_config(master_config(MasterLatencies[0], 2, 50));
    wait_live();
    model.order_open = 1'b1;
    apb_read(CntVetoAddr, value);
    veto_low  = value;
    veto_high = value;

    for (int round = 0; round < 16; round++) order_window_round(round % 2);
    for (int round = 0; round < 24; round++) order_latency_round(round % 4);
    for (int round = 0; round < 12; round++) order_layer_round(round % 3);
    for (int round = 0; round < 8; round++) order_mode_round(round % 2);

    expected_vetoes = int'(veto_low);
    drain();
    model.order_open = 1'b0;
    if (orders.size() != 0)
      fail("test", model.now, $sformatf("%0d open accepts never framed", orders.size()));

    // The frame check holds each accept to the W of its accept_o. These accepts had the write
    // between their coincidence and their accept_o, where the coincidence would give the other W.
    foreach (window_readings[i]) begin
      window_reading_t item = window_readings[i];
      if (item.r.chosen < 0 || item.r.chosen > 1) continue;
      if (item.at_coincidence[0] != item.at_accept[0] || item.at_coincidence[1] != item.at_accept[1])
        told++;
    end
    foreach (window_rounds[key]) $display("  write order: %0d rounds of %s", window_rounds[key], key);
    foreach (order_seen[key]) $display("  write order, %s at offsets%s", key, order_seen[key]);
    $display(
        "  write order: %0d accepts with a W write between coincidence and accept_o, %0d accept_o edges, %0d coincidences in a pending change of L, CNT_VETO %0d",
        told, master_rises.size(), pending_vetoes, veto_low);
    if (told == 0)
      fail("test", model.now, "no W write fell between a coincidence and its accept_o");
    if (pending_vetoes < 4)
      fail("test", model.now, $sformatf(
           "only %0d coincidences fell in a pending change of L", pending_vetoes));
  endtask
