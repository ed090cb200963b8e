  // LIMIT TESTS
  task automatic run_limits_test(string name, longint length, output bit found);
    found = 1'b1;
    case (name)
      "event_wrap": test_event_wrap();
      "repeat_limit": test_repeat_limit();
      "trailer_count": test_trailer_count();
      "census_stop_mask": test_census_stop_mask();
      "census_log_depth": test_census_log_depth();
      "census_threshold": test_census_threshold();
      "mask_write_burst": test_mask_write_burst();
      default: found = 1'b0;
    endcase
  endtask

  localparam int EventNumbers = 1 << EventW;
  localparam int RepeatLimit = 65535;
  localparam int CensusLogDepth = 16;

  // FRAME WATCH
  bit limits_watch;
  tb_frame limits_frames[$];
  tb_frame limits_last;
  longint limits_forgotten;

  always @(negedge clk)
    if (limits_watch && model != null && model.frame != null && model.frame != limits_last) begin
      limits_last = model.frame;
      limits_frames.push_back(model.frame);
    end

  // Takes the event of the last accept out of the model. Only for accepts whose frames a reset cuts
  // later, so that the model does not carry tens of thousands of pending events.
  function automatic void forget_accept();
    if (model.pending.size() == 0 || model.pending[$].accept_cycle != model.last_accept_cycle) begin
      fail("stimulus", model.now, "the accept_i edge did not reach the model");
      return;
    end
    void'(model.pending.pop_back());
    limits_forgotten++;
  endfunction

  // QUEUE AND RECORDS FULL
  // The link stops and cluster frames fill the derandomizer. 36 accepts then take the queue, the 16
  // skip records and a few repeats, and each sync with one accept after it takes a spare record.
  task automatic fill_records(int spares);
    level_reg_t level;
    longint limit;
    u_serdes.set_ready(100, 4);
    program_config(base_config(50, 8, 50));
    expected_vetoes = 0;
    wait_live();
    u_serdes.stall(1_000_000_000);
    for (int i = 0; i < 11; i++) begin
      longint cluster_abs = model.abs_bin;
      u_matrix.cluster(250, rng.range(40, 215), rng.range(40, 215));
      plan_accept_in_bin(cluster_abs + 3 + model.latency, rng.below(BinCycles));
      cycles(BinCycles * 60);
    end
    while (accept_plan.size() > 0 || accept_hold > 0 || accept_gap > 0) @(negedge clk);
    limit = current() + 20000;
    do begin
      cycles(100);
      apb_read(LevelAddr, level);
    end while (level.derand_words != DerandWords && current() < limit);
    expect_level(0, QueueSize, DerandWords, DerandWords, "derandomizer full");
    for (int i = 0; i < 36; i++) room_accept(1'b0, $sformatf("accept %0d of the fill", i + 1));
    for (int round = 0; round < spares; round++) begin
      sync_pulse();
      cycles(SyncMargin);
      room_accept(1'b0, $sformatf("spare record after sync %0d", round + 1));
      cycles(SyncMargin);
    end
    expect_level(QueueSize, QueueSize, DerandWords, DerandWords, "queue and records filled");
  endtask

  // WRAP OF THE EVENT NUMBER
  // With no room left, every accept_i edge is vetoed but numbered. 65,532 of them after a sync bring
  // the count close to the wrap, so the eight accepts that follow once there is room again are
  // numbered 65,532 to 65,535 and 0 to 3.
  task automatic test_event_wrap();
    localparam int Vetoed = EventNumbers - 4;
    localparam int Accepts = 8;
    longint base;
    longint at;
    fill_records(SkipRecords);
    sync_pulse();
    cycles(SyncMargin);

    // VETOED EDGES
    for (int i = 0; i < Vetoed; i++) begin
      pulse_accept_in();
      expect_room_veto();
      if (i % 16384 == 16383) check_vetoes($sformatf("%0d edges without room", i + 1));
    end
    check_vetoes("edges without room");
    expect_level(QueueSize, QueueSize, DerandWords, DerandWords, "after the vetoed edges");

    // ACCEPTS ACROSS THE WRAP
    u_serdes.stall(0);
    while (model.pending.size() > 0) @(negedge clk);
    limits_frames.delete();
    limits_watch = 1'b1;
    base = model.abs_bin + 10;
    at = model.cycle_of(base + Accepts, 0);
    for (int k = -WindowLimit + 1; k < Accepts; k++)
      for (int i = 0; i < 2; i++) begin
        void'(send(rng.below(NumCols), rng.below(NumRows), base + k, rng.below(64), at));
        at += 3;
      end
    for (int k = 0; k < Accepts; k++) plan_accept_in_bin(base + k + model.latency, 2);
    drain();
    limits_watch = 1'b0;

    if (limits_frames.size() != Accepts)
      fail("test", model.now, $sformatf(
           "%0d frames after the vetoed edges, %0d expected", limits_frames.size(), Accepts));
    foreach (limits_frames[k]) begin
      int expected = (Vetoed + k) % EventNumbers;
      $display("  frame %0d after the vetoed edges: event number %0d, %0d hits", k,
               limits_frames[k].head0.event_num, limits_frames[k].hits.size());
      if (int'(limits_frames[k].head0.event_num) != expected)
        fail("frame", model.now, $sformatf(
             "frame %0d after %0d vetoed edges numbered %0d, expected %0d",
             k,
             Vetoed,
             limits_frames[k].head0.event_num,
             expected
             ));
    end
  endtask

  // REPEAT LIMIT
  // With one spare record left, the youngest event held is the spare record taken after the last
  // sync. Its 65,535 repeats leave the room alone, the next skipped event takes the last spare
  // record, and the accept after that finds no room. The repeats' frames would take far too long on
  // the link, so a reset ends the run and one event afterwards shows that the chip recovered.
  task automatic test_repeat_limit();
    logic [ApbDataW-1:0] veto_before;
    logic [ApbDataW-1:0] accept_before;
    logic [ApbDataW-1:0] value;
    longint base;
    fill_records(SkipRecords - 1);
    read_counter(CntVeto, veto_before);
    read_counter(CntAccept, accept_before);

    // REPEATS
    for (int i = 0; i < RepeatLimit - 2; i++) begin
      pulse_accept_in();
      forget_accept();
    end
    read_counter(CntVeto, value);
    if (value != veto_before)
      fail("trigger", model.now, $sformatf(
           "%0d of %0d repeats vetoed", value - veto_before, RepeatLimit - 2));
    room_accept(1'b0, "repeat 65,534");
    room_accept(1'b0, "repeat 65,535");
    expect_level(QueueSize, QueueSize, DerandWords, DerandWords, "after 65,535 repeats");

    // LAST SPARE RECORD, THEN NO ROOM
    room_accept(1'b0, "skipped event after 65,535 repeats, which takes the last spare record");
    room_accept(1'b1, "accept with the last spare record taken");
    room_accept(1'b1, "second accept with the last spare record taken");
    read_counter(CntAccept, value);
    $display("  repeat limit: CNT_ACCEPT rose by %0d, CNT_VETO by %0d", value - accept_before,
             expected_vetoes);
    if (value - accept_before != RepeatLimit + 1)
      fail("counters", model.now, $sformatf(
           "CNT_ACCEPT rose by %0d over 65,535 repeats and one spare record", value - accept_before
           ));
    check_vetoes("repeat limit");

    // RECOVERY AFTER A RESET
    accept_quiet();
    reset_chip(10);
    u_serdes.stall(0);
    expected_vetoes = 0;
    program_config(base_config(50, 8, 50));
    wait_live();
    base = model.abs_bin + 4;
    for (int i = 0; i < 12; i++)
      void'(send(
          rng.below(
              NumCols
          ),
          rng.below(
              NumRows
          ),
          base - i % 4,
          rng.below(
              64
          ),
          model.cycle_of(
              base + 1, 0) + 3 * i
      ));
    plan_accept_in_bin(base + model.latency, 5);
    drain();
    $display("  repeat limit: %0d repeat events left out of the model before the reset",
             limits_forgotten);
  endtask

  // LARGEST TRAILER COUNT
  // Every region buffer is filled with 256 hits of one window, so the frame holds 2,048 hits, the
  // most that the buffers allow, and the count sets the top bit of its field. Most hits are in bin E
  // so that the last region stream starts early. The derandomizer level is polled while the event
  // is read, to show when the read of each bin could have started.
  task automatic test_trailer_count();
    localparam int Latency = 60;
    localparam int LateLimit = 60;
    localparam int EarlyHits = 28;  // 4 per bin in bins E-7 to E-1
    localparam int FrameHits = NumRegions * BufDepth;
    longint end_abs;
    longint accept_cycle;
    longint last_start = -1;
    tb_frame frame;
    level_reg_t level;
    int before_last = FrameHits - (BufDepth - EarlyHits);  // hits read before the last stream
    u_serdes.set_ready(100, 4);
    program_config(base_config(Latency, WindowLimit, LateLimit));
    wait_live();
    end_abs = model.abs_bin + 10;
    for (int r = 0; r < NumRegions; r++)
      for (int i = 0; i < BufDepth; i++) begin
        int col = r * RegionCols + i % RegionCols;
        int row = 100 + i / RegionCols;
        longint stamp_abs;
        longint at;
        if (i < EarlyHits) begin
          stamp_abs = end_abs - (WindowLimit - 1) + i / 4;
          at = model.cycle_of(stamp_abs, 2 * (i % 4));
        end else begin
          stamp_abs = end_abs;
          at = model.cycle_of(end_abs, 0) + 2 * (i - EarlyHits);
        end
        void'(send(col, row, stamp_abs, i % 64, at));
      end
    accept_cycle = model.cycle_of(end_abs + Latency, 3);
    plan_accept(accept_cycle);
    limits_frames.delete();
    limits_watch = 1'b1;

    // READ PROGRESS
    // The link takes a word every 40 cycles at most, so the level is close to the words written.
    until_cycle(accept_cycle);
    while (current() < accept_cycle + 6000) begin
      longint sample = current();
      apb_read(LevelAddr, level);
      if (last_start < 0 && int'(level.derand_words) + int'((sample - accept_cycle) / SlotCycles) >=
          2 + before_last) begin
        last_start = sample;
        $display(
            "  trailer count: %0d words written %0d cycles after the accept, E then %0d bins old",
            2 + before_last, sample - accept_cycle, Latency + (sample - accept_cycle) / BinCycles);
      end
      cycles(32);
    end
    drain();
    limits_watch = 1'b0;

    if (limits_frames.size() != 1) begin
      fail("test", model.now, $sformatf("%0d frames, expected 1", limits_frames.size()));
      return;
    end
    frame = limits_frames[0];
    $display("  trailer count: %0d hit words, trailer count %0d, truncated %02x, late %02x",
             frame.hits.size(), frame.trailer.hit_count, frame.trailer.truncated,
             frame.trailer.late);
    if (int'(frame.trailer.hit_count) != FrameHits || frame.hits.size() != FrameHits)
      fail("frame", model.now, $sformatf(
           "frame of %0d hits in full buffers holds %0d hit words, trailer count %0d",
           FrameHits,
           frame.hits.size(),
           frame.trailer.hit_count
           ));
    if (frame.trailer.truncated != 0 || frame.trailer.late != 0)
      fail("frame", model.now, $sformatf(
           "frame with every read started before age 382 flags truncated %02x, late %02x",
           frame.trailer.truncated,
           frame.trailer.late
           ));
    if (last_start < 0 || Latency + (last_start - accept_cycle) / BinCycles >= HoldAge - 2)
      fail("stimulus", model.now, "the last region stream could not start before age 382");
  endtask

  // CENSUS LOG DEPTH
  // Threshold 0, so every pixel with one counted hit is masked. The hits are 45 bins old on
  // arrival and come eight at a time, so the census queue never drops one.
  task automatic census_hit_rows(int col, int rows[$]);
    for (int first = 0; first < rows.size(); first += 8) begin
      int group[$];
      for (int i = first; i < first + 8 && i < rows.size(); i++) group.push_back(rows[i]);
      census_send(col, group, 2, 45);
      cycles(BinCycles * 70);
    end
  endtask

  task automatic test_census_log_depth();
    localparam int Dwell = 400;
    int counts[3] = '{CensusLogDepth, CensusLogDepth + 4, 3};
    tb_config_t setup = base_config(50, 4, 50);
    status_reg_t status;
    logic [ApbDataW-1:0] value;
    logic [ApbDataW-1:0] masks_before;
    bit overflow_due = 1'b0;
    u_serdes.set_ready(100, 4);
    setup.census_dwell = Dwell;
    setup.census_threshold = 0;
    setup.irq_enable = 8'h06;
    program_config(setup);
    wait_live();
    u_matrix.census_adopt = 1'b1;
    apb_write(IrqStatusAddr, 32'h0000_00FF);
    census_switch(1'b1);

    foreach (counts[round]) begin
      int col;
      int rows[$];
      int entries[$];
      bit logged[int];
      longint start = current();
      longint moved;
      logic [NumRows-1:0] golden;
      logic [NumRows-1:0] planned = '0;
      apb_read(StatusAddr, status);
      col = int'(status.census_col);
      read_counter(CntCensusMask, masks_before);
      while (rows.size() < counts[round]) begin
        int row = rng.below(NumRows);
        if (!(row inside {rows})) rows.push_back(row);
      end
      foreach (rows[i]) planned[rows[i]] = 1'b1;
      census_hit_rows(col, rows);
      census_wait_move(col, start + BinCycles * (Dwell + 140), moved);
      cycles(200);
      census_drain_log(entries);
      read_counter(CntCensusMask, value);
      apb_read(StatusAddr, status);
      census_column(col, golden);
      foreach (rows[i]) model.set_golden(col, rows[i], 1'b1);
      overflow_due |= counts[round] > CensusLogDepth;
      $display("  census log: %0d pixels masked in column %0d, %0d logged, overflow %0d",
               value - masks_before, col, entries.size(), status.census_overflow);

      if (value - masks_before != counts[round] || golden != planned)
        fail("census", model.now, $sformatf(
             "column %0d: %0d census masks counted and %0d pixels masked, %0d planned",
             col,
             value - masks_before,
             $countones(
                 golden
             ),
             counts[round]
             ));
      if (entries.size() != (counts[round] < CensusLogDepth ? counts[round] : CensusLogDepth))
        fail("census", model.now, $sformatf(
             "%0d pixels masked with the log empty, %0d log entries read",
             counts[round],
             entries.size()
             ));
      foreach (entries[i]) begin
        if (entries[i] / NumRows != col || !planned[entries[i]%NumRows] || logged.exists(
                entries[i]
            ))
          fail("census", model.now, $sformatf(
               "log entry column %0d row %0d is not one of the newly masked pixels",
               entries[i] / NumRows,
               entries[i] % NumRows
               ));
        logged[entries[i]] = 1'b1;
      end
      if (status.census_overflow != overflow_due)
        fail("census", model.now, $sformatf(
             "STATUS.census_overflow %0d after %0d pixels in a log of %0d",
             status.census_overflow,
             counts[round],
             CensusLogDepth
             ));
      apb_read(IrqStatusAddr, value);
      if (value[2] != overflow_due)
        fail("irq", model.now, $sformatf(
             "IRQ_STATUS %02x, census_overflow expected %0d", value, overflow_due));
      expect_irq($sformatf("census log round %0d", round));
      apb_write(IrqStatusAddr, 32'h0000_0002);
    end
    census_switch(1'b0);
    drain();
  endtask

  // CENSUS STOP WHILE A COLUMN IS MASKED
  // Two pixels of every golden word of the column get one counted hit each, with threshold 0. A
  // first round runs to the end and times the first log entry through irq_o, with only the
  // census_log interrupt enabled. Each later round stops the census at another offset around that
  // time. Every golden word must then be either written with both of its pixels logged, or left
  // alone. The sweep is off, so the bank serves the census at the same times in every round.
  longint limits_irq_rise;
  bit limits_irq_armed;

  always @(negedge clk)
    if (limits_irq_armed && irq && limits_irq_rise < 0)
      limits_irq_rise = model.now;

  task automatic census_stop_round(int offset, bit stop, output int words, output longint irq_at,
                                   output longint stop_at);
    localparam int Dwell = 160;
    status_reg_t status;
    logic [ApbDataW-1:0] masks_before;
    logic [ApbDataW-1:0] value;
    logic [NumRows-1:0] planned = '0;
    logic [NumRows-1:0] golden;
    int rows[$];
    int entries[$];
    bit logged[int];
    int col;
    longint enable_cycle;
    longint moved;
    census_settings(Dwell, 0);
    apb_read(StatusAddr, status);
    col = int'(status.census_col);
    read_counter(CntCensusMask, masks_before);
    for (int word = 0; word < NumRows / 32; word++) begin
      int first = rng.below(32);
      int second = (first + 1 + rng.below(31)) % 32;
      rows.push_back(32 * word + first);
      rows.push_back(32 * word + second);
    end
    foreach (rows[i]) planned[rows[i]] = 1'b1;

    // enable in a fixed bin phase, so every round keeps the same timing
    while (model.phase != 3) @(negedge clk);
    limits_irq_rise  = -1;
    limits_irq_armed = 1'b1;
    census_switch(1'b1);
    enable_cycle = model.now;
    census_hit_rows(col, rows);
    if (stop) begin
      until_cycle(enable_cycle + offset - 1);
      census_switch(1'b0);
      stop_at = model.now - enable_cycle;
    end else begin
      census_wait_move(col, enable_cycle + BinCycles * (Dwell + 140), moved);
      census_switch(1'b0);
      stop_at = -1;
    end
    cycles(400);
    limits_irq_armed = 1'b0;
    irq_at = limits_irq_rise < 0 ? -1 : limits_irq_rise - enable_cycle;

    census_column(col, golden);
    census_drain_log(entries);
    read_counter(CntCensusMask, value);
    words = 0;
    for (int word = 0; word < NumRows / 32; word++) begin
      logic [31:0] seen = golden[32*word+:32];
      logic [31:0] hit = planned[32*word+:32];
      if ((seen & ~hit) != 0 || (seen != 0 && seen != hit))
        fail("census", model.now, $sformatf(
             "stop %0d cycles after the enable: word %0d of column %0d reads %08x, its pixels with hits are %08x",
             stop_at,
             word,
             col,
             seen,
             hit
             ));
      words += seen != 0;
    end
    foreach (entries[i]) begin
      if (entries[i] / NumRows != col || !golden[entries[i]%NumRows] || logged.exists(entries[i]))
        fail("census", model.now, $sformatf(
             "stop %0d cycles after the enable: log entry column %0d row %0d is not a masked pixel",
             stop_at,
             entries[i] / NumRows,
             entries[i] % NumRows
             ));
      logged[entries[i]] = 1'b1;
    end
    if (entries.size() != $countones(golden) || value - masks_before != $countones(golden))
      fail("census", model.now, $sformatf(
           "stop %0d cycles after the enable: %0d pixels masked, %0d logged, %0d counted",
           stop_at,
           $countones(
               golden
           ),
           entries.size(),
           value - masks_before
           ));
    if (!stop && words != NumRows / 32)
      fail("census", model.now, $sformatf(
           "column %0d without a stop: %0d of 8 golden words written", col, words));

    // clear the column for the next round
    for (int word = 0; word < NumRows / 32; word++)
      if (golden[32*word+:32] != 0)
        write_mask_word(col / RegionCols, (col % RegionCols) * 8 + word, 32'h0);
    apb_write(IrqStatusAddr, 32'h0000_0002);
    cycles(200);
  endtask

  task automatic test_census_stop_mask();
    tb_config_t setup = base_config(50, 4, 50);
    int words;
    int partial = 0;
    longint irq_at;
    longint first_log;
    longint stop_at;
    string line = "";
    u_serdes.set_ready(100, 4);
    setup.census_dwell = 160;
    setup.census_threshold = 0;
    setup.sweep_enable = 1'b0;
    setup.irq_enable = 8'h02;
    program_config(setup);
    wait_live();
    u_matrix.census_adopt = 1'b1;
    apb_write(IrqStatusAddr, 32'h0000_00FF);

    census_stop_round(0, 1'b0, words, first_log, stop_at);
    $display(
        "  census stop: without a stop, first log entry seen on irq_o %0d cycles after the enable",
        first_log);
    if (first_log < 0) begin
      fail("census", model.now, "no census_log interrupt with 16 pixels masked");
      return;
    end
    for (int offset = -40; offset <= 40; offset += 2) begin
      census_stop_round(int'(first_log) + offset, 1'b1, words, irq_at, stop_at);
      partial += words > 0 && words < NumRows / 32;
      line = {line, $sformatf(" %0d:%0d", offset, words)};
    end
    $display("  census stop: golden words written per stop offset from the first log entry:%s",
             line);
    if (partial == 0)
      fail("stimulus", model.now, "no stop fell while the census was writing the column");
    drain();
  endtask

  // BACK-TO-BACK MASK WRITES
  // The host rewrites the golden words of one column with no idle cycle between the transfers, so
  // every write meets the reloads of the ones before it, and three hot pixels of the column leak and
  // reload it too. Rounds alternate between the sweep on and off. With the sweep off only the reloads
  // of the writes and leaks can bring the last golden column in, so the latches must hold it 8 us
  // after the last write.
  localparam longint ReloadSettle = 3200;  // 8 us

  task automatic burst_mask_write(int col, int word, logic [31:0] value, bit select, bit chained);
    mask_select_reg_t selected = '0;
    logic [ApbDataW-1:0] unused;
    selected.region = 3'(col / RegionCols);
    selected.word = 8'((col % RegionCols) * 8 + word);
    if (select) begin
      host(1'b1, MaskSelectAddr, selected, 4'hF, unused, 1'b1);
      if (host_error) fail("host", model.now, "MASK_SELECT write answered with pslverr");
    end
    host(1'b1, MaskDataAddr, value, 4'hF, unused, chained);
    if (host_error) fail("host", model.now, "MASK_DATA write answered with pslverr");
    u_matrix.set_golden_word(col, word, value);
    for (int i = 0; i < 32; i++) model.set_golden(col, 32 * word + i, value[i]);
  endtask

  task automatic test_mask_write_burst();
    localparam int Rounds = 24;
    tb_config_t setup = base_config();
    int col = RegionCols * rng.below(NumRegions) + rng.below(RegionCols);
    int hot_rows[3];
    logic [31:0] written[NumRows/32];
    logic [ApbDataW-1:0] value;
    logic [ApbDataW-1:0] reloads_before;
    longint captures_before;
    int writes = 0;
    int sweep_off_checks = 0;

    u_matrix.set_traffic(2.0e6, 40, 0.0, 0.0);
    foreach (hot_rows[i]) begin
      hot_rows[i] = 32 * rng.below(NumRows / 32) + rng.below(32);
      u_matrix.add_hot_pixel(col, hot_rows[i], 2.0e6);
    end
    u_serdes.set_ready(100, 4);
    program_config(setup);
    wait_live();
    foreach (written[w]) written[w] = '0;
    read_counter(CntColReload, reloads_before);
    captures_before = captures_seen;

    for (int round = 0; round < Rounds; round++) begin
      bit sweep = round % 2 == 0;
      if (chip_config.sweep_enable != sweep) begin
        chip_config.sweep_enable = sweep;
        config_write(CtrlAddr);
      end
      for (int i = 0; i < 3; i++) plan_accept(current() + 200 + 300 * i);
      cycles(rng.below(BinCycles));

      // writes, each pair of transfers chained to the next
      case (round % 3)
        0: begin
          for (int word = 0; word < NumRows / 32; word++) begin
            written[word] = rng.next();
            burst_mask_write(col, word, written[word], 1'b1, word < NumRows / 32 - 1);
            writes++;
          end
        end
        1: begin
          int word = rng.below(NumRows / 32);
          for (int i = 0; i < 6; i++) begin
            written[word] = rng.next();
            burst_mask_write(col, word, written[word], i == 0, i < 5);
            writes++;
          end
        end
        default: begin
          for (int i = 0; i < 12; i++) begin
            int word = rng.below(NumRows / 32);
            written[word] = i % 4 == 3 ? '0 : rng.next();
            burst_mask_write(col, word, written[word], 1'b1, i < 11);
            writes++;
          end
        end
      endcase

      if (sweep) begin
        cycles(rng.below(600));
      end else begin
        cycles(ReloadSettle);
        sweep_off_checks++;
        if (u_matrix.latch_column(col) != u_matrix.golden_column(col))
          fail("chain", model.now, $sformatf(
               "round %0d, sweep off: column %0d latches %064x, golden %064x",
               round,
               col,
               u_matrix.latch_column(col),
               u_matrix.golden_column(col)
               ));
      end
    end

    // read back, then clear the column back to back
    for (int word = 0; word < NumRows / 32; word++) begin
      read_mask_word(col / RegionCols, (col % RegionCols) * 8 + word, value);
      if (value != written[word])
        fail("host", model.now, $sformatf(
             "column %0d word %0d reads %08x after the bursts, %08x written last",
             col,
             word,
             value,
             written[word]
             ));
    end
    read_counter(CntColReload, value);
    $display(
        "  mask write burst: column %0d, %0d writes in %0d rounds, %0d column reloads counted, %0d chain captures, %0d checks with the sweep off",
        col, writes, Rounds, value - reloads_before, captures_seen - captures_before,
        sweep_off_checks);
    if (u_matrix.mixed_updates == 0)
      fail("stimulus", model.now, "no reload loaded an old golden word");
    for (int word = 0; word < NumRows / 32; word++)
      burst_mask_write(col, word, '0, 1'b1, word < NumRows / 32 - 1);
    cycles(ReloadSettle);
    if (u_matrix.latch_column(col) != '0)
      fail("chain", model.now, $sformatf(
           "column %0d latches %064x after it was cleared", col, u_matrix.latch_column(col)));
    drain();
  endtask

  // CENSUS THRESHOLD AT ITS TOP
  // Two pixels of the watched column get counts just above and at the threshold, first 255 and then
  // 254 on the next column. Hits arrive 80 bins old in groups of eight, and each group is checked
  // before the next arrives, so the census queue never drops one and every count is exact. The sweep
  // is off, so only the census reload can bring a new mask bit into the latches.
  localparam int CensusCheckAge = 109;
  localparam int CensusHitAge = 80;  // under the late limit of 100

  task automatic census_hit_groups(int col, int rows[$]);
    for (int first = 0; first < rows.size(); first += 8) begin
      int group[$];
      for (int i = first; i < first + 8 && i < rows.size(); i++) group.push_back(rows[i]);
      census_send(col, group, 2, CensusHitAge);
      cycles(BinCycles * (CensusCheckAge - CensusHitAge + 6));
    end
  endtask

  task automatic census_threshold_dwell(int dwell, int threshold, int counts[2]);
    status_reg_t status;
    logic [ApbDataW-1:0] masks_before;
    logic [ApbDataW-1:0] reloads_before;
    logic [ApbDataW-1:0] masks_after;
    logic [ApbDataW-1:0] reloads_after;
    logic [NumRows-1:0] planned = '0;
    logic [NumRows-1:0] golden;
    logic [NumRows-1:0] latches;
    int pixel[2];
    int rows[$];
    int entries[$];
    int col;
    longint enable_cycle;
    longint moved;
    longint latched = -1;

    // restart on the watched column
    census_switch(1'b0);
    census_settings(dwell, threshold);
    read_counter(CntCensusMask, masks_before);
    read_counter(CntColReload, reloads_before);
    census_switch(1'b1);
    enable_cycle = model.now;
    apb_read(StatusAddr, status);
    col = int'(status.census_col);

    pixel[0] = rng.below(NumRows);
    pixel[1] = (pixel[0] + 1 + rng.below(NumRows - 1)) % NumRows;
    foreach (pixel[p]) begin
      repeat (counts[p]) rows.push_back(pixel[p]);
      if (counts[p] > threshold) planned[pixel[p]] = 1'b1;
    end
    rows.shuffle();

    // Every hit and its bin fall inside the dwell, well clear of both ends.
    until_cycle(enable_cycle + BinCycles * (CensusHitAge + 10));
    census_hit_groups(col, rows);
    if (current() > enable_cycle + BinCycles * (dwell - 100))
      fail("stimulus", model.now, $sformatf(
           "threshold %0d: the hits took %0d of the %0d bins of the dwell",
           threshold,
           (current() - enable_cycle) / BinCycles,
           dwell
           ));
    apb_read(StatusAddr, status);
    if (status.census_drops != 0 || int'(status.census_col) != col)
      fail("census", model.now, $sformatf(
           "threshold %0d: STATUS shows %0d census drops on column %0d, 0 expected on column %0d",
           threshold,
           status.census_drops,
           status.census_col,
           col
           ));

    // end of the dwell
    census_wait_move(col, enable_cycle + BinCycles * (dwell + 140), moved);
    if (moved >= 0 && moved < enable_cycle + BinCycles * dwell - 16)
      fail("census", model.now, $sformatf(
           "threshold %0d: dwell of column %0d ended %0d cycles after the enable, the dwell is %0d bins",
           threshold,
           col,
           moved - enable_cycle,
           dwell
           ));

    // The golden write comes before the move, so the latches must follow within 8 us of the move.
    while (u_matrix.latch_column(col) != planned && current() < moved + ReloadSettle) @(negedge clk);
    latches = u_matrix.latch_column(col);
    if (planned != 0 && latches == planned) latched = current() - moved;
    census_column(col, golden);
    census_drain_log(entries);
    read_counter(CntCensusMask, masks_after);
    read_counter(CntColReload, reloads_after);
    foreach (pixel[p]) if (planned[pixel[p]]) model.set_golden(col, pixel[p], 1'b1);
    $display(
        "  census threshold %0d: column %0d rows %0d and %0d with %0d and %0d hits, %0d masked, %0d logged, %0d counted, %0d reloads, %s",
        threshold, col, pixel[0], pixel[1], counts[0], counts[1], $countones(golden),
        entries.size(), masks_after - masks_before, reloads_after - reloads_before,
        latched < 0 ? "latches not as planned" : $sformatf("latches set %0d cycles after the move", latched));

    // decisions per pixel
    foreach (pixel[p]) begin
      string verdict = planned[pixel[p]] ? "masked" : "left alone";
      bit logged = (col * NumRows + pixel[p]) inside {entries};
      if (golden[pixel[p]] != planned[pixel[p]])
        fail("census", model.now, $sformatf(
             "threshold %0d: column %0d row %0d with %0d counted hits reads %0d in the golden mask, it must be %s",
             threshold,
             col,
             pixel[p],
             counts[p],
             golden[pixel[p]],
             verdict
             ));
      if (logged != planned[pixel[p]])
        fail("census", model.now, $sformatf(
             "threshold %0d: column %0d row %0d with %0d counted hits %s the census log, it must be %s",
             threshold,
             col,
             pixel[p],
             counts[p],
             logged ? "is in" : "is not in",
             verdict
             ));
      if (latches[pixel[p]] != planned[pixel[p]])
        fail("chain", model.now, $sformatf(
             "threshold %0d: column %0d row %0d with %0d counted hits has latch %0d at %0d cycles after the census moved, it must be %s",
             threshold,
             col,
             pixel[p],
             counts[p],
             latches[pixel[p]],
             ReloadSettle,
             verdict
             ));
    end

    // whole column and counters
    if (golden != planned || latches != planned)
      fail("census", model.now, $sformatf(
           "threshold %0d: column %0d masks %0d pixels in the golden mask and %0d in the latches, %0d planned",
           threshold,
           col,
           $countones(golden),
           $countones(latches),
           $countones(planned)
           ));
    if (entries.size() != $countones(planned) || masks_after - masks_before != $countones(planned))
      fail("census", model.now, $sformatf(
           "threshold %0d: %0d census log entries and %0d census masks counted, %0d planned",
           threshold,
           entries.size(),
           masks_after - masks_before,
           $countones(planned)
           ));
    if (planned != 0 && reloads_after == reloads_before)
      fail("chain", model.now, $sformatf(
           "threshold %0d: no column reload counted after a census mask of column %0d", threshold, col
           ));
  endtask

  task automatic test_census_threshold();
    localparam int Dwell = 4000;
    int top_counts[2] = '{260, 255};
    int next_counts[2] = '{255, 254};
    tb_config_t setup = base_config(50, 4, 100);
    u_serdes.set_ready(100, 4);
    setup.census_dwell = Dwell;
    setup.census_threshold = 255;
    setup.sweep_enable = 1'b0;
    program_config(setup);
    wait_live();
    u_matrix.census_adopt = 1'b1;

    census_threshold_dwell(Dwell, 255, top_counts);
    census_threshold_dwell(Dwell, 254, next_counts);
    census_switch(1'b0);
    drain();
  endtask
