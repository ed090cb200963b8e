// Testbench of the trigger queue and frame extraction against walker, timebase and frame models.
module tb_match;
  import plt_pkg::*;

  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned StallBins = 300;
  localparam int unsigned ReadAgeLimit = HoldAgeLimit - 2;
  localparam int unsigned MaxErrors = 20;
  // The writer can finish an item while this many of its words still wait for the body port.
  localparam int unsigned DrainSlack = 6;
  localparam int unsigned ClusterHits = 300;
  localparam int unsigned EmptyEventLimit = 100;  // design figure for an empty W = 8 event

  typedef enum int {
    KindQueued,
    KindRecord,
    KindRepeat
  } event_kind_e;

  // EVENT MODEL
  class event_c;
    int ordinal;
    int event_num;
    event_kind_e kind;
    int end_label;
    int abs_end;
    int window;
    int late_limit;
    int header_end;  // E and W shown in header 1
    int header_window;
    int accept_cycle;
    int body_end_cycle = -1;  // cycle of the trailer reserve word
    bit lost_accept[WindowMax];
    bit lost_sync[WindowMax];
    bit late_required[WindowMax];
    bit requested[WindowMax][NumRegions];
    bit delivered[WindowMax][NumRegions];
    bit skipped_old[WindowMax][NumRegions];
    int delivered_cycle[WindowMax][NumRegions];
    walk_status_e status[WindowMax][NumRegions];
    buf_hit_t streamed[WindowMax*NumRegions][$];
    logic [WordW-1:0] frame_words[$];
    int owner;  // item whose frames a repeat follows
    bit sealed;

    function bit lost(int k);
      return lost_accept[k] || lost_sync[k];
    endfunction
  endclass

  // ONE WALK
  class walk_c;
    int abs;
    int source;  // -1 slot, hold index otherwise
    bit freed;
    bit last;
    int label;
    event_c ev;
    int index;
    int intended;
    int position;
  endclass

  // BIN CONTENT
  class bin_c;
    buf_hit_t hits[NumRegions][$];
    bit truncated[NumRegions];
    bit late[NumRegions];
  endclass

  // DUT PORTS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  timebase_t tb;  // as the design sees it
  timebase_t tb_ahead;  // on tb_next_i, one cycle ahead of tb
  cfg_t cfg;
  logic [7:0] chip_id;
  accept_t accept;
  logic queue_high;
  logic [QueueLevelW-1:0] queue_level;
  logic accept_room;
  logic [NumRegions-1:0] hold_need;
  logic [NumRegions-1:0] expire_late;
  logic [NumRegions-1:0] walk_req_valid;
  walk_request_t [NumRegions-1:0] walk_req;
  logic [NumRegions-1:0] walk_req_ready;
  logic [NumRegions-1:0] walk_valid;
  walk_beat_t [NumRegions-1:0] walk_beat;
  logic [NumRegions-1:0] walk_ready;
  logic body_valid;
  body_word_t body;
  logic body_ready;
  logic seal_valid;
  logic [WordW-1:0] seal_data;
  logic seal_ready;
  logic [NumSlots-1:0] coverage;
  logic skipped;
  logic frame_done;
  logic accept_vetoed = 1'b0;

  always #1 clk = ~clk;

  plt_match u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tb_next_i       (tb_ahead),
      .cfg_i           (cfg),
      .chip_id_i       (chip_id),
      .accept_i        (accept),
      .accept_vetoed_i (accept_vetoed),
      .queue_high_o    (queue_high),
      .queue_level_o   (queue_level),
      .accept_room_o   (accept_room),
      .hold_need_o     (hold_need),
      .expire_late_i   (expire_late),
      .walk_req_valid_o(walk_req_valid),
      .walk_req_o      (walk_req),
      .walk_req_ready_i(walk_req_ready),
      .walk_valid_i    (walk_valid),
      .walk_beat_i     (walk_beat),
      .walk_ready_o    (walk_ready),
      .body_valid_o    (body_valid),
      .body_o          (body),
      .body_ready_i    (body_ready),
      .seal_valid_o    (seal_valid),
      .seal_data_o     (seal_data),
      .seal_ready_i    (seal_ready),
      .coverage_o      (coverage),
      .skipped_o       (skipped),
      .frame_o         (frame_done)
  );

  // RANDOM
  longint unsigned rng_state = 64'h2545_F491_4F6C_DD1D;

  function automatic int unsigned random_word();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return 32'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(random_word() % 32'(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(random_word() % 100) < percent;
  endfunction

  // KNOBS
  int hits_mean = 2;  // hits per region and bin
  int cluster_percent = 3;
  int truncated_percent = 3;
  int late_percent = 3;
  int body_ready_percent = 80;
  int seal_ready_percent = 80;
  int walk_ready_percent = 70;
  int beat_percent = 85;
  bit body_stall = 1'b0;

  // TIME BASE MODEL
  // The design loads its time base from the next value, so the generator runs one cycle ahead
  // and the model takes each value in the cycle that the design sees it.
  typedef struct {
    timebase_t tb;
    int phase;
    int since;
    int quarantine;
  } timebase_state_t;

  int cycle = 0;
  int abs_bin = 0;  // ticks since reset
  timebase_state_t timebase_ahead;
  int since = 0;
  int quarantine = 50;
  int epoch_start[$];  // abs bin of each sync, the first being reset
  int epoch_quarantine[$];
  int abs_history[4];
  int last_sync_cycle = -100;
  bit sync_request = 1'b0;
  bit sync_after_accept = 1'b0;
  bit accept_with_sync = 1'b0;  // hold the accept for the cycle of the requested sync

  // STIMULUS MAILBOX
  bit accept_request = 1'b0;
  int accept_latency;
  int accept_window;
  int accept_late_limit;
  int accept_delay;

  // MODEL STATE
  bin_c world[int];
  event_c events[$];
  int queued_ordinals[$];
  int event_count = 0;
  int queue_model = 0;  // entries as the DUT sees them, one cycle late
  int drain_ordinal = -1;  // queued event whose repeated frames are on their way
  int drain_words = 0;  // words of those frames not yet seen on the body port
  bit drain_sealed = 1'b0;
  int records_open = 0;  // skip records not yet fully on the body port
  bit youngest_is_record = 1'b0;
  int youngest_ordinal = -1;
  bit youngest_fresh = 1'b0;  // no sync since the youngest event held
  int record_ordinals[$];  // open records, oldest first
  bit [NumSlots-1:0] coverage_model = '0;
  int coverage_pending[$];  // ordinal of the accept to apply next cycle
  int alloc_pending = -1;
  int errors = 0;

  // WALKER MODEL
  // A walker holds up to walker_depth requests and streams them in the order taken. With
  // walker_fast it keeps the timing of the walker contract, otherwise it stalls at random.
  walk_c walks[NumRegions][$];
  int walk_delay[NumRegions];
  bit walk_presenting[NumRegions];
  walk_beat_t walk_beat_next[NumRegions];
  int walk_beat_cycle[NumRegions];  // cycle of the last beat taken
  bit walk_paced[NumRegions];  // appends running, one beat every other cycle
  int walker_paced_percent = 50;
  int walker_depth = 1;
  bit walker_fast = 1'b0;
  int walker_stall_percent = 0;  // chance that a stream starts after a long stall
  bit hold_valid[NumRegions][HoldDepth];
  int hold_label[NumRegions][HoldDepth];
  int hold_abs[NumRegions][HoldDepth];
  int cursor_position[NumRegions];
  int cursor_bin[NumRegions];
  int request_basis[NumRegions];
  int request_rise_cycle[NumRegions];
  bit request_seen[NumRegions];

  // FRAME PARSER
  typedef enum int {
    ParseHeader0,
    ParseHeader1,
    ParseBody,
    ParseTrailer
  } parse_e;

  parse_e parse_state = ParseHeader0;
  int frame_ordinal = 0;  // next frame expected on the body port
  event_c frame_event;
  event_c awaiting_seal[$];
  int frames_sealed = 0;
  int frames_skipped = 0;
  int frame_pulses = 0;
  int skipped_pulses = 0;
  int hits_checked = 0;
  int held_reads = 0;
  int truncated_bins = 0;
  int late_bins = 0;
  int expired_streams = 0;
  int repeat_frames = 0;
  int spare_holds = 0;
  int queue_owned_repeats = 0;
  bit skip_pipe[2] = '{1'b0, 1'b0};
  int holds_taken = 0;
  int stale_withdrawals = 0;  // requests taken back unread by the design
  int hold_requests = 0;
  bit cluster_next_accept = 1'b0;
  int walker_stalls = 0;
  int hold_refusals = 0;

  // HELPERS
  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= MaxErrors) begin
      $fatal(1, "too many errors");
    end
  endtask

  // A claim covers the W bins of its window, E - W + 1 to E, while they are live
  function automatic bit claim_covers(bin_claim_t claim, logic [BinW-1:0] bin, bit held);
    logic [BinW-1:0] age_in_window;
    age_in_window = claim.end_bin - bin;
    return claim.valid && !held && (int'(age_in_window) < int'(claim.window));
  endfunction

  function automatic int epoch_of(int abs);
    int index = 0;
    for (int e = 0; e < epoch_start.size(); e++) begin
      if (epoch_start[e] <= abs) begin
        index = e;
      end
    end
    return index;
  endfunction

  // Hits of a bin the buffer could ever have stored: after its epoch's quarantine.
  function automatic bit storable(int abs);
    int epoch = epoch_of(abs);
    return (abs >= epoch_start[epoch] + epoch_quarantine[epoch])
        && (epoch == epoch_start.size() - 1);
  endfunction

  function automatic int window_clamp(int window);
    if (window == 0) begin
      return 1;
    end
    return (window > int'(WindowMax)) ? int'(WindowMax) : window;
  endfunction

  function automatic bit live_now(int age);
    return (since >= quarantine) && (age <= ((since - quarantine > 127) ? 127 : since - quarantine));
  endfunction

  function automatic bin_c make_bin();
    bin_c content = new();
    for (int r = 0; r < NumRegions; r++) begin
      int count = random_range(0, 2 * hits_mean);
      if (chance(cluster_percent)) begin
        count = random_range(20, 70);
      end
      for (int h = 0; h < count; h++) begin
        buf_hit_t hit;
        hit.col = ColW'(random_word());
        hit.row = RowW'(random_word());
        hit.tot = TotW'(random_word());
        content.hits[r].push_back(hit);
      end
      content.truncated[r] = chance(truncated_percent);
      content.late[r] = chance(late_percent);
    end
    return content;
  endfunction

  function automatic void sort_hits(ref buf_hit_t hits[$]);
    for (int i = 1; i < hits.size(); i++) begin
      buf_hit_t key = hits[i];
      int j = i - 1;
      while (j >= 0 && hits[j].col > key.col) begin
        hits[j+1] = hits[j];
        j--;
      end
      hits[j+1] = key;
    end
  endfunction

  function automatic bit [WindowMax-1:0] window_bits(int window);
    bit [WindowMax-1:0] bits = '0;
    for (int k = 0; k < window; k++) begin
      bits[k] = 1'b1;
    end
    return bits;
  endfunction

  function automatic timebase_state_t advance_timebase(timebase_state_t state, bit sync,
                                                       int late_limit, int at_cycle);
    timebase_state_t next = state;
    next.tb.tick = 1'b0;
    next.tb.sync = 1'b0;
    next.tb.word_tick = (at_cycle % WordCycles) == 0;
    if (sync) begin
      next.tb.sync = 1'b1;
      next.tb.bin = '0;
      next.phase = 0;
      next.since = 0;
      next.quarantine = late_limit;
    end else begin
      next.phase = (state.phase + 1) % BinCycles;
      if (next.phase == 0) begin
        next.tb.tick = 1'b1;
        next.tb.bin  = state.tb.bin + 1'b1;
        if (next.since < 255) begin
          next.since++;
        end
      end
    end
    next.tb.live_any = next.since >= next.quarantine;
    next.tb.live_max = (next.since < next.quarantine) ? '0
        : ((next.since - next.quarantine > 127) ? 8'd127 : BinW'(next.since - next.quarantine));
    return next;
  endfunction

  // WALK REQUESTS
  // Each region must ask for the bins of the queued events in order, oldest bin first,
  // leaving out exactly the lost bins and those too old to read.
  task automatic take_request(int r, walk_request_t request, walk_c walk);
    event_c ev;
    int k;
    int abs_bin_of_request;
    bit label_match;
    forever begin
      if (cursor_position[r] >= queued_ordinals.size()) begin
        fail($sformatf("region %0d request for bin %0d matches no event", r, request.bin));
        walk.ev = null;
        return;
      end
      ev = events[queued_ordinals[cursor_position[r]]];
      if (cursor_bin[r] >= ev.window) begin
        cursor_position[r]++;
        cursor_bin[r] = 0;
        continue;
      end
      k = ev.window - 1 - cursor_bin[r];
      abs_bin_of_request = ev.abs_end - k;
      label_match = int'(request.bin) == ((ev.end_label - k) & 255);
      if (ev.lost_accept[k]) begin
        cursor_bin[r]++;
        continue;
      end
      // A request decided before the sync marks reached the design may still go out.
      if (ev.lost_sync[k] && !(label_match && request_rise_cycle[r] <= last_sync_cycle + 2)) begin
        cursor_bin[r]++;
        continue;
      end
      // The design drops a bin that is too old when it reaches it. Any bin of this age at the
      // decision cycle of the present request was dropped, and no younger bin can have been.
      if (request_basis[r] - abs_bin_of_request >= ReadAgeLimit) begin
        ev.skipped_old[k][r] = 1'b1;
        cursor_bin[r]++;
        continue;
      end
      if (label_match) begin
        break;
      end
      fail($sformatf(
           "region %0d asked for bin %0d, expected %0d of event %0d",
           r,
           request.bin,
           (ev.end_label - k) & 255,
           ev.event_num
           ));
      walk.ev = null;
      return;
    end

    // Flags of the request
    begin
      bit held_expected;
      bit last_expected;
      held_expected = (abs_history[0] - abs_bin_of_request) >= Horizon;
      if (request.held != held_expected) begin
        fail(
            $sformatf(
            "region %0d bin %0d held %0d, expected %0d", r, request.bin, request.held, held_expected
            ));
      end
      if (int'(abs_bin - ev.abs_end) <= ev.late_limit) begin
        fail($sformatf("event %0d read before its window closed", ev.event_num));
      end
      last_expected = 1'b1;
      foreach (queued_ordinals[q]) begin
        event_c other = events[queued_ordinals[q]];
        int offset = other.abs_end - abs_bin_of_request;
        if (other.ordinal > ev.ordinal && !other.sealed && offset >= 0 && offset < other.window
            && !other.lost(
                int'(offset)
            )) begin
          last_expected = 1'b0;
        end
      end
      // A claim reaches the request two cycles after the accept, hence the margin
      if (held_expected && (request_rise_cycle[r] > last_sync_cycle + 6)
          && (request.last != last_expected)) begin
        fail(
            $sformatf(
            "region %0d bin %0d last %0d, expected %0d", r, request.bin, request.last, last_expected
            ));
      end
      if (request.held) begin
        held_reads++;
      end
    end

    ev.requested[k][r] = 1'b1;
    walk.intended = abs_bin_of_request;
    walk.ev = ev;
    walk.index = k;
    cursor_bin[r]++;
  endtask

  // The location is resolved when the request is taken and then follows moves and time-outs.
  task automatic start_walk(int r, walk_request_t request, walk_c walk);
    int age;
    walk.freed = 1'b0;
    walk.position = 0;
    walk.last = request.last;
    walk.label = int'(request.bin);
    walk.source = -1;
    age = (int'(tb.bin) - int'(request.bin)) & 255;
    if (!request.held && live_now(age)) begin
      walk.abs = abs_bin - age;
      return;
    end
    if (request.held || age >= int'(Horizon)) begin
      for (int h = 0; h < HoldDepth; h++) begin
        if (hold_valid[r][h] && hold_label[r][h] == int'(request.bin)) begin
          walk.source = h;
          walk.abs = hold_abs[r][h];
          return;
        end
      end
    end
    walk.freed = 1'b1;
  endtask

  // Delay before the first beat of a walk that has just reached the head of its queue
  task automatic walk_head_delay(int r, bit queued);
    if (walker_fast) begin
      walk_delay[r] = queued ? 0 : random_range(0, 1);
      walk_paced[r] = chance(walker_paced_percent);
    end else begin
      walk_delay[r] = random_range(0, 4);
      walk_paced[r] = 1'b0;
      if (chance(walker_stall_percent)) begin
        walk_delay[r] = random_range(50, 300);
        walker_stalls++;
      end
    end
  endtask

  function automatic walk_beat_t next_beat(int r, walk_c walk);
    walk_beat_t beat = '0;
    bin_c content;
    bit empty;
    empty = walk.freed || !world.exists(walk.abs) || !storable(walk.abs);
    if (walk.freed) begin
      beat.eos = 1'b1;
      beat.status = WalkExpired;
      return beat;
    end
    if (!empty) begin
      content = world[walk.abs];
      if (walk.position < content.hits[r].size()) begin
        beat.hit = content.hits[r][walk.position];
        return beat;
      end
    end
    beat.eos = 1'b1;
    beat.status = (!empty && content.truncated[r]) ? WalkTruncated : WalkComplete;
    return beat;
  endfunction

  task automatic walk_handshake(int r);
    walk_beat_t beat = walk_beat_next[r];
    walk_c walk = walks[r][0];
    event_c ev = walk.ev;
    int k = walk.index;
    walk_presenting[r] = 1'b0;
    walk_beat_cycle[r] = cycle;
    walk.position++;
    if (ev != null) begin
      if (!beat.eos) begin
        ev.streamed[k*NumRegions+r].push_back(beat.hit);
      end else begin
        ev.status[k][r] = beat.status;
        ev.delivered[k][r] = 1'b1;
        ev.delivered_cycle[k][r] = cycle;
        if (ev.status[k][r] == WalkExpired) begin
          expired_streams++;
        end
      end
    end
    if (beat.eos) begin
      if (walk.source >= 0 && walk.last) begin
        hold_valid[r][walk.source] = 1'b0;
      end
      void'(walks[r].pop_front());
      if (walks[r].size() != 0) begin
        walk_head_delay(r, 1'b1);
      end
    end
  endtask

  // TICK
  task automatic process_tick();
    int expiring = abs_bin - Horizon;
    bit late_any = |expire_late;

    // Expected hold requests
    for (int r = 0; r < NumRegions; r++) begin
      bit needed = 1'b0;
      bit recent = 1'b0;
      foreach (queued_ordinals[q]) begin
        event_c ev = events[queued_ordinals[q]];
        int k = ev.abs_end - expiring;
        if (!ev.sealed && k >= 0 && k < ev.window && !ev.lost(int'(k))) begin
          if (!ev.delivered[k][r]) begin
            needed = 1'b1;
          end else if (ev.delivered_cycle[k][r] >= cycle - 3) begin
            recent = 1'b1;
          end
        end
      end
      if (hold_need[r]) begin
        hold_requests++;
      end
      if (needed && !hold_need[r]) begin
        fail($sformatf("region %0d bin %0d needed but not held", r, expiring));
      end
      if (!needed && hold_need[r]) begin
        if (recent) begin
          spare_holds++;
        end else begin
          fail($sformatf("region %0d bin %0d held without need", r, expiring));
        end
      end
    end

    // Late bits of the expiring bin
    foreach (queued_ordinals[q]) begin
      event_c ev = events[queued_ordinals[q]];
      int k = ev.abs_end - expiring;
      if (!ev.sealed && k >= 0 && k < ev.window && late_any) begin
        ev.late_required[k] = 1'b1;
      end
    end

    // Buffer model: slot to hold or free, hold time-out
    for (int r = 0; r < NumRegions; r++) begin
      int taken = -1;
      if (hold_need[r]) begin
        for (int h = 0; h < HoldDepth; h++) begin
          if (!hold_valid[r][h] && taken < 0) begin
            taken = h;
          end
        end
        if (taken >= 0) begin
          hold_valid[r][taken] = 1'b1;
          hold_label[r][taken] = (int'(tb.bin) - int'(Horizon)) & 255;
          hold_abs[r][taken]   = expiring;
          holds_taken++;
        end else begin
          hold_refusals++;
        end
      end
      foreach (walks[r][w]) begin
        if (!walks[r][w].freed && walks[r][w].source < 0 && walks[r][w].abs == expiring) begin
          if (taken >= 0) begin
            walks[r][w].source = taken;
          end else begin
            walks[r][w].freed = 1'b1;
          end
        end
      end
      for (int h = 0; h < HoldDepth; h++) begin
        if (hold_valid[r][h] && (abs_bin - hold_abs[r][h]) >= HoldAgeLimit) begin
          hold_valid[r][h] = 1'b0;
          foreach (walks[r][w]) begin
            if (walks[r][w].source == h) begin
              walks[r][w].freed = 1'b1;
            end
          end
        end
      end
    end
  endtask

  // SYNC
  task automatic process_sync();
    for (int r = 0; r < NumRegions; r++) begin
      for (int h = 0; h < HoldDepth; h++) begin
        hold_valid[r][h] = 1'b0;
      end
      foreach (walks[r][w]) begin
        walks[r][w].freed = 1'b1;
      end
    end
    foreach (queued_ordinals[q]) begin
      event_c ev = events[queued_ordinals[q]];
      if (!ev.sealed) begin
        for (int k = 0; k < ev.window; k++) begin
          bit all_delivered = 1'b1;
          for (int r = 0; r < NumRegions; r++) begin
            all_delivered = all_delivered && ev.delivered[k][r];
          end
          if (!all_delivered) begin
            ev.lost_sync[k] = 1'b1;
          end
          if ((abs_bin - (ev.abs_end - k)) < Horizon) begin
            ev.late_required[k] = 1'b1;
          end
        end
      end
    end
  endtask

  // ACCEPT
  task automatic process_accept();
    event_c ev = new();
    int age;
    ev.ordinal = events.size();
    ev.owner = ev.ordinal;
    ev.event_num = event_count;
    event_count = (event_count + 1) % 65536;
    ev.end_label = (int'(accept.bin) - int'(accept.latency)) & 255;
    ev.abs_end = abs_bin - ((int'(tb.bin) - ev.end_label) & 255);
    ev.window = int'(accept.window);
    ev.late_limit = int'(accept.late_limit);
    ev.accept_cycle = cycle;
    if (cluster_next_accept) begin
      place_cluster(ev.abs_end - (ev.window - 1));
      cluster_next_accept = 1'b0;
    end
    age = (int'(tb.bin) - ev.end_label) & 255;
    for (int k = 0; k < ev.window; k++) begin
      ev.lost_accept[k] = !live_now(age + k);
    end
    ev.header_end = ev.end_label;
    ev.header_window = ev.window;

    // A repeat must continue the numbers of the event it repeats, so after a sync a spare
    // record starts a new run.
    if (queue_model + (alloc_pending >= 0 ? 1 : 0) < int'(QueueDepth)) begin
      ev.kind = KindQueued;
      queued_ordinals.push_back(ev.ordinal);
      youngest_is_record = 1'b0;
      youngest_ordinal = ev.ordinal;
      youngest_fresh = 1'b1;
      alloc_pending = ev.ordinal;
    end else if (records_open < int'(SkipDepth) || !youngest_fresh) begin
      if (records_open >= 2 * int'(SkipDepth)) begin
        fail($sformatf("accept %0d sent with no record left", ev.event_num));
      end
      ev.kind = KindRecord;
      records_open++;
      record_ordinals.push_back(ev.ordinal);
      youngest_is_record = 1'b1;
      youngest_ordinal   = ev.ordinal;
      youngest_fresh     = 1'b1;
    end else begin
      event_c owner = events[youngest_ordinal];
      ev.kind  = KindRepeat;
      ev.owner = youngest_ordinal;
      if (owner.kind == KindQueued) begin
        queue_owned_repeats++;
      end
      ev.header_end = owner.header_end;
      ev.header_window = owner.header_window;
    end
    events.push_back(ev);
    coverage_pending.push_back(ev.ordinal);
  endtask

  // BODY AND SEAL
  task automatic check_frame(event_c ev, logic [WordW-1:0] hits[$], trailer_t trailer);
    logic [WordW-1:0] expected[$];
    bit [WindowMax-1:0] truncated_expected = '0;
    bit [WindowMax-1:0] late_expected = '0;
    for (int k = ev.window - 1; k >= 0; k--) begin
      if (ev.lost(k)) begin
        truncated_expected[k] = 1'b1;
      end
      if (ev.late_required[k]) begin
        late_expected[k] = 1'b1;
      end
      for (int r = 0; r < NumRegions; r++) begin
        buf_hit_t sorted[$];
        if (ev.requested[k][r]) begin
          if (ev.status[k][r] != WalkComplete) begin
            truncated_expected[k] = 1'b1;
          end
        end else if (!ev.lost(k)) begin
          if (ev.skipped_old[k][r] || (abs_bin - (ev.abs_end - k)) >= ReadAgeLimit) begin
            truncated_expected[k] = 1'b1;
          end else begin
            fail($sformatf("event %0d bin %0d never read from region %0d", ev.event_num, k, r));
          end
        end
        sorted = ev.streamed[k*NumRegions+r];
        sort_hits(sorted);
        foreach (sorted[h]) begin
          hit_word_t word;
          word.kind = WordHit;
          word.col  = {RegionW'(r), sorted[h].col};
          word.row  = sorted[h].row;
          word.bin  = BinW'(ev.end_label - k);
          word.tot  = sorted[h].tot;
          expected.push_back(word);
        end
      end
    end

    if (hits.size() != expected.size()) begin
      fail($sformatf(
           "event %0d has %0d hits, expected %0d", ev.event_num, hits.size(), expected.size()));
    end else begin
      foreach (expected[h]) begin
        if (hits[h] != expected[h]) begin
          fail($sformatf(
               "event %0d hit %0d is %h, expected %h", ev.event_num, h, hits[h], expected[h]));
          break;
        end
      end
    end
    hits_checked += hits.size();

    if (trailer.kind != WordTrailer || trailer.skipped || trailer.window_unknown) begin
      fail($sformatf("event %0d trailer type or flags wrong: %h", ev.event_num, trailer));
    end
    if (int'(trailer.hit_count) != expected.size()) begin
      fail($sformatf(
           "event %0d trailer count %0d, expected %0d",
           ev.event_num,
           trailer.hit_count,
           expected.size()
           ));
    end
    if (trailer.truncated != truncated_expected) begin
      fail($sformatf(
           "event %0d truncated mask %b, expected %b",
           ev.event_num,
           trailer.truncated,
           truncated_expected
           ));
    end
    if (trailer.late != late_expected) begin
      fail($sformatf(
           "event %0d late mask %b, expected %b", ev.event_num, trailer.late, late_expected));
    end
    truncated_bins += $countones(truncated_expected);
    late_bins += $countones(late_expected);
  endtask

  task automatic body_word(body_word_t word);
    header0_t header0;
    header1_t header1;
    trailer_t trailer;
    header0 = header0_t'(word.data);
    header1 = header1_t'(word.data);
    trailer = trailer_t'(word.data);
    if (drain_words > 0) begin
      drain_words--;
      if (drain_words == 0 && drain_sealed) begin
        release_drain();
      end
    end
    case (parse_state)
      ParseHeader0: begin
        if (word.reserve || header0.kind != WordHeader || header0.second) begin
          fail($sformatf("expected header 0, got %h reserve %0d", word.data, word.reserve));
          return;
        end
        if (frame_ordinal >= events.size()) begin
          fail("frame without an accept");
          return;
        end
        frame_event = events[frame_ordinal];
        frame_ordinal++;
        if (header0.chip_id != chip_id || int'(header0.event_num) != frame_event.event_num) begin
          fail($sformatf(
               "header 0 chip %h event %0d, expected event %0d",
               header0.chip_id,
               header0.event_num,
               frame_event.event_num
               ));
        end
        parse_state = ParseHeader1;
      end
      ParseHeader1: begin
        if (word.reserve || header1.kind != WordHeader || !header1.second
            || int'(header1.end_bin) != frame_event.header_end
            || int'(header1.window) != frame_event.header_window) begin
          fail($sformatf(
               "event %0d header 1 %h, expected E %0d W %0d",
               frame_event.event_num,
               word.data,
               frame_event.header_end,
               frame_event.header_window
               ));
        end
        parse_state = (frame_event.kind == KindQueued) ? ParseBody : ParseTrailer;
      end
      ParseBody: begin
        if (word.reserve) begin
          frame_event.body_end_cycle = cycle;
          awaiting_seal.push_back(frame_event);
          parse_state = ParseHeader0;
          start_drain(frame_event);
          frame_written(frame_event);
        end else if (word.data[WordW-1-:2] != WordHit) begin
          fail($sformatf("event %0d body word %h is not a hit", frame_event.event_num, word.data));
        end else begin
          frame_event.frame_words.push_back(word.data);
        end
      end
      ParseTrailer: begin
        bit [WindowMax-1:0] bits = window_bits(frame_event.header_window);
        if (word.reserve || trailer.kind != WordTrailer || trailer.hit_count != 0
            || trailer.truncated != bits || trailer.late != 0 || !trailer.skipped
            || trailer.window_unknown != (frame_event.kind == KindRepeat)) begin
          fail($sformatf("event %0d skipped trailer %h", frame_event.event_num, word.data));
        end
        frames_skipped++;
        if (frame_event.kind == KindRepeat) begin
          repeat_frames++;
        end
        parse_state = ParseHeader0;
        frame_written(frame_event);
      end
      default: ;
    endcase
  endtask

  // A record leaves the skip FIFO once its own frame and its repeated frames are written.
  task automatic frame_written(event_c ev);
    int owner = ev.owner;
    if (events[owner].kind != KindRecord) begin
      return;
    end
    if (ev.ordinal + 1 < events.size() && events[ev.ordinal+1].kind == KindRepeat
        && events[ev.ordinal+1].owner == owner) begin
      return;
    end
    if (record_ordinals.size() == 0 || record_ordinals[0] != owner) begin
      fail($sformatf("record of event %0d written out of order", events[owner].event_num));
      return;
    end
    void'(record_ordinals.pop_front());
    records_open--;
  endtask

  // A queued event keeps its entry after the seal until its repeated frames are written.
  task automatic start_drain(event_c ev);
    int words = 0;
    for (int n = ev.ordinal + 1; n < events.size(); n++) begin
      if (events[n].kind != KindRepeat || events[n].owner != ev.ordinal) begin
        break;
      end
      words += 3;
    end
    drain_ordinal = ev.ordinal;
    drain_words   = words;
    drain_sealed  = 1'b0;
  endtask

  task automatic release_drain();
    queue_model--;
    drain_ordinal = -1;
    drain_sealed  = 1'b0;
  endtask

  // Whether the design may already have released the draining entry that the model still holds.
  function automatic bit drain_uncertain();
    return (drain_ordinal >= 0) && (drain_words > 0) && (drain_words <= int'(DrainSlack));
  endfunction

  task automatic seal_word(logic [WordW-1:0] data);
    event_c ev;
    if (awaiting_seal.size() == 0) begin
      fail("seal without a reserved trailer");
      return;
    end
    ev = awaiting_seal.pop_front();
    if (ev.ordinal == drain_ordinal && drain_words > 0) begin
      drain_sealed = 1'b1;
    end else begin
      queue_model--;
    end
    if ((abs_bin - ev.abs_end) < Horizon) begin
      fail($sformatf("event %0d sealed at age %0d", ev.event_num, abs_bin - ev.abs_end));
    end
    check_frame(ev, ev.frame_words, trailer_t'(data));
    ev.sealed = 1'b1;
    frames_sealed++;
  endtask

  // Whether the oldest record could leave the skip FIFO in the coming cycle, in which case
  // an accept could be recorded or repeated and the model cannot tell which.
  function automatic bit skip_pop_uncertain();
    if (records_open < int'(SkipDepth) || record_ordinals.size() == 0) begin
      return 1'b0;
    end
    return frame_ordinal > record_ordinals[0];
  endfunction

  // Inputs computed at the clock edge are applied at the falling edge.
  timebase_t tb_next;
  logic [NumRegions-1:0] expire_late_next;
  logic [NumRegions-1:0] walk_req_ready_next;
  logic [NumRegions-1:0] walk_valid_next;
  walk_beat_t [NumRegions-1:0] walk_beat_next_beat;
  logic body_ready_next;
  logic seal_ready_next;
  accept_t accept_next;
  logic [WindowW-1:0] cfg_window_next;
  logic [LateLimitW-1:0] cfg_late_limit_next;

  always @(negedge clk) begin
    tb = tb_next;
    tb_ahead = timebase_ahead.tb;
    expire_late = expire_late_next;
    walk_req_ready = walk_req_ready_next;
    walk_valid = walk_valid_next;
    walk_beat = walk_beat_next_beat;
    body_ready = body_ready_next;
    seal_ready = seal_ready_next;
    accept = accept_next;
    cfg.window = cfg_window_next;
    cfg.late_limit = cfg_late_limit_next;
  end

  // OBSERVE AND DRIVE
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= cycle + 1;
    end else begin
      observe();
      drive();
      cycle <= cycle + 1;
    end
  end

  task automatic observe();
    // Checks against the model as it stood one cycle ago
    if (coverage !== coverage_model) begin
      fail($sformatf("coverage differs: %h, expected %h", coverage, coverage_model));
    end
    if (!((int'(queue_level) == queue_model)
        || (drain_sealed && drain_uncertain() && int'(queue_level) == queue_model - 1))
        || queue_high != (int'(queue_level) >= int'(QueueBusyLevel))) begin
      fail($sformatf("queue level %0d high %0d, expected %0d", queue_level, queue_high, queue_model
           ));
    end
    if (skipped) begin
      skipped_pulses++;
    end
    if (skipped != skip_pipe[1]) begin
      fail($sformatf("skipped pulse %0d, expected %0d", skipped, skip_pipe[1]));
    end
    skip_pipe[1] = skip_pipe[0];
    skip_pipe[0] = 1'b0;
    if (frame_done) begin
      frame_pulses++;
    end

    // Request rise points and withdrawals
    // A request was decided in the cycle before it rose, against that cycle's bin.
    for (int r = 0; r < NumRegions; r++) begin
      if (walk_req_valid[r] && !request_seen[r]) begin
        request_basis[r] = abs_history[1];
        request_rise_cycle[r] = cycle;
        request_seen[r] = 1'b1;
      end
      if (!walk_req_valid[r] && request_seen[r]) begin
        stale_withdrawals++;
        request_seen[r] = 1'b0;
      end
    end

    // Claims clear the last-reader flag of queued walks of live bins, as the walker does
    for (int r = 0; r < NumRegions; r++) begin
      foreach (walks[r][w]) begin
        if (claim_covers(walk_req[r].claim, BinW'(walks[r][w].label), walks[r][w].source >= 0))
        begin
          walks[r][w].last = 1'b0;
        end
      end
    end

    // Walker handshakes
    for (int r = 0; r < NumRegions; r++) begin
      if (walk_valid[r] && walk_ready[r]) begin
        walk_handshake(r);
      end
      if (walk_req_valid[r] && walk_req_ready[r]) begin
        walk_c walk = new();
        take_request(r, walk_req[r], walk);
        start_walk(r, walk_req[r], walk);

        // A request at the read-age limit must have been withdrawn
        if ((walk.ev != null) && (abs_history[0] - walk.intended >= int'(ReadAgeLimit))) begin
          fail($sformatf("region %0d request for bin %0d taken at age %0d", r, walk_req[r].bin,
                         abs_history[0] - walk.intended));
        end
        if (walk.ev != null && !walk.freed && walk.abs != walk.intended) begin
          fail($sformatf(
               "region %0d request for bin %0d reached bin %0d instead of %0d (now %0d, rise %0d)",
               r,
               walk_req[r].bin,
               walk.abs,
               walk.intended,
               abs_history[1],
               request_rise_cycle[r]
               ));
        end
        walks[r].push_back(walk);
        if (walks[r].size() == 1) begin
          walk_head_delay(r, 1'b0);
        end
        request_seen[r] = 1'b0;
      end
    end

    // Frame side
    if (body_valid && body_ready) begin
      body_word(body);
    end
    if (seal_valid && seal_ready) begin
      seal_word(seal_data);
    end

    if (tb.tick) begin
      process_tick();
    end
    if (tb.sync) begin
      process_sync();
      event_count = 0;
      youngest_fresh = 1'b0;
    end

    // Coverage, level and pulse expectations, one cycle late as in the design
    if (tb.sync) begin
      coverage_model = '0;
    end else if (tb.tick) begin
      coverage_model[tb.bin[SlotW-1:0]] = 1'b0;
    end
    if (alloc_pending >= 0 && events[alloc_pending].accept_cycle == cycle - 1) begin
      queue_model++;
      alloc_pending = -1;
    end
    while (coverage_pending.size() > 0 && events[coverage_pending[0]].accept_cycle == cycle - 1) begin
      event_c ev = events[coverage_pending.pop_front()];
      int age = int'(abs_bin - ev.abs_end);
      if (tb.tick) begin
        age = age - 1;
      end
      if (!tb.sync) begin
        for (int k = 0; k < ev.window; k++) begin
          if (age + k < int'(Horizon) - 1) begin
            coverage_model[SlotW'(ev.end_label-k)] = 1'b1;
          end
        end
      end
    end
    if (accept.valid) begin
      process_accept();
      skip_pipe[0] = events[events.size()-1].kind != KindQueued;
    end
  endtask

  task automatic drive();
    timebase_t next;

    // Time base of the coming cycle, generated one cycle ago
    abs_history[3] = abs_history[2];
    abs_history[2] = abs_history[1];
    abs_history[1] = abs_history[0];
    next = timebase_ahead.tb;
    since = timebase_ahead.since;
    quarantine = timebase_ahead.quarantine;
    if (next.sync) begin
      last_sync_cycle = cycle + 1;
      epoch_start.push_back(abs_bin);
      epoch_quarantine.push_back(quarantine);
    end else if (next.tick) begin
      abs_bin++;
      if (!world.exists(abs_bin)) begin
        world[abs_bin] = make_bin();
      end
      if (world.exists(abs_bin - 600)) begin
        world.delete(abs_bin - 600);
      end
    end
    abs_history[0] = abs_bin;
    tb_next = next;

    // Late bits reported with the tick
    for (int r = 0; r < NumRegions; r++) begin
      int expiring = abs_bin - Horizon;
      expire_late_next[r] = next.tick && world.exists(expiring) && storable(expiring) &&
          world[expiring].late[r];
    end

    // Walkers
    for (int r = 0; r < NumRegions; r++) begin
      walk_req_ready_next[r] = (walks[r].size() < walker_depth)
          && (walker_fast || chance(walk_ready_percent));
      if (walks[r].size() != 0) begin
        if (!walk_presenting[r]) begin
          if (walk_delay[r] > 0) begin
            walk_delay[r]--;
          end else if (walker_fast ? (!walk_paced[r] || cycle - walk_beat_cycle[r] >= 1)
                                   : chance(beat_percent)) begin
            walk_beat_next[r]  = next_beat(r, walks[r][0]);
            walk_presenting[r] = 1'b1;
          end
        end
        walk_valid_next[r] = walk_presenting[r];
        walk_beat_next_beat[r] = walk_presenting[r] ? walk_beat_next[r] : '0;
      end else begin
        walk_valid_next[r] = 1'b0;
        walk_beat_next_beat[r] = '0;
      end
    end

    // Frame side
    body_ready_next = !body_stall && chance(body_ready_percent);
    seal_ready_next = chance(seal_ready_percent);

    // Accepts
    accept_next = '0;
    if (accept_request && !skip_pop_uncertain() && !drain_uncertain()
        && (!accept_with_sync || next.sync)) begin
      accept_request = 1'b0;
      cfg_window_next = WindowW'(accept_window);
      cfg_late_limit_next = LateLimitW'(accept_late_limit);
      accept_next = '{
          valid: 1'b1,
          bin: next.bin - BinW'(accept_delay),
          latency: LatencyW'(accept_latency),
          window: WindowW'(window_clamp(accept_window)),
          late_limit: LateLimitW'(accept_late_limit)
      };
      if (sync_after_accept) begin
        sync_after_accept = 1'b0;
        sync_request = 1'b1;
      end
    end
    if (next.sync) begin
      accept_with_sync = 1'b0;
    end

    // Time base of the cycle after, with the late limit of the coming cycle for a sync
    timebase_ahead =
        advance_timebase(timebase_ahead, sync_request, int'(cfg_late_limit_next), cycle + 1);
    sync_request = 1'b0;
  endtask

  // STIMULUS
  task automatic wait_bins(int count);
    repeat (count * BinCycles) @(posedge clk);
  endtask

  task automatic send_accept(int latency, int window, int late_limit);
    accept_latency = latency;
    accept_window = window;
    accept_late_limit = late_limit;
    accept_delay = random_range(0, 1);
    accept_request = 1'b1;
    while (accept_request) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic send_sync();
    repeat (6) @(posedge clk);
    sync_request = 1'b1;
    while (sync_request) begin
      @(posedge clk);
    end
    repeat (6) @(posedge clk);
  endtask

  // An accept one cycle before the sync belongs to the old time base, one in the sync cycle
  // to the new one.
  task automatic send_accept_at_sync(int latency, bit same_cycle);
    accept_latency = latency;
    accept_window = WindowMax;
    accept_late_limit = 25;
    accept_delay = 0;
    accept_with_sync = same_cycle;
    accept_request = 1'b1;
    if (same_cycle) begin
      sync_request = 1'b1;
    end
    sync_after_accept = !same_cycle;
    while (accept_request || sync_after_accept || sync_request) begin
      @(posedge clk);
    end
    repeat (6) @(posedge clk);
  endtask

  task automatic random_accepts(int count, int gap_low, int gap_high);
    for (int n = 0; n < count; n++) begin
      int window = random_range(1, WindowMax);
      if (chance(3)) begin
        window = chance(50) ? 0 : 12;
      end
      send_accept(random_range(LatencyMin, LatencyMax), window, random_range(25, 100));
      repeat (random_range(gap_low, gap_high)) @(posedge clk);
    end
  endtask

  // 300 hits in one bin, across the boundary of regions 0 and 1 (columns 24 to 39)
  function automatic void place_cluster(int abs);
    bin_c content = world[abs];
    for (int r = 0; r < 2; r++) begin
      content.hits[r].delete();
      for (int h = 0; h < ClusterHits / 2; h++) begin
        buf_hit_t hit;
        hit.col = ColW'((r == 0) ? random_range(24, 31) : random_range(0, 7));
        hit.row = RowW'(random_range(100, 140));
        hit.tot = TotW'(random_word());
        content.hits[r].push_back(hit);
      end
    end
  endfunction

  // One event at L = 100 and W = 8 on a quiet chip, with the frame side always ready. Returns
  // the cycles from the accept to the trailer reserve word and the hold requests meanwhile.
  task automatic measure_event(bit cluster, int depth, output int cycles, output int holds);
    event_c ev;
    int holds_before;
    walker_depth = depth;
    cluster_next_accept = cluster;
    holds_before = hold_requests;
    send_accept(LatencyMax, WindowMax, 50);
    ev = events[events.size()-1];
    for (int guard = 0; guard < 4000 && ev.body_end_cycle < 0; guard++) begin
      @(posedge clk);
    end
    cycles = (ev.body_end_cycle < 0) ? -1 : ev.body_end_cycle - ev.accept_cycle;
    wait_bins(30);
    holds = hold_requests - holds_before;
  endtask

  task automatic drain();
    int guard = 0;
    body_stall = 1'b0;
    body_ready_percent = 100;
    seal_ready_percent = 100;
    while ((frames_sealed + frames_skipped) < events.size() && guard < 4000 * int'(BinCycles)) begin
      @(posedge clk);
      guard++;
    end
  endtask

  initial begin
    cfg = CfgReset;
    chip_id = 8'hA7;
    tb_next = '0;
    tb_ahead = '0;
    expire_late_next = '0;
    walk_req_ready_next = '0;
    walk_valid_next = '0;
    walk_beat_next_beat = '0;
    body_ready_next = 1'b0;
    seal_ready_next = 1'b0;
    accept_next = '0;
    cfg_window_next = cfg.window;
    cfg_late_limit_next = cfg.late_limit;
    quarantine = int'(cfg.late_limit);
    timebase_ahead = '{tb: '0, phase: 0, since: 0, quarantine: quarantine};
    epoch_start.push_back(0);
    epoch_quarantine.push_back(quarantine);
    world[0] = make_bin();
    for (int r = 0; r < NumRegions; r++) begin
      walk_presenting[r] = 1'b0;
      walk_beat_cycle[r] = 0;
      cursor_position[r] = 0;
      cursor_bin[r] = 0;
      request_seen[r] = 1'b0;
      for (int h = 0; h < HoldDepth; h++) begin
        hold_valid[r][h] = 1'b0;
      end
    end
    repeat (5) @(negedge clk);

    // The design takes this value at the first edge out of reset
    timebase_ahead = advance_timebase(timebase_ahead, 1'b0, int'(cfg.late_limit), cycle);
    tb_ahead = timebase_ahead.tb;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Accepts in the quarantine after reset lose every bin
    wait_bins(20);
    send_accept(30, 4, 50);
    send_accept(26, 8, 40);
    wait_bins(80);

    // Ordinary traffic, some windows overlapping
    $display("phase: random accepts");
    random_accepts(40, 20, 600);
    for (int n = 0; n < 10; n++) begin
      send_accept(60, 8, 50);
      send_accept(61, 8, 50);
      send_accept(40, 3, 30);
      wait_bins(random_range(5, 60));
    end
    wait_bins(200);

    // Queue full with skipped accepts, frames must keep accept order
    $display("phase: queue full");
    body_stall = 1'b1;
    for (int n = 0; n < 40; n++) begin
      send_accept(60, random_range(1, 8), 50);
    end
    wait_bins(20);
    body_stall = 1'b0;
    for (int n = 0; n < 12; n++) begin
      send_accept(60, 4, 50);
      repeat (random_range(4, 40)) @(posedge clk);
    end
    wait_bins(300);

    // Skipped accepts between seals, as in the overtaking case
    $display("phase: skip order");
    for (int n = 0; n < 16; n++) begin
      send_accept(60, 2, 50);
    end
    wait_bins(60);
    for (int n = 0; n < 30; n++) begin
      send_accept(60, 2, 50);
      repeat (random_range(10, 120)) @(posedge clk);
    end
    wait_bins(300);

    // A repeat that follows a queued event
    $display("phase: repeat after queued");
    body_ready_percent = 100;
    for (int n = 0; n < 16; n++) begin
      send_accept(25, 1, 25);
      wait_bins(5);
    end
    body_stall = 1'b1;
    for (int n = 0; n < 17; n++) begin
      send_accept(25, random_range(1, 8), 25);
    end
    for (
        int guard = 0; guard < 200 * int'(BinCycles) && queue_model >= int'(QueueDepth); guard++
    ) begin
      @(posedge clk);
    end
    send_accept(25, 2, 25);
    send_accept(25, 3, 25);
    wait_bins(10);
    body_stall = 1'b0;
    body_ready_percent = 80;
    wait_bins(200);

    // Sync while frames are being read
    $display("phase: sync in extraction");
    hits_mean = 6;
    cluster_percent = 20;
    body_ready_percent = 30;
    for (int n = 0; n < 6; n++) begin
      send_accept(30, 8, 25);
    end
    wait_bins(4);
    send_sync();
    body_ready_percent = 80;
    wait_bins(10);
    send_accept(40, 4, 30);

    // Window straddling the oldest live bin as the quarantine ends
    for (int guard = 0; guard < 200 * int'(BinCycles) && since != quarantine + 33; guard++) begin
      @(posedge clk);
    end
    send_accept(30, 8, 30);
    wait_bins(80);
    random_accepts(10, 50, 400);
    for (int n = 0; n < 4; n++) begin
      send_accept(30, 8, 25);
    end
    wait_bins(2);
    send_sync();
    wait_bins(100);
    send_accept(30, 8, 25);
    send_accept_at_sync(30, 1'b1);
    wait_bins(150);
    send_accept(30, 8, 25);
    send_accept_at_sync(30, 1'b0);
    wait_bins(200);
    hits_mean = 2;
    cluster_percent = 3;

    // Link stall longer than the bin counter wrap
    $display("phase: link stall");
    body_stall = 1'b1;
    for (int n = 0; n < 6; n++) begin
      send_accept(random_range(30, 90), 8, random_range(25, 60));
      wait_bins(random_range(2, 30));
    end
    for (int n = 0; n < 30; n++) begin
      send_accept(50, random_range(1, 8), 50);
    end
    wait_bins(StallBins);
    body_stall = 1'b0;
    wait_bins(400);

    // Mixed traffic with syncs
    $display("phase: mixed");
    body_ready_percent = 60;
    walk_ready_percent = 40;
    beat_percent = 60;
    random_accepts(30, 4, 200);
    send_sync();
    wait_bins(60);
    random_accepts(30, 4, 300);

    // Link stalls of random length under random traffic
    $display("phase: random stalls");
    walk_ready_percent = 70;
    beat_percent = 85;
    for (int round = 0; round < 8; round++) begin
      body_stall = 1'b1;
      random_accepts(random_range(2, 20), 4, 100);
      wait_bins(random_range(0, 150));
      body_stall = 1'b0;
      random_accepts(random_range(5, 20), 4, 400);
      if (chance(30)) begin
        send_sync();
      end
    end

    // Walkers that queue requests, at the timing of the walker contract
    $display("phase: queued walkers");
    walker_fast = 1'b1;
    for (int round = 0; round < 6; round++) begin
      walker_depth = random_range(2, 4);
      body_ready_percent = (round % 2 == 0) ? 100 : 40;
      body_stall = (round == 3);
      random_accepts(15, 4, 300);
      body_stall = 1'b0;
      wait_bins(random_range(0, 100));
    end
    hits_mean = 0;
    cluster_percent = 40;
    random_accepts(20, 4, 200);
    hits_mean = 2;
    cluster_percent = 3;

    // Walkers that stall for long spells while holding queued requests
    $display("phase: stalling walkers");
    walker_fast = 1'b0;
    walker_depth = 3;
    walker_stall_percent = 4;
    body_ready_percent = 70;
    random_accepts(30, 4, 300);
    send_sync();
    random_accepts(10, 4, 100);
    walker_stall_percent = 0;

    sync_while_full();
    seal_during_repeats();
    vetoed_edges();

    drain();
    repeat (20) @(posedge clk);

    // Extraction time on a quiet chip, with the contract walker and one taking a request only
    // when idle
    $display("phase: measurement");
    walker_fast = 1'b1;
    walker_paced_percent = 0;
    hits_mean = 0;
    cluster_percent = 0;
    truncated_percent = 0;
    late_percent = 0;
    body_ready_percent = 100;
    seal_ready_percent = 100;
    wait_bins(LatencyMax + WindowMax + 4);
    begin
      int empty_cycles[2];
      int empty_holds[2];
      int cluster_cycles[2];
      int cluster_holds[2];
      for (int depth = 2; depth >= 1; depth--) begin
        measure_event(1'b0, depth, empty_cycles[depth-1], empty_holds[depth-1]);
        measure_event(1'b1, depth, cluster_cycles[depth-1], cluster_holds[depth-1]);
        $display("measure: walker depth %0d, L = %0d, W = %0d: empty event %0d cycles from accept to last body word (%0d hold requests), %0d-hit cluster event %0d cycles (%0d hold requests)",
                 depth, LatencyMax, WindowMax, empty_cycles[depth-1], empty_holds[depth-1],
                 ClusterHits, cluster_cycles[depth-1], cluster_holds[depth-1]);
      end
      if (empty_cycles[1] < 0 || empty_cycles[1] > int'(EmptyEventLimit) || empty_holds[1] != 0) begin
        fail($sformatf("empty event took %0d cycles and %0d hold requests, limit %0d cycles",
                       empty_cycles[1], empty_holds[1], EmptyEventLimit));
      end
      if (cluster_cycles[1] < 0 || cluster_cycles[0] < 0 || empty_cycles[0] < 0) begin
        fail("a measured event left no frame");
      end
    end
    drain();
    repeat (20) @(posedge clk);

    // Totals
    if ((frames_sealed + frames_skipped) != events.size()) begin
      fail($sformatf("%0d accepts but %0d frames", events.size(), frames_sealed + frames_skipped));
    end
    if (frame_pulses != frames_sealed + frames_skipped) begin
      fail($sformatf("%0d frame pulses for %0d frames", frame_pulses, frames_sealed + frames_skipped
           ));
    end
    if (skipped_pulses != frames_skipped) begin
      fail($sformatf("%0d skipped pulses for %0d skipped frames", skipped_pulses, frames_skipped));
    end
    if (held_reads == 0 || repeat_frames == 0 || queue_owned_repeats == 0
        || expired_streams == 0 || hold_refusals == 0 || spare_holds > 50 || stale_withdrawals == 0
        || walker_stalls == 0) begin
      fail($sformatf(
           "scenario not reached: held %0d repeats %0d/%0d expired %0d refused %0d",
           held_reads,
           repeat_frames,
           queue_owned_repeats,
           expired_streams,
           hold_refusals
           ));
    end
    $display("events %0d sealed %0d skipped %0d repeated %0d hits %0d", events.size(),
             frames_sealed, frames_skipped, repeat_frames, hits_checked);
    $display("held reads %0d holds %0d refused %0d spare %0d expired streams %0d", held_reads,
             holds_taken, hold_refusals, spare_holds, expired_streams);
    $display("truncated bins %0d late bins %0d stale withdrawals %0d walker stalls %0d",
             truncated_bins, late_bins, stale_withdrawals, walker_stalls);
    if (errors != 0) begin
      $fatal(1, "FAIL tb_match: %0d errors", errors);
    end
    $display("PASS tb_match");
    $finish;
  end

  // Queue and skip records full across syncs, with the frame side stalled. Every frame must carry
  // the number its accept got from the count above, restarting at 0 after each sync, in accept
  // order. Once the spare records are used up the design must refuse further accepts.
  task automatic sync_while_full();
    int runs = 0;
    $display("phase: sync while full");
    wait_bins(300);
    body_stall = 1'b1;
    for (int n = 0; n < int'(QueueDepth + SkipDepth) + 4; n++) begin
      send_accept(60, random_range(1, 8), 50);
    end
    if (queue_model != int'(QueueDepth) || records_open != int'(SkipDepth)) begin
      fail($sformatf("queue %0d and records %0d not full", queue_model, records_open));
    end
    send_sync();
    for (int n = 0; n < 5; n++) begin
      send_accept(60, random_range(1, 8), 50);
    end
    send_sync();
    send_sync();
    for (int n = 0; n < 3; n++) begin
      send_accept(40, random_range(1, 8), 30);
    end

    // Use up the spare records, one sync and two accepts each
    while (accept_room && runs < 2 * int'(SkipDepth)) begin
      send_sync();
      send_accept(60, 2, 50);
      if (accept_room) begin
        send_accept(60, 3, 50);
      end
      runs++;
    end
    if (records_open != 2 * int'(SkipDepth) || accept_room) begin
      fail($sformatf("room %0d with %0d records held", accept_room, records_open));
    end
    $display("sync while full: %0d records held after %0d more syncs", records_open, runs);

    wait_bins(10);
    body_stall = 1'b0;
    wait_bins(400);
    if (!accept_room) begin
      fail("no room after the frame side drained");
    end
  endtask

  // An entry sealed while the writer is still on its repeated frames must keep its slot until the
  // last of them is written. Otherwise a new accept takes the slot, the writer marks the new entry
  // written, and its frame and every later one never come.
  task automatic quick_accept();
    accept_latency = 25;
    accept_window = 1;
    accept_late_limit = 25;
    accept_delay = 0;
    accept_request = 1'b1;
    while (accept_request) begin
      @(posedge clk);
    end
    repeat (2) @(posedge clk);
  endtask

  task automatic seal_during_repeats();
    int first;
    int owner;
    int guard;
    int frames_before;
    $display("phase: seal during repeats");
    body_stall = 1'b0;
    body_ready_percent = 100;
    seal_ready_percent = 100;
    for (
        guard = 0;
        guard < 600 * int'(BinCycles)
         && (queue_model != 0 || records_open != 0 || frame_ordinal != events.size());
        guard++
    ) begin
      @(posedge clk);
    end
    if (queue_model != 0 || records_open != 0) begin
      fail($sformatf("queue %0d and records %0d not empty", queue_model, records_open));
    end

    // Queue full of written events, then a full set of records behind a stalled body side
    first = events.size();
    for (int n = 0; n < int'(QueueDepth); n++) begin
      send_accept(25, 1, 25);
      wait_bins(5);
    end
    body_stall = 1'b1;
    for (int n = 0; n < int'(SkipDepth); n++) begin
      quick_accept();
    end

    // The first slot freed goes to the next accept, and the six after it repeat that event
    for (guard = 0; guard < 200 * int'(BinCycles) && queue_model >= int'(QueueDepth); guard++) begin
      @(posedge clk);
    end
    owner = events.size();
    for (int n = 0; n < 7; n++) begin
      quick_accept();
    end
    if (events[owner].kind != KindQueued || events[owner+6].kind != KindRepeat
        || events[owner+6].owner != owner) begin
      fail($sformatf(
           "accepts %0d to %0d not one queued event and six repeats",
           owner - first,
           owner + 6 - first
           ));
    end

    // Let the writer into the repeats and stop it with three of them left
    body_stall = 1'b0;
    for (guard = 0; guard < 400 * int'(BinCycles) && frame_ordinal <= owner + 3; guard++) begin
      @(posedge clk);
    end
    body_stall = 1'b1;
    for (guard = 0; guard < 200 * int'(BinCycles) && !events[owner].sealed; guard++) begin
      @(posedge clk);
    end
    if (!events[owner].sealed || drain_ordinal != owner || drain_words <= int'(DrainSlack)) begin
      fail($sformatf(
           "event %0d sealed %0d with %0d words of its repeats left",
           events[owner].event_num,
           events[owner].sealed,
           drain_words
           ));
    end

    // Sixteen accepts while the writer still owns the sealed entry, then release the body side
    for (int n = 0; n < int'(QueueDepth); n++) begin
      quick_accept();
    end
    frames_before = events.size();
    body_stall = 1'b0;
    for (
        guard = 0;
        guard < 600 * int'(BinCycles) && (frames_sealed + frames_skipped) < frames_before;
        guard++
    ) begin
      @(posedge clk);
    end
    if ((frames_sealed + frames_skipped) < frames_before) begin
      fail($sformatf(
           "%0d accepts but %0d frames after the seal during repeats",
           frames_before,
           frames_sealed + frames_skipped
           ));
    end

    // Accepts after the stall must each get their frame
    for (int n = 0; n < 4; n++) begin
      send_accept(25, 1, 25);
      wait_bins(2);
    end
    body_ready_percent = 80;
    seal_ready_percent = 80;
  endtask

  // A vetoed accept_i edge takes the next event number without a frame, and a later skipped accept
  // must not repeat an event across that gap. The pulse goes out at a falling edge, away from any
  // accept or sync, so the count here changes before the design samples it.
  task automatic vetoed_edge();
    @(negedge clk);
    accept_vetoed = 1'b1;
    event_count = (event_count + 1) % 65536;
    youngest_fresh = 1'b0;
    @(negedge clk);
    accept_vetoed = 1'b0;
    @(posedge clk);
  endtask

  task automatic vetoed_edges();
    int first;
    int gaps = 0;
    int vetoes = 0;
    int vetoes_without_room = 0;
    int records_after_veto = 0;
    int guard;
    bit [15:0] previous;
    $display("phase: vetoed accept_i edges");
    body_stall = 1'b0;
    body_ready_percent = 100;
    seal_ready_percent = 100;
    for (
        guard = 0;
        guard < 600 * int'(BinCycles)
         && (queue_model != 0 || records_open != 0 || frame_ordinal != events.size());
        guard++
    ) begin
      @(posedge clk);
    end
    first = events.size();

    // Idle queue, edges two cycles apart, and numbering across syncs
    quick_accept();
    vetoed_edge();
    quick_accept();
    vetoed_edge();
    vetoed_edge();
    quick_accept();
    quick_accept();
    vetoes += 3;
    for (int n = 0; n < 12; n++) begin
      if (chance(40)) begin
        vetoed_edge();
        vetoes++;
      end else begin
        send_accept(random_range(25, 60), random_range(1, 8), random_range(25, 50));
      end
      repeat (random_range(0, 30)) @(posedge clk);
    end
    send_sync();
    vetoed_edge();
    quick_accept();
    send_sync();
    quick_accept();
    vetoed_edge();
    quick_accept();
    vetoes += 2;
    for (
        guard = 0;
        guard < 600 * int'(BinCycles)
         && (queue_model != 0 || records_open != 0 || frame_ordinal != events.size());
        guard++
    ) begin
      @(posedge clk);
    end

    // Queue and the first 16 records full, so each accept would repeat the youngest event held
    // unless a vetoed edge came in between. Then the spare records run out and the edges are
    // vetoed for want of room, as the trigger unit does.
    body_stall = 1'b1;
    for (int n = 0; n < int'(QueueDepth + SkipDepth) + 2; n++) begin
      send_accept(60, random_range(1, 8), 50);
    end
    for (int n = 0; n < 60; n++) begin
      if (!accept_room || (n % 2 == 0)) begin
        if (!accept_room) begin
          vetoes_without_room++;
        end
        vetoed_edge();
        vetoes++;
      end else begin
        send_accept(60, random_range(1, 8), 50);
        if (events[events.size()-1].kind == KindRecord && records_open > int'(SkipDepth)) begin
          records_after_veto++;
        end
      end
      if (n == 44) begin
        send_sync();
      end
    end
    wait_bins(10);
    body_stall = 1'b0;
    for (guard = 0; guard < 600 * int'(BinCycles) && queue_model != 0; guard++) begin
      @(posedge clk);
    end
    for (int n = 0; n < 8; n++) begin
      quick_accept();
      vetoed_edge();
      vetoes++;
    end
    for (
        guard = 0;
        guard < 800 * int'(BinCycles) && (frames_sealed + frames_skipped) < events.size();
        guard++
    ) begin
      @(posedge clk);
    end
    if ((frames_sealed + frames_skipped) < events.size()) begin
      fail($sformatf(
           "%0d accepts but %0d frames after the vetoed edges",
           events.size(),
           frames_sealed + frames_skipped
           ));
    end

    // The gaps in the numbers the frames carried, counted from the model's accept record
    previous = 16'(events[first].event_num);
    for (int n = first + 1; n < events.size(); n++) begin
      if (events[n].event_num != 0 && events[n].event_num != int'(previous) + 1) begin
        gaps++;
      end
      previous = 16'(events[n].event_num);
    end
    if (vetoes_without_room == 0 || records_after_veto == 0 || gaps == 0) begin
      fail($sformatf(
           "vetoed edges: %0d without room, %0d records after a veto, %0d gaps",
           vetoes_without_room,
           records_after_veto,
           gaps
           ));
    end
    $display("vetoed edges: %0d (%0d without room), %0d accepts, %0d gaps, %0d spare records",
             vetoes, vetoes_without_room, events.size() - first, gaps, records_after_veto);
    body_ready_percent = 80;
    seal_ready_percent = 80;
  endtask

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "FAIL tb_match: watchdog after %0d cycles", WatchdogCycles);
  end

endmodule
