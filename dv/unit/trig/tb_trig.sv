// Unit test of plt_trig against a cycle model of the fast-OR, coincidence and accept timing.
module tb_trig;
  import plt_pkg::*;

  // UNIT TIMING
  localparam longint FastOrCycles = 4;  // column sample to fast_or_o
  localparam longint SyncCycles = 2;  // sample to synchronized value
  localparam longint DecisionCycles = 4;  // completing edge sample to the veto decision
  localparam longint PulseCycles = 4;
  localparam longint EchoQuietCycles = 16;  // accept_o low before a change to slave mode
  localparam int EchoLoopMax = 17;  // longest accept_o to accept_i loop whose echo is vetoed
  localparam int StretchMax = 32;

  // TESTBENCH SIZES
  localparam int Seed = 4242;
  localparam int Ring = 16;
  localparam longint Future = 1024;
  localparam longint WatchdogCycles = 3_000_000;
  localparam longint Never = -1_000_000;

  typedef struct {
    longint edge_cycle;
    longint due;
    int latency;
  } master_accept_t;

  typedef struct {
    longint at;
    logic [BinW-1:0] bin;
    int latency;
    int window;
    int late_limit;
  } slave_accept_t;

  // DUT PORTS
  logic clk;
  logic rst_n;
  timebase_t tb;
  cfg_t cfg;
  logic [NumCols-1:0] col_or;
  logic fast_or;
  logic [NumLayers-1:0] layer_or;
  logic accept_in;
  logic accept_out;
  logic ext_busy;
  logic derand_high;
  logic queue_high;
  logic room;
  logic busy;
  accept_t accept_int;
  logic [NumCols-1:0] throttled;
  logic veto;
  logic accept_vetoed;

  plt_trig u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tb_i           (tb),
      .cfg_i          (cfg),
      .col_or_i       (col_or),
      .fast_or_o      (fast_or),
      .layer_or_i     (layer_or),
      .accept_i       (accept_in),
      .accept_o       (accept_out),
      .ext_busy_i     (ext_busy),
      .derand_high_i  (derand_high),
      .queue_high_i   (queue_high),
      .accept_room_i  (room),
      .busy_o         (busy),
      .accept_int_o   (accept_int),
      .throttled_o    (throttled),
      .veto_o         (veto),
      .accept_vetoed_o(accept_vetoed)
  );

  // CLOCK AND TIME BASE
  logic [BinW-1:0] bin_q;
  logic [2:0] bin_phase_q;
  logic sync_request;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    if (sync_request) begin
      bin_q <= '0;
      bin_phase_q <= '0;
    end else begin
      bin_phase_q <= bin_phase_q + 1'b1;
      if (bin_phase_q == 3'd7) begin
        bin_q <= bin_q + 1'b1;
      end
    end
  end

  always_comb begin
    tb = '0;
    tb.bin = bin_q;
    tb.tick = (bin_phase_q == 3'd0);
  end

  // STIMULUS KNOBS
  int track_rate;  // tracks per 1000 cycles
  int track_min_layers;
  int track_max_layers;
  int jitter_max;
  int width_min;
  int width_max;
  int noise_rate;  // single-layer pulses per 10000 cycles
  longint cable_delay[NumLayers];
  longint burst_period;
  int col_rate;  // column pulses per 1000 cycles
  int col_width_max;
  int hot_cols[$];
  longint hot_period[$];
  int mask_change_rate;  // per 10000 cycles
  int busy_mode;  // 0 off, 1 derand or queue, 2 external, 3 both
  int slave_traffic;
  int sync_rate;  // per 10000 cycles
  int config_change;  // latency and mode changes under traffic
  int reset_traffic;
  int room_rate;  // cycles per 100 without room in the trigger queue
  int echo_delay;  // accept_i driven from accept_o this many cycles later, off when negative

  // STIMULUS STATE
  logic [NumLayers-1:0] layer_future[Future];
  logic [NumCols-1:0] col_future[Future];
  longint busy_next;
  longint ext_next;
  longint accept_next;
  longint config_next;
  longint reset_next;
  longint reset_release;
  logic reset_request;
  logic release_request;
  logic echo_ring[64];
  event stepped;
  logic cfg_request;
  cfg_t cfg_requested;

  // MODEL STATE
  longint cyc = 0;
  longint reset_end;
  logic [NumCols-1:0] col_hist[Ring];
  logic [NumCols-1:0] open_hist[Ring];
  logic busy_drive_hist[Ring];
  logic ext_hist[Ring];
  logic accept_hist[Ring];
  logic [BinW-1:0] bin_hist[Ring];

  int edge_count[NumCols];
  int budget_loaded;
  logic [NumCols-1:0] model_throttled;

  logic [NumLayers-1:0] gated_last;
  longint last_rise[NumLayers];
  logic group_last;
  longint decide_queue[$];
  longint veto_queue[$];
  longint edge_veto_queue[$];  // cycles of the expected vetoed-edge pulses
  int veto_backlog;
  master_accept_t master_queue[$];
  master_accept_t unmatched[$];
  slave_accept_t slave_queue[$];
  trig_mode_e mode_active;
  int latency_active;
  longint last_due;
  longint last_pulse;  // first cycle of the last accept_o pulse
  longint last_take;
  int last_dead;
  logic accept_out_last;

  // RESULTS
  int phase_accepts;
  int phase_vetoes;
  int phase_slave;
  longint total_accepts;
  longint total_slave;
  longint veto_dead;
  longint veto_busy;
  longint veto_ext;
  longint veto_change;
  longint veto_change_in_flight;
  longint veto_accept_edge;
  longint veto_room_master;
  longint veto_room_slave;
  longint vetoes_seen;
  longint edge_pulses_seen;
  longint edges_driven;
  longint slave_seen;
  longint master_seen;
  longint resets_in_flight;
  longint throttle_events;
  longint fast_or_cycles;
  logic model_fast_or;  // expected fast_or_o of the last cycle
  logic model_fast_or_last;  // and of the cycle before
  longint offset_min;
  longint offset_max;
  int flight_max;
  longint span_min;
  longint span_max;
  int accepts_shortest;
  int accepts_longest;
  int accepts_between;

  // HELPERS
  function automatic int slot(longint c);
    return int'(c % longint'(Ring));
  endfunction

  function automatic int limit(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(32'(high - low)));
  endfunction

  function automatic longint ahead(int low, int high);
    return longint'(rand_range(low, high));
  endfunction

  function automatic bit chance(int per, int scale);
    return int'($urandom_range(32'(scale - 1))) < per;
  endfunction

  // About one column in four masked
  function automatic logic [NumCols-1:0] random_mask();
    logic [NumCols-1:0] mask;
    for (int w = 0; w < NumCols / 32; w++) begin
      mask[w*32+:32] = $urandom & $urandom;
    end
    return mask;
  endfunction

  function automatic bit any_group(logic [NumLayers-1:0] stretched, int layers);
    for (int i = 0; i + layers <= NumLayers; i++) begin
      bit all_high = 1'b1;
      for (int j = 0; j < layers; j++) begin
        all_high &= stretched[i+j];
      end
      if (all_high) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int flight_count(longint now);
    int count = 0;
    foreach (master_queue[i]) begin
      if (master_queue[i].due > now) count++;
    end
    return count;
  endfunction

  task automatic fail(string message);
    $fatal(1, "cycle %0d: %s", cyc, message);
  endtask

  // MODEL RESET
  task automatic model_reset();
    for (int i = 0; i < Ring; i++) begin
      col_hist[i] = '0;
      open_hist[i] = '0;
      busy_drive_hist[i] = 1'b0;
      ext_hist[i] = 1'b0;
      accept_hist[i] = 1'b0;
    end
    foreach (edge_count[c]) edge_count[c] = 0;
    budget_loaded = 0;
    model_throttled = '0;
    gated_last = '0;
    foreach (last_rise[l]) last_rise[l] = Never;
    group_last = 1'b0;
    if (flight_count(cyc) != 0) resets_in_flight++;
    decide_queue.delete();
    veto_queue.delete();
    edge_veto_queue.delete();
    veto_backlog = 0;
    master_queue.delete();
    unmatched.delete();
    slave_queue.delete();
    mode_active = ModeSlave;
    latency_active = LatencyMin;
    last_due = Never;
    last_pulse = Never;
    last_take = Never;
    last_dead = 0;
    accept_out_last = 1'b0;
    reset_end = cyc + 1;
  endtask

  // OUTPUT CHECKS
  // W and the late limit of an accept must hold until the rising edge at which plt_match takes
  // it, although cfg moves at the falling edge in between.
  accept_t accept_checked;

  always @(posedge clk) begin
    if (rst_n && accept_checked.valid && ((accept_int.window !== accept_checked.window)
        || (accept_int.late_limit !== accept_checked.late_limit))) begin
      fail($sformatf("accept_int_o W %0d late %0d at the edge, %0d and %0d at the check",
                     accept_int.window, accept_int.late_limit, accept_checked.window,
                     accept_checked.late_limit));
    end
  end

  task automatic check_outputs();
    logic expect_fast_or;
    logic expect_accept;
    accept_t expect_int;

    bin_hist[slot(cyc)] = bin_q;
    accept_checked = '0;

    if (!rst_n) begin
      if (accept_out || fast_or || busy || veto || accept_vetoed || accept_int.valid
          || (throttled != '0)) begin
        fail("outputs not quiet in reset");
      end
      model_fast_or = 1'b0;
      model_fast_or_last = 1'b0;
      return;
    end

    // every fast_or_o pulse lasts at least 2 cycles
    expect_fast_or = |(col_hist[slot(cyc-FastOrCycles)] & open_hist[slot(cyc-SyncCycles)])
        || (model_fast_or && !model_fast_or_last);
    model_fast_or_last = model_fast_or;
    model_fast_or = expect_fast_or;
    if (fast_or !== expect_fast_or)
      fail($sformatf("fast_or_o %b, expected %b", fast_or, expect_fast_or));
    if (fast_or) fast_or_cycles++;

    if (throttled !== model_throttled) fail("throttled_o differs from the model");

    if (busy !== busy_drive_hist[slot(cyc-1)]) fail("busy_o differs from the model");

    // Vetoes that fall in one cycle leave one per cycle
    while ((veto_queue.size() != 0) && (veto_queue[0] == cyc)) begin
      void'(veto_queue.pop_front());
      veto_backlog++;
    end
    if (veto !== (veto_backlog != 0)) begin
      fail($sformatf("veto_o %b, model disagrees", veto));
    end
    if (veto) veto_backlog--;
    if (veto) vetoes_seen++;

    // One pulse for every vetoed accept_i edge, in the cycle its accept would have come
    begin
      logic expect_edge_veto = 1'b0;
      if ((edge_veto_queue.size() != 0) && (edge_veto_queue[0] == cyc)) begin
        void'(edge_veto_queue.pop_front());
        expect_edge_veto = 1'b1;
      end
      if (accept_vetoed !== expect_edge_veto) begin
        fail($sformatf("accept_vetoed_o %b, expected %b", accept_vetoed, expect_edge_veto));
      end
      if (accept_vetoed) edge_pulses_seen++;
    end

    while ((master_queue.size() != 0) && (master_queue[0].due + PulseCycles <= cyc)) begin
      void'(master_queue.pop_front());
    end
    expect_accept = 1'b0;
    expect_int = '0;
    foreach (master_queue[i]) begin
      if ((master_queue[i].due <= cyc) && (cyc < master_queue[i].due + PulseCycles)) begin
        expect_accept = 1'b1;
      end
      if (master_queue[i].due == cyc) begin
        last_pulse = cyc;
        expect_int.valid = 1'b1;
        expect_int.bin = bin_q;
        expect_int.latency = LatencyW'(master_queue[i].latency);
        expect_int.window = WindowW'(limit(int'(cfg.window), 1, WindowMax));
        expect_int.late_limit = cfg.late_limit;
      end
    end
    if ((slave_queue.size() != 0) && (slave_queue[0].at == cyc)) begin
      if (expect_int.valid) fail("model has a master and a slave accept in one cycle");
      expect_int.valid = 1'b1;
      expect_int.bin = slave_queue[0].bin;
      expect_int.latency = LatencyW'(slave_queue[0].latency);
      expect_int.window = WindowW'(slave_queue[0].window);
      expect_int.late_limit = LateLimitW'(slave_queue[0].late_limit);
      void'(slave_queue.pop_front());
      phase_slave++;
    end

    if (accept_int.valid) begin
      if (accept_out && !accept_out_last) master_seen++;
      else slave_seen++;
    end

    // Exact latency, measured from the completing edge the model saw
    if (accept_out && !accept_out_last) begin
      longint offset;
      if (unmatched.size() == 0) fail("accept_o rose with no coincidence taken");
      offset = cyc - unmatched[0].edge_cycle - longint'(BinCycles * unmatched[0].latency);
      if (offset < offset_min) offset_min = offset;
      if (offset > offset_max) offset_max = offset;
      if (cyc - unmatched[0].edge_cycle < span_min) span_min = cyc - unmatched[0].edge_cycle;
      if (cyc - unmatched[0].edge_cycle > span_max) span_max = cyc - unmatched[0].edge_cycle;
      if (unmatched[0].latency == LatencyMin) accepts_shortest++;
      else if (unmatched[0].latency == LatencyMax) accepts_longest++;
      else accepts_between++;
      void'(unmatched.pop_front());
      phase_accepts++;
    end
    if ((unmatched.size() != 0) && (unmatched[0].due < cyc)) fail("accept_o missing");
    accept_out_last = accept_out;

    if (accept_out !== expect_accept)
      fail($sformatf("accept_o %b, expected %b", accept_out, expect_accept));
    if (accept_int.valid !== expect_int.valid) begin
      fail($sformatf("accept_int_o.valid %b, expected %b", accept_int.valid, expect_int.valid));
    end
    if (expect_int.valid && (accept_int != expect_int)) begin
      fail($sformatf(
           "accept_int_o bin %0d L %0d W %0d late %0d, expected bin %0d L %0d W %0d late %0d",
           accept_int.bin,
           accept_int.latency,
           accept_int.window,
           accept_int.late_limit,
           expect_int.bin,
           expect_int.latency,
           expect_int.window,
           expect_int.late_limit
           ));
    end
    if (expect_int.valid) accept_checked = accept_int;
  endtask

  // STIMULUS
  task automatic schedule_layer(int layer, longint start, longint width);
    for (longint t = start; t < start + width; t++) begin
      layer_future[int'(t%Future)][layer] = 1'b1;
    end
  endtask

  task automatic schedule_col(int col, longint start, longint width);
    for (longint t = start; t < start + width; t++) begin
      col_future[int'(t%Future)][col] = 1'b1;
    end
  endtask

  task automatic drive_inputs();
    sync_request = 1'b0;

    if (reset_request) begin
      rst_n = 1'b0;
      reset_request = 1'b0;
    end
    if (release_request) begin
      rst_n = 1'b1;
      release_request = 1'b0;
    end
    if (cfg_request) begin
      cfg = cfg_requested;
      cfg_request = 1'b0;
    end

    // Reset in mid-traffic
    if (reset_traffic != 0) begin
      if (rst_n && (cyc >= reset_next)) begin
        rst_n = 1'b0;
        reset_release = cyc + ahead(2, 8);
      end else if (!rst_n && (cyc >= reset_release)) begin
        rst_n = 1'b1;
        reset_next = cyc + ahead(300, 4000);
        // Traffic in the first cycle out of reset
        if (chance(1, 2)) schedule_layer(rand_range(0, NumLayers - 1), cyc, 3);
        if (chance(1, 2)) schedule_col(rand_range(0, NumCols - 1), cyc, 2);
      end
    end

    // Layer tracks with cable delay and jitter
    if (chance(track_rate, 1000)) begin
      int first = rand_range(0, NumLayers - 1);
      int count = rand_range(track_min_layers, track_max_layers);
      for (int l = first; (l < first + count) && (l < NumLayers); l++) begin
        schedule_layer(l, cyc + 1 + cable_delay[l] + ahead(0, jitter_max), ahead(
                       width_min, width_max));
      end
    end
    if (chance(noise_rate, 10000)) begin
      schedule_layer(rand_range(0, NumLayers - 1), cyc + 1, ahead(1, width_max));
    end
    if ((burst_period != 0) && (cyc % burst_period == 0)) begin
      int first = rand_range(0, NumLayers - 2);
      schedule_layer(first, cyc + 1, 2);
      schedule_layer(first + 1, cyc + 1, 2);
    end
    layer_or = layer_future[int'(cyc%Future)];
    layer_future[int'(cyc%Future)] = '0;

    // Column lines
    if (chance(col_rate, 1000)) begin
      schedule_col(rand_range(0, NumCols - 1), cyc + 1, ahead(1, col_width_max));
    end
    foreach (hot_cols[h]) begin
      if (cyc % hot_period[h] == 0) schedule_col(hot_cols[h], cyc + 1, hot_period[h] / 2);
    end
    col_or = col_future[int'(cyc%Future)];
    col_future[int'(cyc%Future)] = '0;
    if (chance(mask_change_rate, 10000)) begin
      cfg.col_mask = random_mask();
    end

    // Busy inputs
    if (cyc >= busy_next) begin
      derand_high = ((busy_mode & 1) != 0) && chance(1, 4);
      queue_high  = ((busy_mode & 1) != 0) && chance(1, 4);
      busy_next   = cyc + ahead(5, 400);
    end
    if (cyc >= ext_next) begin
      ext_busy = ((busy_mode & 2) != 0) && chance(1, 3);
      ext_next = cyc + ahead(3, 300);
    end

    // Slave accepts, high and low for at least two cycles
    if (slave_traffic != 0) begin
      if (cyc >= accept_next) begin
        accept_in = !accept_in;
        if (accept_in) edges_driven++;
        accept_next = cyc + (accept_in ? ahead(2, 6) : ahead(2, 80));
      end
    end else begin
      accept_in = 1'b0;
    end
    echo_ring[int'(cyc%64)] = accept_out;
    if (echo_delay >= 0) accept_in = echo_ring[int'((cyc-longint'(echo_delay))%64)];
    if (chance(sync_rate, 10000)) sync_request = 1'b1;
    room = !chance(room_rate, 100);

    // Latency and mode changes under traffic
    if ((config_change != 0) && (cyc >= config_next)) begin
      int pick = rand_range(0, 11);
      if (pick < 3) cfg.latency = LatencyW'(LatencyMin);
      else if (pick < 6) cfg.latency = LatencyW'(LatencyMax);
      else if (pick < 8) cfg.latency = LatencyW'(rand_range(LatencyMin, LatencyMax));
      else if (pick < 9) cfg.latency = LatencyW'(rand_range(0, LatencyMin - 1));
      else if (pick < 10) cfg.latency = LatencyW'(rand_range(LatencyMax + 1, 127));
      else cfg.mode = (cfg.mode == ModeMaster) ? ModeSlave : ModeMaster;
      config_next = cyc + ahead(100, 2500);
    end

    // W and the late limit step every cycle, so an accept that takes them a cycle early or late
    // is caught. W runs through 0 and 9 to 15 as well, which must be limited to 1 to WindowMax.
    cfg.window = WindowW'(cyc % 16);
    cfg.late_limit = LateLimitW'((cyc * 37) % 128);
  endtask

  // CYCLE MODEL
  task automatic model_cycle();
    logic [NumCols-1:0] col_rise;
    logic [NumLayers-1:0] gated;
    logic [NumLayers-1:0] stretched;
    logic group_now;
    int stretch;
    int layers;
    int latency_cfg;
    bit pending;
    bit line_empty;
    bit echo_clear;
    bit accept_rise;

    // Fast-OR and throttle
    col_hist[slot(cyc)] = col_or;
    col_rise = col_hist[slot(cyc-SyncCycles)] & ~col_hist[slot(cyc-SyncCycles-1)];
    for (int c = 0; c < NumCols; c++) begin
      if (col_rise[c]) edge_count[c]++;
    end
    open_hist[slot(cyc)] = ~cfg.col_mask & ~model_throttled;
    if ((cyc - reset_end) % longint'(limit(int'(cfg.throttle_interval), 1, 65535)) == 0) begin
      for (int c = 0; c < NumCols; c++) begin
        model_throttled[c] = cfg.throttle_enable && (edge_count[c] > budget_loaded);
        if (model_throttled[c]) throttle_events++;
        edge_count[c] = 0;
      end
      budget_loaded = int'(cfg.throttle_count);
    end else if (!cfg.throttle_enable) begin
      model_throttled = '0;
    end

    // Busy history
    busy_drive_hist[slot(cyc)] = derand_high || queue_high;
    ext_hist[slot(cyc)] = ext_busy;
    accept_hist[slot(cyc)] = accept_in;

    // Coincidence of stretched layers
    stretch = limit(int'(cfg.stretch), 1, StretchMax);
    layers = limit(int'(cfg.coinc_layers), 2, 4);
    gated = layer_or & cfg.layer_enable;
    for (int l = 0; l < NumLayers; l++) begin
      if (gated[l] && !gated_last[l]) last_rise[l] = cyc;
      stretched[l] = cfg.layer_enable[l] && (last_rise[l] != Never)
          && (cyc - last_rise[l] < longint'(stretch));
    end
    gated_last = gated;
    group_now  = any_group(stretched, layers);
    if (group_now && !group_last) decide_queue.push_back(cyc);
    group_last = group_now;

    // Decision with dead time and vetoes
    latency_cfg = limit(int'(cfg.latency), LatencyMin, LatencyMax);
    pending = (latency_cfg != latency_active) || (cfg.mode != mode_active);
    line_empty = (last_due <= cyc);
    if ((decide_queue.size() != 0) && (decide_queue[0] + DecisionCycles == cyc)) begin
      longint edge_cycle = decide_queue.pop_front();
      bit dead = (cyc - last_take) < longint'(last_dead);
      bit busy_now = busy_drive_hist[slot(cyc-1)];
      bit ext_now = ext_hist[slot(cyc-SyncCycles)];
      if ((cfg.mode == ModeMaster) && !pending && !dead && !busy_now && !ext_now) begin
        master_accept_t entry;
        entry.edge_cycle = edge_cycle;
        entry.due = edge_cycle + longint'(BinCycles * latency_active);
        entry.latency = latency_active;
        master_queue.push_back(entry);
        unmatched.push_back(entry);
        last_due  = entry.due;
        last_take = cyc;
        last_dead = limit(int'(cfg.dead_time), DeadTimeMin, 1 << DeadTimeW);
        total_accepts++;
        if (flight_count(cyc) > flight_max) flight_max = flight_count(cyc);
      end else if ((cfg.mode == ModeMaster) || (mode_active == ModeMaster)) begin
        veto_queue.push_back(cyc + 1);
        phase_vetoes++;
        if (pending) begin
          veto_change++;
          if (!line_empty) veto_change_in_flight++;
        end else if (dead) veto_dead++;
        else if (busy_now) veto_busy++;
        else if (ext_now) veto_ext++;
      end
    end

    // Slave accepts
    accept_rise = accept_hist[slot(cyc-SyncCycles)] && !accept_hist[slot(cyc-SyncCycles-1)];
    if (accept_rise && (mode_active == ModeMaster) && pending) begin
      veto_queue.push_back(cyc + 1);
      veto_accept_edge++;
    end
    if (accept_rise && (mode_active == ModeSlave) && !room) begin
      veto_queue.push_back(cyc + 1);
      edge_veto_queue.push_back(cyc + 1);
      veto_room_slave++;
    end

    // An accept due next cycle with no room in the queue is vetoed instead
    if (!room) begin
      foreach (master_queue[i]) begin
        if (master_queue[i].due == cyc + 1) begin
          master_queue.delete(i);
          void'(unmatched.pop_front());
          veto_queue.push_back(cyc + 1);
          veto_room_master++;
          break;
        end
      end
    end

    if (accept_rise && (mode_active == ModeSlave) && room) begin
      slave_accept_t entry;
      entry.at = cyc + 1;
      entry.bin = bin_hist[slot(cyc-SyncCycles)];
      entry.latency = latency_cfg;
      entry.window = limit(int'(cfg.window), 1, WindowMax);
      entry.late_limit = int'(cfg.late_limit);
      slave_queue.push_back(entry);
      total_slave++;
    end

    // Settings in force change only with the delay line empty, and a change to slave mode also
    // waits until accept_o has been low for EchoQuietCycles
    echo_clear = (cyc - last_pulse) >= PulseCycles + EchoQuietCycles - 1;
    if (pending && line_empty && ((cfg.mode == ModeMaster) || echo_clear)) begin
      latency_active = latency_cfg;
      mode_active = cfg.mode;
    end
  endtask

  // Every cycle is checked, driven and modelled by this one process. The main sequence only sets
  // knobs and posts requests, which the process applies in its drive step.
  always @(negedge clk) begin
    cyc++;
    if (cyc > WatchdogCycles) fail("watchdog");
    check_outputs();
    drive_inputs();
    if (rst_n) model_cycle();
    else model_reset();
    ->stepped;
  end

  task automatic cycles(int count);
    repeat (count) @(stepped);
  endtask

  // PHASES
  task automatic quiet_knobs();
    track_rate = 0;
    track_min_layers = 1;
    track_max_layers = 6;
    jitter_max = 3;
    width_min = 2;
    width_max = 10;
    noise_rate = 0;
    foreach (cable_delay[l]) cable_delay[l] = ahead(0, 6);
    burst_period = 0;
    col_rate = 20;
    col_width_max = 6;
    hot_cols.delete();
    hot_period.delete();
    mask_change_rate = 0;
    busy_mode = 0;
    slave_traffic = 0;
    sync_rate = 0;
    config_change = 0;
    reset_traffic = 0;
    room_rate = 0;
    echo_delay = -1;
  endtask

  task automatic restart(cfg_t setting);
    int keep_resets = reset_traffic;
    reset_traffic = 0;
    reset_request = 1'b1;
    cycles(1);
    change_cfg(setting);
    cycles(1);
    release_request = 1'b1;
    cycles(1);
    reset_traffic = keep_resets;
    phase_accepts = 0;
    phase_vetoes  = 0;
    phase_slave   = 0;
  endtask

  // Takes effect in the next cycle, as seen by the model
  task automatic change_cfg(cfg_t setting);
    cfg_requested = setting;
    cfg_request   = 1'b1;
  endtask

  task automatic run(string name, int length);
    int keep_tracks;
    int keep_noise;
    longint keep_burst;
    int keep_resets;
    int keep_changes;

    cycles(length);
    // Drain the delay line before the next phase
    keep_tracks = track_rate;
    keep_noise = noise_rate;
    keep_burst = burst_period;
    keep_resets = reset_traffic;
    keep_changes = config_change;
    track_rate = 0;
    noise_rate = 0;
    burst_period = 0;
    reset_traffic = 0;
    config_change = 0;
    if (!rst_n) release_request = 1'b1;
    cycles(int'(BinCycles * LatencyMax) + 2 * int'(Future));
    track_rate = keep_tracks;
    noise_rate = keep_noise;
    burst_period = keep_burst;
    reset_traffic = keep_resets;
    config_change = keep_changes;
    if (unmatched.size() != 0)
      fail($sformatf("%s: %0d accepts never left", name, unmatched.size()));
    $display("%-28s %7d cycles  accepts %5d  vetoes %5d  slave accepts %5d", name, length,
             phase_accepts, phase_vetoes, phase_slave);
  endtask

  function automatic cfg_t master_cfg(int stretch, int layers, int latency, int dead_time);
    cfg_t setting = CfgReset;
    setting.mode = ModeMaster;
    setting.stretch = StretchW'(stretch);
    setting.coinc_layers = 3'(layers);
    setting.latency = LatencyW'(latency);
    setting.dead_time = DeadTimeW'(dead_time);
    return setting;
  endfunction

  // Fill the delay line in master mode, then switch to slave mode while accept_i toggles. Every
  // driven edge must come out as a slave accept or a veto, and the accepts in flight still leave
  // at 8L, which the model checks cycle by cycle. With tracks the layer vetoes fall in the same
  // window, so the count is left to the model.
  task automatic master_to_slave(bit with_tracks);
    cfg_t setting;
    longint vetoes_start;
    longint slave_start;
    longint master_start;
    longint edge_vetoes_start;
    longint edge_pulses_start;
    int in_flight;

    quiet_knobs();
    foreach (cable_delay[l]) cable_delay[l] = 0;
    burst_period = 16;
    setting = master_cfg(1, 2, LatencyMax, DeadTimeMin);
    restart(setting);
    cycles(int'(BinCycles * LatencyMax) / 2);
    burst_period = 0;
    if (with_tracks) begin
      track_rate = 80;
      noise_rate = 200;
    end
    cycles(8);
    in_flight = unmatched.size();
    if (in_flight < 20) fail($sformatf("only %0d coincidences in flight", in_flight));

    edges_driven = 0;
    vetoes_start = vetoes_seen;
    slave_start = slave_seen;
    master_start = master_seen;
    edge_vetoes_start = veto_accept_edge;
    edge_pulses_start = edge_pulses_seen;
    slave_traffic = 1;
    setting.mode = ModeSlave;
    change_cfg(setting);
    cycles(int'(BinCycles * LatencyMax) + 600);
    track_rate = 0;
    noise_rate = 0;
    slave_traffic = 0;
    cycles(40);

    if (master_seen - master_start != longint'(in_flight)) begin
      fail($sformatf("%0d of %0d accepts in flight left", master_seen - master_start, in_flight));
    end
    if (unmatched.size() != 0) fail("accepts in flight never left");
    if (veto_accept_edge == edge_vetoes_start) fail("no accept_i edge met the pending change");
    if (slave_seen == slave_start) fail("no slave accept after the change");
    if (edges_driven != (slave_seen - slave_start) + (veto_accept_edge - edge_vetoes_start)
        + (edge_pulses_seen - edge_pulses_start)) begin
      fail($sformatf(
           "%0d accept_i edges, %0d slave accepts, %0d vetoed while pending, %0d numbered vetoes",
           edges_driven,
           slave_seen - slave_start,
           veto_accept_edge - edge_vetoes_start,
           edge_pulses_seen - edge_pulses_start
           ));
    end
    if (!with_tracks && (edges_driven != (slave_seen - slave_start) + (vetoes_seen - vetoes_start)))
    begin
      fail($sformatf(
           "%0d accept_i edges, %0d slave accepts and %0d vetoes",
           edges_driven,
           slave_seen - slave_start,
           vetoes_seen - vetoes_start
           ));
    end
    $display("%-28s %7d in flight, %0d edges: %0d accepts, %0d vetoed",
             $sformatf("master to slave%s", with_tracks ? ", tracks" : ""), in_flight,
             edges_driven, slave_seen - slave_start, veto_accept_edge - edge_vetoes_start);
  endtask

  // ECHO OF OUR OWN ACCEPT
  // accept_i is looped back from accept_o with the given delay, and the change to slave mode is
  // written with one coincidence in flight. An echo within EchoLoopMax cycles meets the pending
  // change and is vetoed without a number. A later one is a normal slave accept.
  task automatic echo_loop(int delay);
    cfg_t setting;
    longint master_start;
    longint slave_start;
    longint edge_vetoes_start;
    longint edge_pulses_start;
    bit vetoed;

    quiet_knobs();
    col_rate = 0;
    setting = master_cfg(1, 2, LatencyMin, DeadTimeMin);
    restart(setting);
    echo_delay = delay;
    cycles(50);

    master_start = master_seen;
    slave_start = slave_seen;
    edge_vetoes_start = veto_accept_edge;
    edge_pulses_start = edge_pulses_seen;
    schedule_layer(4, cyc + 1, 3);
    schedule_layer(5, cyc + 1, 3);
    cycles(40);
    if (unmatched.size() != 1) fail($sformatf("%0d coincidences in flight", unmatched.size()));
    setting.mode = ModeSlave;
    change_cfg(setting);
    cycles(int'(BinCycles * LatencyMin) + 200);
    echo_delay = -1;
    cycles(10);

    vetoed = (delay <= EchoLoopMax);
    if (master_seen - master_start != 1) fail("the accept in flight did not leave");
    if (slave_seen - slave_start != longint'(!vetoed)) begin
      fail($sformatf("echo after %0d cycles gave %0d slave accepts", delay,
                     slave_seen - slave_start));
    end
    if (veto_accept_edge - edge_vetoes_start != longint'(vetoed)) begin
      fail($sformatf("echo after %0d cycles vetoed %0d times", delay,
                     veto_accept_edge - edge_vetoes_start));
    end
    if (edge_pulses_seen != edge_pulses_start) fail("an echo took an event number");
    $display("%-28s %s", $sformatf("echo loop %0d cycles", delay),
             vetoed ? "vetoed while pending" : "slave accept");
  endtask

  // MAIN
  initial begin
    cfg_t setting;
    automatic int echo_delays[6] = '{0, 1, 3, 8, EchoLoopMax, EchoLoopMax + 1};
    automatic int target_configs = 0;
    automatic int total_target_accepts = 0;

    void'($urandom(Seed));
    rst_n = 1'b0;
    cfg = CfgReset;
    col_or = '0;
    layer_or = '0;
    accept_in = 1'b0;
    ext_busy = 1'b0;
    derand_high = 1'b0;
    queue_high = 1'b0;
    sync_request = 1'b0;
    busy_next = 0;
    ext_next = 0;
    accept_next = 0;
    config_next = 0;
    reset_next = 0;
    reset_release = 0;
    reset_request = 1'b0;
    release_request = 1'b0;
    cfg_request = 1'b0;
    veto_backlog = 0;
    veto_accept_edge = 0;
    veto_room_master = 0;
    veto_room_slave = 0;
    room = 1'b1;
    room_rate = 0;
    vetoes_seen = 0;
    edge_pulses_seen = 0;
    edges_driven = 0;
    slave_seen = 0;
    master_seen = 0;
    offset_min = 1 << 30;
    offset_max = -(1 << 30);
    span_min = 1 << 30;
    span_max = 0;
    accepts_shortest = 0;
    accepts_longest = 0;
    accepts_between = 0;
    flight_max = 0;
    foreach (layer_future[i]) layer_future[i] = '0;
    foreach (col_future[i]) col_future[i] = '0;
    foreach (echo_ring[i]) echo_ring[i] = 1'b0;
    quiet_knobs();
    cycles(20);

    // FAST-OR AND MASKING
    quiet_knobs();
    col_rate = 150;
    mask_change_rate = 20;
    setting = CfgReset;
    setting.col_mask = random_mask();
    restart(setting);
    run("fast-or, masks", 20000);
    if (fast_or_cycles == 0) fail("fast-OR never rose");

    // THROTTLE
    quiet_knobs();
    col_rate = 60;
    for (int h = 0; h < 12; h++) begin
      hot_cols.push_back(rand_range(0, NumCols - 1));
      hot_period.push_back(ahead(4, 90));
    end
    setting = CfgReset;
    setting.throttle_enable = 1'b1;
    setting.throttle_interval = 16'd300;
    setting.throttle_count = 8'd5;
    restart(setting);
    run("throttle 300 cycles, 5", 12000);
    setting.throttle_enable = 1'b0;
    change_cfg(setting);
    run("throttle switched off", 3000);
    setting.throttle_enable = 1'b1;
    change_cfg(setting);
    run("throttle switched on", 6000);
    setting.throttle_interval = 16'd1;
    setting.throttle_count = 8'd0;
    restart(setting);
    run("throttle 1 cycle, 0", 4000);
    setting.throttle_interval = 16'd2000;
    setting.throttle_count = 8'd40;
    restart(setting);
    run("throttle 2000 cycles, 40", 16000);
    setting.throttle_enable = 1'b0;
    restart(setting);
    run("throttle off", 8000);
    if (throttle_events == 0) fail("no column was throttled");

    // TARGET 2
    for (int s = 0; s < 2; s++) begin
      for (int n = 0; n < 2; n++) begin
        for (int k = 0; k < 4; k++) begin
          automatic int stretch = (s == 0) ? 1 : StretchMax;
          automatic int layers = (n == 0) ? 2 : 4;
          automatic int latency = rand_range(LatencyMin + 1, LatencyMax - 1);
          automatic int dead_time = (k[0] == 1'b0) ? DeadTimeMin : rand_range(DeadTimeMin, 120);
          if (k == 0) latency = LatencyMin;
          if (k == 1) latency = LatencyMax;
          quiet_knobs();
          track_rate = (stretch == 1) ? 60 : 25;
          track_min_layers = 1;
          track_max_layers = layers + 2;
          jitter_max = (stretch == 1) ? 1 : 6;
          width_min = 1;
          width_max = (stretch == 1) ? 4 : 12;
          noise_rate = 150;
          if (stretch == 1) begin
            foreach (cable_delay[l]) cable_delay[l] = 0;
          end
          restart(master_cfg(stretch, layers, latency, dead_time));
          run($sformatf("S %0d n %0d L %0d D %0d", stretch, layers, latency, dead_time), 15000);
          if (phase_accepts < 20) fail("too few accepts for the latency measurement");
          target_configs++;
          total_target_accepts += phase_accepts;
        end
      end
    end

    // DELAY LINE FULL
    quiet_knobs();
    foreach (cable_delay[l]) cable_delay[l] = 0;
    burst_period = longint'(DeadTimeMin);
    restart(master_cfg(1, 2, LatencyMax, DeadTimeMin));
    run("delay line full", 6000);
    if (flight_max < (BinCycles * LatencyMax) / DeadTimeMin - 1) begin
      fail($sformatf("delay line reached only %0d entries", flight_max));
    end

    // BUSY AND EXTERNAL BUSY
    quiet_knobs();
    track_rate = 40;
    noise_rate = 100;
    busy_mode  = 1;
    restart(master_cfg(8, 3, 60, 12));
    run("busy veto", 20000);
    busy_mode = 2;
    restart(master_cfg(4, 2, 37, DeadTimeMin));
    run("ext_busy veto", 20000);
    busy_mode = 3;
    restart(master_cfg(16, 3, 90, 30));
    run("both busy vetoes", 20000);
    if ((veto_busy == 0) || (veto_ext == 0) || (veto_dead == 0)) fail("a veto reason not seen");

    // LATENCY AND MODE CHANGES IN FLIGHT
    quiet_knobs();
    track_rate = 60;
    noise_rate = 100;
    config_change = 1;
    slave_traffic = 1;
    restart(master_cfg(6, 2, LatencyMax, DeadTimeMin));
    run("latency and mode changes", 120000);
    if (veto_change_in_flight == 0) fail("no change was held back by coincidences in flight");

    // NO ROOM IN THE TRIGGER QUEUE
    quiet_knobs();
    track_rate = 60;
    room_rate  = 30;
    restart(master_cfg(4, 2, 40, DeadTimeMin));
    run("no room, master", 20000);
    setting = CfgReset;
    slave_traffic = 1;
    room_rate = 30;
    restart(setting);
    run("no room, slave", 20000);
    if ((veto_room_master == 0) || (veto_room_slave == 0)) fail("no accept met a full queue");

    // MASTER TO SLAVE WITH ACCEPT EDGES
    master_to_slave(1'b0);
    master_to_slave(1'b1);

    // ECHO OF OUR OWN ACCEPT
    foreach (echo_delays[i]) echo_loop(echo_delays[i]);

    // SETTINGS OUT OF RANGE
    quiet_knobs();
    track_rate = 60;
    noise_rate = 100;
    restart(master_cfg(0, 1, 3, 0));
    run("stretch 0, n 1, L 3, D 0", 10000);
    restart(master_cfg(45, 7, 127, 5));
    run("stretch 45, n 7, L 127, D 5", 10000);
    setting = master_cfg(2, 0, 120, 1);
    setting.mode = ModeSlave;
    slave_traffic = 1;
    restart(setting);
    run("slave, L 120", 10000);

    // SLAVE MODE
    quiet_knobs();
    slave_traffic = 1;
    sync_rate = 5;
    track_rate = 40;
    setting = CfgReset;
    setting.latency = 7'd77;
    restart(setting);
    run("slave accepts", 30000);
    config_change = 1;
    run("slave, latency changes", 30000);
    if (total_slave < 500) fail("too few slave accepts");

    // RESET IN MID-TRAFFIC
    quiet_knobs();
    track_rate = 60;
    noise_rate = 100;
    col_rate = 100;
    reset_traffic = 1;
    slave_traffic = 1;
    reset_next = cyc + 1000;
    setting = master_cfg(3, 2, LatencyMax, DeadTimeMin);
    setting.throttle_enable = 1'b1;
    setting.throttle_interval = 16'd100;
    setting.throttle_count = 8'd2;
    restart(setting);
    run("reset in mid-traffic, master", 60000);
    reset_traffic = 1;
    reset_next = cyc + 1000;
    setting.mode = ModeSlave;
    restart(setting);
    run("reset in mid-traffic, slave", 30000);
    if (resets_in_flight == 0) fail("no reset met accepts in flight");

    // SUMMARY
    $display("TARGET 2: %0d accepts in the %0d sweep configurations, %0d master accepts in all",
             total_target_accepts, target_configs, total_accepts);
    $display("  L 25: %0d, L 100: %0d, other L: %0d", accepts_shortest, accepts_longest,
             accepts_between);
    $display("  completing edge to accept: %0d to %0d cycles", span_min, span_max);
    $display("  offset from 8L: min %0d, max %0d cycles", offset_min, offset_max);
    $display("vetoes: dead time %0d, busy %0d, ext_busy %0d, settings pending %0d (%0d in flight)",
             veto_dead, veto_busy, veto_ext, veto_change, veto_change_in_flight);
    $display("accept_i edges vetoed while a change was pending: %0d", veto_accept_edge);
    $display("vetoed-edge pulses: %0d", edge_pulses_seen);
    if (edge_pulses_seen != veto_room_slave) begin
      fail($sformatf(
           "%0d vetoed-edge pulses for %0d accept_i edges vetoed in slave mode",
           edge_pulses_seen,
           veto_room_slave
           ));
    end
    $display("accepts vetoed for a full trigger queue: master %0d, slave %0d", veto_room_master,
             veto_room_slave);
    $display("delay line peak %0d entries, resets with accepts in flight %0d", flight_max,
             resets_in_flight);
    if ((offset_min != 0) || (offset_max != 0)) fail("latency not exact");
    $display("PASS tb_trig: %0d cycles", cyc);
    $finish;
  end

endmodule
