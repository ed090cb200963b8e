// Testbench of the extraction path: the match unit with eight region buffers.
module tb_extract;
  import plt_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned LateLimit = 50;
  localparam int unsigned StartBins = 20;
  localparam int unsigned RandomAccepts = 48;
  localparam int unsigned MaxPending = 10;  // events in the queue during the random phase
  localparam int unsigned DrainBins = 700;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned Seed = 23;
  localparam int unsigned ReadAgeLimit = HoldAgeLimit - 2;  // no read starts at this age

  typedef struct {
    int abs_bin;
    int region;
    buf_hit_t hit;
    int order;
    int age;  // in the append cycle
  } hit_record_t;

  typedef struct {
    int abs_end;
    int window;
    bit exact;    // no flag may be raised, every hit must arrive
  } event_record_t;

  typedef struct {
    int event_num;
    logic [BinW-1:0] end_bin;
    int window;
    logic [WordW-1:0] hits[$];
  } frame_record_t;

  // DUT PORTS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  timebase_t tb;  // as the design's copies hold it in this cycle
  timebase_t tb_next;
  cfg_t cfg;
  accept_t accept;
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
  buf_append_t append[NumRegions];
  append_status_t status[NumRegions];

  // TESTBENCH STATE
  int cycle = 0;
  int abs_bin = 0;  // ticks since reset
  int abs_bin_next = 0;
  int errors = 0;
  int next_order = 0;
  bit body_stalled = 1'b0;
  int body_ready_percent = 100;
  hit_record_t pending_hits[NumRegions][$];
  hit_record_t presented[NumRegions];
  bit presented_valid[NumRegions];
  bit port_busy[NumRegions];
  bit accept_request = 1'b0;
  int accept_latency;
  int accept_end = -1;  // replaces the latency when set
  int accept_window;
  bit accept_exact;

  // MODEL
  hit_record_t stored[int][$];  // by absolute bin
  bit overflowed[int];
  bit late_seen[int];
  event_record_t events[$];
  frame_record_t open_frame;
  bit frame_open = 1'b0;
  frame_record_t sealed_waiting[$];
  int frames_checked = 0;
  int hits_checked = 0;
  int flagged_bins = 0;
  int row_next[NumRegions];
  int fetch_end[$];  // bin in which the read of each event ended
  int timeouts = 0;

  // Paths the directed cases must reach
  int wrap_reads = 0;  // held requests whose label names a live bin
  int tick_takes = 0;  // requests taken in the tick into their label wrap
  int withdrawals = 0;  // stale requests taken back unread
  int held_claims = 0;  // claims on the label of a held request
  int held_loads = 0;  // held requests loaded one cycle after a claim on their label
  logic [NumRegions-1:0] request_waiting = '0;

  // DUT
  always #1.25 clk = ~clk;

  plt_match u_match (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tb_next_i       (tb_next),
      .cfg_i           (cfg),
      .chip_id_i       (8'h11),
      .accept_i        (accept),
      .queue_high_o    (),
      .queue_level_o   (),
      .accept_room_o   (),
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
      .seal_ready_i    (1'b1),
      .coverage_o      (),
      .skipped_o       (),
      .frame_o         ()
  );

  for (genvar r = 0; r < NumRegions; r++) begin : g_buf
    plt_buf u_buf (
        .clk_i           (clk),
        .rst_ni          (rst_n),
        .tb_next_i       (tb_next),
        .late_limit_i    (LateLimitW'(LateLimit)),
        .append_i        (append[r]),
        .status_o        (status[r]),
        .hold_need_i     (hold_need[r]),
        .expire_late_o   (expire_late[r]),
        .walk_req_valid_i(walk_req_valid[r]),
        .walk_req_i      (walk_req[r]),
        .walk_req_ready_o(walk_req_ready[r]),
        .walk_valid_o    (walk_valid[r]),
        .walk_beat_o     (walk_beat[r]),
        .walk_ready_i    (walk_ready[r])
    );
  end

  // HOLD PROBES
  logic [NumRegions-1:0][HoldDepth-1:0] hold_timeout;
  logic [NumRegions-1:0][HoldDepth-1:0][BinW-1:0] hold_label;
  logic [NumRegions-1:0][HoldDepth-1:0] hold_used;
  logic [NumRegions-1:0] held_load;

  for (genvar r = 0; r < NumRegions; r++) begin : g_probe
    logic [BinW-1:0] distance;
    assign hold_timeout[r] = g_buf[r].u_buf.timeout;
    assign hold_label[r] = g_buf[r].u_buf.hold_bin;
    assign hold_used[r] = g_buf[r].u_buf.hold_valid;
    assign distance = u_match.claim_past_q.end_bin - u_match.u_fetch.g_region[r].issue_bin;
    assign held_load[r] = u_match.u_fetch.g_region[r].load && u_match.claim_past_q.valid
        && (u_match.u_fetch.g_region[r].issue_age >= Horizon)
        && (distance < BinW'(u_match.claim_past_q.window));
  end

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d bin %0d: %s", cycle, abs_bin, message);
  endtask

  function automatic int random_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // A bin lies in the window of an event accepted so far
  function automatic bit covered(int bin);
    foreach (events[i]) begin
      if ((bin <= events[i].abs_end) && (bin > events[i].abs_end - events[i].window)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // DRIVE
  // Inputs change on the falling edge, the time base one cycle ahead, because the design loads
  // its copies from it. Hits leave a region at most every other cycle.
  task automatic drive();
    timebase_t next = tb_next;
    tb = tb_next;
    abs_bin = abs_bin_next;
    next.tick = (((cycle + 1) % BinCycles) == 0);
    if (next.tick) begin
      abs_bin_next++;
      next.bin = BinW'(abs_bin_next);
    end
    next.sync = 1'b0;
    next.word_tick = 1'b0;
    next.live_any = 1'b1;
    next.live_max = BinW'(Horizon - 1);
    tb_next = next;

    for (int r = 0; r < NumRegions; r++) begin
      append[r] = '0;
      presented_valid[r] = 1'b0;
      if (!port_busy[r] && (pending_hits[r].size() != 0)) begin
        presented[r] = pending_hits[r].pop_front();
        presented[r].order = next_order++;
        presented[r].age = abs_bin - presented[r].abs_bin;
        presented_valid[r] = 1'b1;
        append[r].valid = 1'b1;
        append[r].bin = BinW'(presented[r].abs_bin);
        append[r].hit = presented[r].hit;
      end
      port_busy[r] = presented_valid[r];
    end

    accept = '0;
    if (accept_request) begin
      accept_request = 1'b0;
      if (accept_end >= 0) begin
        accept_latency = abs_bin - accept_end;
        accept_end = -1;
      end
      accept.valid = 1'b1;
      accept.bin = tb.bin;
      accept.latency = LatencyW'(accept_latency);
      accept.window = WindowW'(accept_window);
      accept.late_limit = cfg.late_limit;
      events.push_back('{abs_end: abs_bin - accept_latency, window: accept_window,
                       exact: accept_exact});
    end

    body_ready = !body_stalled && (random_range(1, 100) <= body_ready_percent);
  endtask

  // OBSERVE
  // Outputs are sampled just before the rising edge, where the handshakes take place.
  hit_record_t last_presented[NumRegions];
  bit last_valid[NumRegions];

  task automatic append_result(int r);
    hit_record_t record = last_presented[r];
    int age = record.age;
    if (!status[r].valid) begin
      fail($sformatf("region %0d gave no append status", r));
      return;
    end
    case (status[r].result)
      AppendStored: begin
        stored[record.abs_bin].push_back(record);
        if (age > int'(LateLimit)) begin
          fail($sformatf("region %0d hit of bin %0d stored at age %0d", r, record.abs_bin, age));
        end
      end
      AppendLate: begin
        late_seen[record.abs_bin] = 1'b1;
        if ((age <= int'(LateLimit)) && !covered(record.abs_bin)) begin
          fail($sformatf(
               "region %0d hit of bin %0d at age %0d late though no window holds it",
               r,
               record.abs_bin,
               age
               ));
        end
      end
      AppendOverflow: overflowed[record.abs_bin] = 1'b1;
      AppendBeyond: begin
        fail($sformatf(
             "region %0d hit of bin %0d at age %0d beyond the horizon", r, record.abs_bin, age));
      end
      default: ;
    endcase
  endtask

  task automatic observe();
    for (int r = 0; r < NumRegions; r++) begin
      if (last_valid[r]) begin
        append_result(r);
      end
      last_valid[r] = presented_valid[r];
      last_presented[r] = presented[r];
    end

    for (int r = 0; r < NumRegions; r++) begin
      logic [BinW-1:0] label_age = tb.bin - walk_req[r].bin;
      if (walk_req_valid[r] && walk_req_ready[r] && walk_req[r].held
          && (label_age < BinW'(Horizon))) begin
        wrap_reads++;
      end
      if (walk_req_valid[r] && walk_req_ready[r] && tb.tick && (label_age == '0)) begin
        tick_takes++;
      end

      // Window bins are at least LatencyMin old, so a younger label has wrapped
      if (walk_req_valid[r] && walk_req_ready[r] && !walk_req[r].held
          && (label_age < BinW'(LatencyMin))) begin
        fail($sformatf(
             "region %0d request for bin %0d at label age %0d is not held",
             r,
             walk_req[r].bin,
             label_age
             ));
      end
      if (request_waiting[r] && !walk_req_valid[r]) begin
        withdrawals++;
      end
      request_waiting[r] = walk_req_valid[r] && !walk_req_ready[r];
      if (walk_req_valid[r] && walk_req[r].held && walk_req[r].claim.valid
          && (BinW'(walk_req[r].claim.end_bin - walk_req[r].bin)
              < BinW'(walk_req[r].claim.window))) begin
        held_claims++;
      end

      for (int h = 0; h < HoldDepth; h++) begin
        if (hold_timeout[r][h]) begin
          check_timeout(r, hold_label[r][h]);
        end
      end
    end

    if (u_match.fetch_done) begin
      fetch_end.push_back(abs_bin);
    end
    held_loads += $countones(held_load);

    if (body_valid && body_ready) begin
      body_word(body);
    end
    if (seal_valid) begin
      if (sealed_waiting.size() == 0) begin
        fail("trailer without a frame body");
      end else begin
        check_frame(sealed_waiting.pop_front(), trailer_t'(seal_data));
      end
    end
  endtask

  task automatic body_word(body_word_t word);
    header0_t header0 = header0_t'(word.data);
    header1_t header1 = header1_t'(word.data);
    if (word.reserve) begin
      if (!frame_open) begin
        fail("trailer slot outside a frame");
      end
      sealed_waiting.push_back(open_frame);
      frame_open = 1'b0;
      return;
    end
    case (word_type_e'(word.data[WordW-1-:2]))
      WordHeader: begin
        if (!header0.second) begin
          if (frame_open) begin
            fail("header inside a frame");
          end
          open_frame.event_num = int'(header0.event_num);
          open_frame.hits.delete();
          frame_open = 1'b1;
        end else begin
          open_frame.end_bin = header1.end_bin;
          open_frame.window  = int'(header1.window);
        end
      end
      WordHit: open_frame.hits.push_back(word.data);
      default: fail($sformatf("unexpected body word %08h", word.data));
    endcase
  endtask

  // HOLD TIME-OUTS
  // A held bin is released by its last reader. It may only time out while an event still needs
  // it, or once a read of it could no longer start, which leaves no reader to release it.
  task automatic check_timeout(int region, logic [BinW-1:0] label);
    int bin = abs_bin - int'(HoldAgeLimit);
    bit needed = 1'b0;
    timeouts++;
    if (label != BinW'(bin)) begin
      fail($sformatf("region %0d hold of label %0d timed out at the age of bin %0d", region, label,
                     bin));
    end
    foreach (events[e]) begin
      if ((bin <= events[e].abs_end) && (bin > events[e].abs_end - events[e].window)
          && ((e >= fetch_end.size()) || (fetch_end[e] >= bin + int'(ReadAgeLimit) - 1))) begin
        needed = 1'b1;
      end
    end
    if (!needed) begin
      fail($sformatf("region %0d hold of bin %0d timed out after every event had read it", region,
                     bin));
    end
  endtask

  // FRAME CHECK
  // Every stored hit of a window bin is in the frame unless the bin is flagged, and the frame
  // holds nothing else. Bins come oldest first, columns in order, hits of a column in arrival
  // order.
  function automatic logic [WordW-1:0] hit_word(hit_record_t record);
    hit_word_t word;
    word.kind = WordHit;
    word.col  = {RegionW'(record.region), record.hit.col};
    word.row  = record.hit.row;
    word.bin  = BinW'(record.abs_bin);
    word.tot  = record.hit.tot;
    return word;
  endfunction

  task automatic check_frame(frame_record_t frame, trailer_t trailer);
    event_record_t ev;
    int expected[logic [WordW-1:0]];
    int arrival[logic [WordW-1:0]];
    int previous_index = WindowMax;
    int previous_col = -1;
    int previous_order = -1;

    if (frame.event_num >= events.size()) begin
      fail($sformatf("frame of unknown event %0d", frame.event_num));
      return;
    end
    ev = events[frame.event_num];
    if ((frame.end_bin != BinW'(ev.abs_end)) || (frame.window != ev.window)) begin
      fail($sformatf(
           "event %0d header end %0d W %0d, expected %0d and %0d",
           frame.event_num,
           frame.end_bin,
           frame.window,
           ev.abs_end & 255,
           ev.window
           ));
    end
    if (int'(trailer.hit_count) != frame.hits.size()) begin
      fail($sformatf(
           "event %0d trailer counts %0d hits, frame holds %0d",
           frame.event_num,
           trailer.hit_count,
           frame.hits.size()
           ));
    end

    // Expected hits by word
    for (int k = 0; k < ev.window; k++) begin
      int bin = ev.abs_end - k;
      bit flagged = trailer.truncated[k] || trailer.late[k];
      if (flagged) begin
        flagged_bins++;
      end
      if (ev.exact && flagged) begin
        fail($sformatf(
             "event %0d bin %0d flagged truncated %0d late %0d",
             frame.event_num,
             bin,
             trailer.truncated[k],
             trailer.late[k]
             ));
      end
      if (overflowed.exists(bin) && !trailer.truncated[k]) begin
        fail($sformatf("event %0d bin %0d overflowed but is not flagged", frame.event_num, bin));
      end
      if (late_seen.exists(bin) && !trailer.late[k]) begin
        fail($sformatf("event %0d bin %0d had a late hit but is not flagged", frame.event_num, bin
             ));
      end
      if (stored.exists(bin)) begin
        foreach (stored[bin][h]) begin
          logic [WordW-1:0] word = hit_word(stored[bin][h]);
          expected[word] = expected.exists(word) ? expected[word] + 1 : 1;
          arrival[word]  = stored[bin][h].order;
          if (!flagged) begin
            hits_checked++;
          end
        end
      end
    end

    // Frame content and order
    foreach (frame.hits[i]) begin
      hit_word_t word = hit_word_t'(frame.hits[i]);
      logic [BinW-1:0] offset = BinW'(ev.abs_end) - word.bin;
      int index = int'(offset);
      if (!expected.exists(frame.hits[i]) || (expected[frame.hits[i]] == 0)) begin
        fail($sformatf(
             "event %0d holds unexpected hit col %0d row %0d bin %0d",
             frame.event_num,
             word.col,
             word.row,
             word.bin
             ));
        continue;
      end
      expected[frame.hits[i]]--;
      if ((index > previous_index) || ((index == previous_index) && (int'(word.col) < previous_col))
          || ((index == previous_index) && (int'(word.col) == previous_col)
              && (arrival[frame.hits[i]] < previous_order))) begin
        fail($sformatf(
             "event %0d hit col %0d row %0d bin %0d out of order",
             frame.event_num,
             word.col,
             word.row,
             word.bin
             ));
      end
      previous_index = index;
      previous_col   = int'(word.col);
      previous_order = arrival[frame.hits[i]];
    end

    // Hits that are missing must lie in flagged bins
    foreach (expected[word]) begin
      hit_word_t missing = hit_word_t'(word);
      logic [BinW-1:0] offset = BinW'(ev.abs_end) - missing.bin;
      int index = int'(offset);
      if ((expected[word] != 0) && !trailer.truncated[index] && !trailer.late[index]) begin
        fail($sformatf(
             "event %0d lost %0d hit(s) col %0d row %0d bin %0d without a flag",
             frame.event_num,
             expected[word],
             missing.col,
             missing.row,
             missing.bin
             ));
      end
    end
    frames_checked++;
  endtask

  // MAIN LOOP
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      drive();
      #1.0;
      observe();
    end
  end

  // STIMULUS
  task automatic wait_bins(int count);
    repeat (count * BinCycles) @(posedge clk);
  endtask

  task automatic wait_until_bin(int bin);
    while (abs_bin < bin) @(posedge clk);
  endtask

  task automatic put_hits(int region, int bin, int count, int row_base);
    for (int i = 0; i < count; i++) begin
      hit_record_t record;
      record.abs_bin = bin;
      record.region = region;
      record.hit = '{
          col: ColW'(RegionCols - 1 - ((row_base + i) % RegionCols)),
          row: RowW'(row_base + i),
          tot: TotW'(1 + (i % 3))
      };
      pending_hits[region].push_back(record);
    end
  endtask

  task automatic wait_hits_sent();
    for (int r = 0; r < NumRegions; r++) begin
      while (pending_hits[r].size() != 0) @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic send_accept(int latency, int window, bit exact);
    @(posedge clk);
    accept_latency = latency;
    accept_window  = window;
    accept_exact   = exact;
    accept_request = 1'b1;
    repeat (3) @(posedge clk);
  endtask

  task automatic wait_sealed();
    int limit = cycle + DrainBins * BinCycles;
    while ((frames_checked < events.size()) && (cycle < limit)) @(posedge clk);
    if (frames_checked < events.size()) begin
      fail($sformatf("%0d of %0d frames sealed", frames_checked, events.size()));
    end
  endtask

  // Region 0 holds 20 hits in each of the first two bins and 5 in each of the next six
  task automatic fill_region0(int first);
    put_hits(0, first, 20, 0);
    put_hits(0, first + 1, 20, 32);
    for (int k = 2; k < 8; k++) begin
      put_hits(0, first + k, 5, 32 * k);
    end
    wait_hits_sent();
  endtask

  // A request prefetched before the stall is taken at the tick into its bin's label wrap,
  // or a few bins later, when the label already names a live bin.
  task automatic stall_over_wrap(int stall_bins, int offset_cycles);
    int first;
    first = abs_bin + 1;
    wait_bins(8);
    fill_region0(first);
    wait_until_bin(first + 107);
    repeat (2) @(posedge clk);
    body_stalled = 1'b1;
    send_accept(100, 8, 1'b1);
    wait_bins(stall_bins);
    repeat (offset_cycles) @(posedge clk);
    body_stalled = 1'b0;

    // A hit of the live bin with the same label must be stored, not late
    wait_bins(6);
    put_hits(0, first + 3 + 256, 1, 200);
    wait_hits_sent();
    wait_sealed();
  endtask

  // Two overlapping events, the second accepted after the first has loaded its requests
  task automatic overlap_behind_stall(int stall_bins);
    int first;
    first = abs_bin + 1;
    wait_bins(8);
    fill_region0(first);
    wait_until_bin(first + 103);
    repeat (2) @(posedge clk);
    body_stalled = 1'b1;
    send_accept(100, 4, 1'b1);
    wait_bins(1);
    send_accept(100, 4, 1'b1);
    wait_bins(stall_bins);
    body_stalled = 1'b0;
    wait_sealed();
  endtask

  // The second event claims six of the first event's bins a few cycles after the first one
  // became the fetch entry, so that in one of the rounds a request is loaded while the new
  // entry is still on its way to the last-reader stages. That request must not be the last
  // reader, or the first event frees a held bin the second one still needs.
  task automatic claim_behind_fetch(int offset_cycles);
    int first;
    first = abs_bin + 1;
    wait_bins(8);
    fill_region0(first);
    wait_until_bin(first + 97);
    repeat (2) @(posedge clk);
    body_stalled = 1'b1;

    // First event, bins first to first + 7
    @(posedge clk);
    accept_latency = 90;
    accept_window  = 8;
    accept_exact   = 1'b1;
    accept_request = 1'b1;

    // Second event, bins first + 1 to first + 6
    repeat (offset_cycles) @(posedge clk);
    accept_end     = first + 6;
    accept_window  = 6;
    accept_request = 1'b1;
    repeat (2) @(posedge clk);

    wait_bins(60);
    body_stalled = 1'b0;
    wait_sealed();
  endtask

  // A request that goes stale in the stall must not read the hold entry of a bin one label
  // wrap younger, which a later event needs.
  task automatic stale_alias(int stall_bins);
    int first;
    first = abs_bin + 1;
    wait_bins(8);
    put_hits(0, first + 4, 20, 0);
    put_hits(0, first + 5, 20, 32);
    put_hits(0, first + 6, 5, 64);
    put_hits(0, first + 7, 5, 96);
    wait_hits_sent();
    wait_until_bin(first + 107);
    body_stalled = 1'b1;
    send_accept(100, 4, 1'b0);
    for (int k = 4; k < 8; k++) begin
      wait_until_bin(first + 256 + k);
      put_hits(0, first + 256 + k, 5, 128 + 8 * k);
    end
    wait_until_bin(first + 363);
    send_accept(100, 4, 1'b1);
    wait_until_bin(first + 107 + stall_bins);
    body_stalled = 1'b0;
    wait_sealed();
  endtask

  // A new event whose labels match bins that an older event still reads from the hold table
  // leaves the last-reader flags of those reads alone, so the entries are released and do not
  // wait for the time-out. With the stall ended early, the older event loads requests while the
  // claim passes, and the offset moves the claim through the load bursts of the regions.
  task automatic claim_over_held(bit early, int offset_cycles);
    int first;
    first = abs_bin + 1;
    wait_bins(8);
    for (int r = 0; r < NumRegions; r++) begin
      put_hits(r, first, 20, 0);
    end
    wait_hits_sent();
    wait_until_bin(first + 107);
    repeat (2) @(posedge clk);
    body_stalled = 1'b1;
    send_accept(100, 8, 1'b1);

    // The second window ends one label wrap after the first at bin first + 263, or one bin
    // later when the offset passes a tick
    if (early) begin
      wait_until_bin(first + 260 + LatencyMin);
      body_stalled = 1'b0;
    end
    wait_until_bin(first + 263 + LatencyMin);
    repeat (offset_cycles) @(posedge clk);
    send_accept(LatencyMin, 8, 1'b1);
    wait_bins(4);
    body_stalled = 1'b0;
    wait_sealed();
    wait_until_bin(first + 7 + HoldAgeLimit + 1);
  endtask

  // Hold entries in use over all regions
  function automatic int holds_in_use();
    int count = 0;
    for (int r = 0; r < NumRegions; r++) begin
      count += $countones(hold_used[r]);
    end
    return count;
  endfunction

  function automatic bit bin_held(int region, int bin);
    for (int h = 0; h < HoldDepth; h++) begin
      if (hold_used[region][h] && (hold_label[region][h] == BinW'(bin))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The second window starts one bin after the first one ends, and the second event is
  // accepted while the first still waits to read its newest bin. The bin just older than the
  // second window is no concern of the second event, so the first one stays its last reader
  // and must release its hold entry after the read.
  task automatic adjacent_behind_stall(int latency);
    int first;
    int last_bin;
    first = abs_bin + 1;
    last_bin = first + 3;
    wait_bins(8);
    for (int k = 0; k < 3; k++) begin
      put_hits(0, first + k, 20, 32 * k);
    end
    put_hits(0, last_bin, 5, 96);
    wait_hits_sent();
    wait_until_bin(last_bin + latency);
    repeat (2) @(posedge clk);
    body_stalled = 1'b1;
    send_accept(latency, 4, 1'b1);

    wait_until_bin(last_bin + 3 + 98);
    repeat (2) @(posedge clk);
    accept_end     = last_bin + 3;
    accept_window  = 3;
    accept_exact   = 1'b1;
    accept_request = 1'b1;
    repeat (3) @(posedge clk);

    // Both events wait behind the stall until every bin of theirs is held
    wait_until_bin(last_bin + 3 + Horizon + 2);
    if (!bin_held(0, last_bin)) begin
      fail($sformatf("region 0 bin %0d is not held behind the stall", last_bin));
    end
    body_stalled = 1'b0;
    wait_sealed();
    wait_bins(2);
    if (holds_in_use() != 0) begin
      fail($sformatf("%0d hold entries still in use after both events were read",
                     holds_in_use()));
    end
  endtask

  // Rows count up per region, so no two hits of one bin share a word
  task automatic random_hits(int region, int bin, int count);
    put_hits(region, bin, count, row_next[region]);
    row_next[region] = (row_next[region] + count) % NumRows;
  endtask

  // Random traffic with overlapping accepts, clusters and long stalls of the body port
  task automatic random_phase();
    int accepts = 0;
    int next_accept = abs_bin + random_range(60, 120);
    int stall_end = 0;
    int last_bin = abs_bin;
    body_ready_percent = 70;
    while (accepts < RandomAccepts) begin
      @(posedge clk);
      if (abs_bin == last_bin) begin
        continue;
      end
      last_bin = abs_bin;

      // Hits of the last few bins, a few past the late limit, and now and then a cluster
      for (int r = 0; r < NumRegions; r++) begin
        int roll = random_range(1, 100);
        if (roll <= 30) begin
          random_hits(r, abs_bin - random_range(0, 20), 1);
        end else if (roll <= 32) begin
          random_hits(r, abs_bin - random_range(LateLimit - 5, LateLimit + 10), 1);
        end
      end
      if (random_range(1, 100) <= 3) begin
        int bin = abs_bin - random_range(0, 5);
        int size = random_range(10, 30);
        for (int r = random_range(0, NumRegions - 1); r < NumRegions; r += random_range(1, 3)) begin
          random_hits(r, bin, size);
        end
      end

      // Stalls of 100 to 400 bins
      if (!body_stalled && (random_range(1, 1000) <= 4)) begin
        body_stalled = 1'b1;
        stall_end = abs_bin + random_range(100, 400);
      end
      if (body_stalled && (abs_bin >= stall_end)) begin
        body_stalled = 1'b0;
      end

      if ((abs_bin >= next_accept) && (events.size() - frames_checked < MaxPending)) begin
        send_accept(random_range(LatencyMin, LatencyMax), random_range(1, WindowMax), 1'b0);
        accepts++;
        next_accept = abs_bin + random_range(1, 40);
      end
    end
    body_stalled = 1'b0;
    body_ready_percent = 100;
    wait_sealed();
  endtask

  // RUN
  initial begin
    automatic int unsigned seed = Seed;
    void'($urandom(seed));
    cfg = CfgReset;
    cfg.late_limit = LateLimitW'(LateLimit);
    tb = '0;
    tb_next = '0;
    tb_next.live_any = 1'b1;
    tb_next.live_max = BinW'(Horizon - 1);
    accept = '0;
    body_ready = 1'b1;
    for (int r = 0; r < NumRegions; r++) begin
      append[r] = '0;
      port_busy[r] = 1'b0;
      presented_valid[r] = 1'b0;
      last_valid[r] = 1'b0;
      row_next[r] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    wait_bins(StartBins);

    // The offset moves the end of the stall through one bin, so that one of the runs has the
    // walker take the prefetched request in the tick cycle itself.
    $display("prefetched request taken at the tick into its label wrap");
    for (int offset = 0; offset < BinCycles; offset++) begin
      stall_over_wrap(147, offset);
    end
    $display("prefetched request taken two bins past its label wrap");
    stall_over_wrap(150, 0);
    $display("second event accepted after the first loaded its requests");
    overlap_behind_stall(60);
    // The first event becomes the fetch entry as it is allocated, one cycle after its accept,
    // and loads its requests over the next few cycles.
    $display("second event claims the bins of the fetch entry");
    for (int offset = 1; offset <= 16; offset++) begin
      claim_behind_fetch(offset);
    end
    $display("stale request beside the hold entry of a younger bin");
    stale_alias(293);
    $display("claim on the labels of held bins still being read");
    claim_over_held(1'b0, 0);
    for (int offset = 0; offset <= 8; offset += 2) begin
      claim_over_held(1'b1, offset);
    end
    $display("second window starts right after the first");
    // The first event is accepted a few bins ahead of the second one, so its newest bin is
    // requested but still unread and within the horizon when the second claim passes.
    for (int latency = 96; latency >= 88; latency -= 2) begin
      adjacent_behind_stall(latency);
    end
    $display("random phase");
    random_phase();

    $display("frames %0d hits checked %0d flagged bins %0d reads across a label wrap %0d",
             frames_checked, hits_checked, flagged_bins, wrap_reads);
    $display("stale requests withdrawn %0d, taken in the tick of their label wrap %0d",
             withdrawals, tick_takes);
    $display("claims on held labels %0d, held loads behind such a claim %0d, hold time-outs %0d",
             held_claims, held_loads, timeouts);
    if ((wrap_reads == 0) || (withdrawals == 0) || (tick_takes == 0) || (held_claims == 0)
        || (held_loads == 0)) begin
      fail("a directed case did not reach its path");
    end
    if (errors != 0) begin
      $fatal(1, "FAIL tb_extract: %0d errors", errors);
    end
    $display("PASS tb_extract");
    $finish;
  end

  initial begin
    wait (cycle >= WatchdogCycles);
    $fatal(1, "FAIL tb_extract: watchdog at cycle %0d", cycle);
  end

endmodule
