  // RELEASE TESTS
  task automatic run_release_test(string name, longint length, output bit found);
    found = 1'b1;
    case (name)
      "quarantine_limit": test_quarantine_limit();
      "mode_echo": test_mode_echo();
      "census_control": test_census_control();
      "no_room": test_no_room();
      "late_overlap": test_late_overlap();
      default: found = 1'b0;
    endcase
  endtask

  // CHAIN OUTPUTS IN RESET
  always @(posedge clk) begin
    if (model != null && model.now >= 2 && !rst_n && (cfg_col != '0 || cfg_to_matrix != '0))
      fail("chain", model.now, $sformatf(
           "chain column select %h or data %h high in reset", cfg_col, cfg_to_matrix));
  end

  // FIELD LAYOUTS
  // The testbench builds and reads port, frame and register words through the design packages, so
  // every field is placed here once by hand at the bit positions of the specification.
  function automatic void layout_expect(string what, logic [31:0] built, logic [31:0] expected);
    if (built !== expected)
      fail("layout", 0, $sformatf("%s packs as %08x, the specification gives %08x", what, built,
                                  expected));
  endfunction

  initial begin
    port_hit_t port = '0;
    header0_t head0 = '0;
    header1_t head1 = '0;
    hit_word_t hit_word = '0;
    trailer_t trailer = '0;
    ctrl_reg_t ctrl = '0;
    trigger_reg_t trigger = '0;
    coinc_reg_t coinc = '0;
    throttle_reg_t throttle = '0;
    census_reg_t census = '0;
    status_reg_t status = '0;
    level_reg_t level = '0;
    ecc_double_reg_t location = '0;
    mask_select_reg_t select = '0;
    census_log_reg_t entry = '0;
    logic [11:0] addresses[$];
    counter_e counters[14] = '{
        CntHitStored, CntHitOverflow, CntHitLate, CntHitMasked, CntColReload, CntLatchMismatch,
        CntEccCorrected, CntEccUncorrectable, CntCensusMask, CntAccept, CntVeto, CntSkipped,
        CntFrame, CntTmr
    };
    logic [11:0] expected_addresses[$] = '{
        12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h040, 12'h080, 12'h084,
        12'h088, 12'h08C, 12'h0A0, 12'h0C0, 12'h0C4, 12'h0C8, 12'h100, 12'h128, 12'h134
    };

    // region port, column 5, row 8, Gray bin 8, ToT 6
    port.col = 5'h13;
    port.row = 8'hA5;
    port.bin_gray = 8'h3C;
    port.tot = 6'h2B;
    layout_expect("region hit", 32'(port), (32'h13 << 22) | (32'hA5 << 14) | (32'h3C << 6) | 32'h2B);

    // frame words
    head0.kind = WordHeader;
    head0.chip_id = 8'hC3;
    head0.event_num = 16'hBEEF;
    layout_expect("header 0", head0, 32'h4000_0000 | (32'hC3 << 21) | (32'hBEEF << 5));
    head1.kind = WordHeader;
    head1.second = 1'b1;
    head1.end_bin = 8'h9A;
    head1.window = 4'h7;
    layout_expect("header 1", head1, 32'h6000_0000 | (32'h9A << 21) | (32'h7 << 17));
    hit_word.kind = WordHit;
    hit_word.col = 8'hE1;
    hit_word.row = 8'h5C;
    hit_word.bin = 8'h81;
    hit_word.tot = 6'h15;
    layout_expect("hit word", hit_word,
                  32'h8000_0000 | (32'hE1 << 22) | (32'h5C << 14) | (32'h81 << 6) | 32'h15);
    trailer.kind = WordTrailer;
    trailer.hit_count = 12'hA53;
    trailer.truncated = 8'h81;
    trailer.late = 8'h42;
    trailer.window_unknown = 1'b1;
    layout_expect("trailer", trailer,
                  32'hC000_0000 | (32'hA53 << 18) | (32'h81 << 10) | (32'h42 << 2) | 32'h1);
    trailer = '0;
    trailer.skipped = 1'b1;
    layout_expect("trailer skipped bit", trailer, 32'h2);
    layout_expect("link marker", LinkMarker, 32'h5A5A_A5A5);
    if (WriteDelay != ListWriteDelay)
      fail("layout", 0, $sformatf(
           "the list write follows the transfer by %0d cycles, the specification gives %0d",
           WriteDelay,
           ListWriteDelay
           ));
    layout_expect("pad word", PadWord, 32'h0);

    // register fields
    ctrl.layer_enable = 16'h8001;
    ctrl.throttle_enable = 1'b1;
    ctrl.mode = 1'b1;
    layout_expect("CTRL", ctrl, 32'h8001_0009);
    ctrl = '0;
    ctrl.census_enable = 1'b1;
    layout_expect("CTRL census_enable", ctrl, 32'h4);
    ctrl = '0;
    ctrl.sweep_enable = 1'b1;
    layout_expect("CTRL sweep_enable", ctrl, 32'h2);
    trigger.late_limit = 7'h7F;
    trigger.window = 4'hF;
    trigger.latency = 7'h7F;
    layout_expect("TRIGGER", trigger, 32'h007F_0F7F);
    coinc.dead_time = 10'h3FF;
    coinc.layers = 3'h7;
    coinc.stretch = 6'h3F;
    layout_expect("COINC", coinc, 32'h03FF_073F);
    throttle.count = 8'hC8;
    throttle.interval = 16'h0FA0;
    layout_expect("THROTTLE", throttle, 32'h00C8_0FA0);
    census.threshold = 8'h14;
    census.dwell = 16'h1388;
    layout_expect("CENSUS", census, 32'h0014_1388);
    status.census_drops = 8'hFF;
    status.census_col = 8'h01;
    status.census_overflow = 1'b1;
    status.busy = 1'b1;
    layout_expect("STATUS", status, 32'h00FF_0105);
    status = '0;
    status.init_done = 1'b1;
    layout_expect("STATUS init_done", status, 32'h2);
    level.queue_entries = 5'h1F;
    level.derand_words = 12'hFFF;
    layout_expect("LEVEL", level, 32'h001F_0FFF);
    location.region = 3'h7;
    location.word = 8'hFF;
    layout_expect("ECC_DOUBLE", location, 32'h0000_07FF);
    select.region = 3'h5;
    select.word = 8'h3A;
    layout_expect("MASK_SELECT", select, 32'h0000_053A);
    entry.valid = 1'b1;
    entry.col = 8'hAB;
    entry.row = 8'hCD;
    layout_expect("CENSUS_LOG", entry, 32'h0001_ABCD);

    // addresses and reset values
    addresses = '{
        CtrlAddr, TriggerAddr, CoincAddr, ThrottleAddr, CensusAddr, IrqEnableAddr, ColMaskAddr,
        StatusAddr, LevelAddr, EccDoubleAddr, IrqStatusAddr, ThrottledAddr, MaskSelectAddr,
        MaskDataAddr, CensusLogAddr, CntHitStoredAddr, CntVetoAddr, CntTmrAddr
    };
    foreach (addresses[i])
      layout_expect($sformatf("address %0d", i), 32'(addresses[i]), 32'(expected_addresses[i]));
    foreach (counters[i])
      layout_expect(counters[i].name(), 32'(counter_addr(counters[i])), 32'h100 + 32'(4 * i));
    layout_expect("CTRL reset", CtrlReset, 32'hFFFF_0002);
    layout_expect("TRIGGER reset", TriggerReset, 32'h0032_0432);
    layout_expect("COINC reset", CoincReset, 32'h0010_0308);
    layout_expect("THROTTLE reset", ThrottleReset, 32'h00C8_0FA0);
    layout_expect("CENSUS reset", CensusReset, 32'h0014_1388);
  end

  // QUARANTINE AFTER A SYNC AND AFTER A RESET
  // Windows end 20 and 2 bins before the first live bin and 1, 3 and 10 bins after it, and every bin
  // around it carries hits. Counted from base_abs, this loses 10 window bins, or as few as 7 where the
  // start of the count is known only to two bins and the model leaves those bins open.
  task automatic quarantine_windows(longint base_abs, int quarantine, int lost_low);
    int ends[5] = '{quarantine - 20, quarantine - 2, quarantine + 1, quarantine + 3, quarantine + 10};
    longint lost_before = model.lost_bins;
    if (model.quarantine != quarantine)
      fail("stimulus", model.now, $sformatf(
           "model quarantine %0d bins, %0d intended", model.quarantine, quarantine));
    foreach (ends[i]) plan_accept_in_bin(base_abs + ends[i] + model.latency, 3);
    for (int since = quarantine - 25; since <= quarantine + 12; since++) begin
      until_bin(base_abs + since);
      for (int i = 0; i < 3; i++)
      void'(send(rng.below(NumCols), rng.below(NumRows), base_abs + since, rng.below(64),
                 current() + 2 + 2 * i, 1'b0));
    end
    until_bin(base_abs + quarantine + 10 + model.latency + Horizon + 20);
    if (model.lost_bins - lost_before < lost_low || model.lost_bins - lost_before > 10)
      fail("stimulus", model.now, $sformatf(
           "%0d window bins lost to the quarantine, %0d to 10 planned",
           model.lost_bins - lost_before,
           lost_low
           ));
  endtask

  // The late limit at the sync sets the quarantine, 90 bins in the first round and 50 in the second,
  // and the limit is changed after the sync to show that the quarantine keeps its value. After the
  // reset the limit is written before the ports open.
  task automatic test_quarantine_limit();
    int limits[2] = '{90, 30};
    int changed[2] = '{40, 100};
    u_matrix.set_traffic(5.0e6, 40, 0.0, 0.0);
    u_serdes.set_ready(100, 4);
    program_config(base_config(50, 4, limits[0]));
    wait_live();
    foreach (limits[round]) begin
      longint sync_abs;
      set_trigger(50, 4, limits[round]);
      cycles(200);
      sync_pulse();
      sync_abs = model.abs_bin;
      set_trigger(50, 4, changed[round]);
      quarantine_windows(sync_abs, limits[round] > DeliveryLimit ? limits[round] : DeliveryLimit,
                         10);
    end

    while (!model.idle()) @(negedge clk);
    reset_chip(10);
    program_config(base_config(50, 4, 90));
    if (model.ports_open)
      fail("stimulus", model.now, "the ports opened before the late limit was written");
    wait_open();
    quarantine_windows(model.base_high, 90, 7);
    drain();
  endtask

  // ECHO OF THE LAST MASTER ACCEPT
  // The change to slave mode is written while a coincidence is in flight, and one accept_i edge
  // follows its accept_o at a set offset. Up to 17 cycles it is vetoed without a number, later it is a
  // slave accept. A slave accept after each round shows that the change took effect.
  task automatic test_mode_echo();
    int offsets[6] = '{2, 10, 17, 18, 19, 30};
    tb_config_t setup = master_config(25, 2, 50);
    u_matrix.set_traffic(2.0e6, 40, 0.0, 0.0);
    u_serdes.set_ready(100, 4);
    u_layers.set_shape(2, 2, 0);
    setup.master = 1'b0;
    program_config(setup);
    wait_live();
    expected_vetoes = 0;
    foreach (offsets[i]) begin
      longint accept_cycle;
      longint events_before;
      enter_master();
      accept_cycle = coincidence(current() + 20, model.latency);
      until_cycle(accept_cycle - 100);
      enter_mode(1'b0);

      events_before = model.accepts;
      if (offsets[i] > 17) begin
        until_cycle(accept_cycle + PulseCycles + 1);
        model.master = 1'b0;
      end
      until_cycle(accept_cycle + offsets[i]);
      pulse_accept_in();
      if (offsets[i] <= 17) expected_vetoes++;
      until_cycle(accept_cycle + 60);
      model.master = 1'b0;
      if (model.accepts - events_before != (offsets[i] > 17 ? 2 : 1))
        fail("stimulus", model.now, $sformatf(
             "echo %0d cycles after accept_o: %0d accepts reached the model",
             offsets[i],
             model.accepts - events_before
             ));
      check_vetoes($sformatf("echo %0d cycles after accept_o", offsets[i]));

      plan_accept(current() + 10);
      cycles(60);
      check_vetoes($sformatf("slave accept after the echo at %0d cycles", offsets[i]));
      cycles(100);
    end
    drain();
  endtask

  // CENSUS CONTROL
  task automatic census_switch(bit enable);
    chip_config.census_enable = enable;
    config_write(CtrlAddr);
  endtask

  task automatic census_settings(int dwell, int threshold);
    chip_config.census_dwell = dwell;
    chip_config.census_threshold = threshold;
    config_write(CensusAddr);
  endtask

  // Census drops and column, read some cycles after the last hit so that it has reached the census.
  task automatic expect_census(int drops, int col, string what);
    status_reg_t status;
    cycles(30);
    apb_read(StatusAddr, status);
    if (int'(status.census_drops) != drops || int'(status.census_col) != col)
      fail("census", model.now, $sformatf(
           "%s: STATUS shows %0d census drops on column %0d, expected %0d on column %0d",
           what,
           status.census_drops,
           status.census_col,
           drops,
           col
           ));
  endtask

  // One hit per row, stamped in the bin before the transfer, one every gap cycles.
  task automatic census_send(int col, int rows[$], int gap, int age = 1);
    longint at = current() + 4;
    foreach (rows[i]) begin
      longint stamp_abs;
      int unused_phase;
      model.predict(at, stamp_abs, unused_phase);
      at = send(col, rows[i], stamp_abs - age, rng.below(64), at) + gap;
    end
    until_cycle(at);
  endtask

  // Polls STATUS until the census column leaves col and gives the cycle in which that was seen.
  task automatic census_wait_move(int col, longint limit, output longint seen);
    status_reg_t status;
    seen = -1;
    while (current() < limit) begin
      longint sample = current();
      apb_read(StatusAddr, status);
      if (int'(status.census_col) != col) begin
        seen = sample;
        if (int'(status.census_col) != (col + 1) % NumCols)
          fail("census", model.now, $sformatf(
               "census moved from column %0d to %0d", col, status.census_col));
        return;
      end
      cycles(40);
    end
    fail("census", model.now, $sformatf("census stayed on column %0d", col));
  endtask

  task automatic census_drain_log(output int entries[$]);
    census_log_reg_t entry;
    entries.delete();
    do begin
      apb_read(CensusLogAddr, entry);
      if (entry.valid) entries.push_back(int'(entry.col) * NumRows + int'(entry.row));
      else if (entry != 0) fail("census", model.now, $sformatf("empty CENSUS_LOG reads %08x", entry));
    end while (entry.valid && entries.size() <= NumRows);
  endtask

  // Drops, stops and restarts, the census log and its interrupts, and a whole census sweep.
  task automatic test_census_control();
    localparam int Dwell = 300;
    localparam int Threshold = 1;
    tb_config_t setup = base_config(50, 4, 50);
    status_reg_t status;
    logic [ApbDataW-1:0] value;
    logic [ApbDataW-1:0] masks_before;
    logic [NumRows-1:0] golden;
    int rows[$];
    int crowd[$];
    int single[$];
    int entries[$];
    int first_col;
    int next_col;
    int pixel_p;
    int pixel_q;
    int pixel_r;
    int pixel_s;
    longint enable_cycle;
    longint moved;
    longint previous;
    longint updates_before;
    longint captures_before;
    int steps;
    bit wrapped;

    u_serdes.set_ready(100, 4);
    setup.census_dwell = Dwell;
    setup.census_threshold = Threshold;
    setup.irq_enable = 8'h06;
    program_config(setup);
    wait_live();
    u_matrix.census_adopt = 1'b1;
    apb_write(IrqStatusAddr, 32'h0000_00FF);

    // SWEEP WITH EQUAL LATCHES
    // Nothing changes the golden mask here, so the sweep captures every column and updates none.
    updates_before = u_matrix.chain_updates;
    captures_before = captures_seen;
    cycles(4000);
    if (u_matrix.chain_updates != updates_before || captures_seen - captures_before < NumCols)
      fail("chain", model.now, $sformatf(
           "%0d updates and %0d captures in 4,000 cycles with the latches equal to the golden mask",
           u_matrix.chain_updates - updates_before,
           captures_seen - captures_before
           ));

    while (rows.size() < 26) begin
      int row = rng.below(NumRows);
      if (!(row inside {rows})) rows.push_back(row);
    end
    pixel_p = rows[0];
    pixel_q = rows[1];
    pixel_r = rows[2];
    pixel_s = rows[3];
    crowd = rows[6:25];

    // DROPS AND A STOP DURING THE DWELL
    // Pixel P is counted once before the stop. The 20 crowd hits meet a queue of 8, and the stop
    // discards the 8 waiting ones.
    census_switch(1'b1);
    apb_read(StatusAddr, status);
    first_col = int'(status.census_col);
    if (status.census_drops != 0)
      fail("census", model.now, $sformatf("%0d census drops right after the enable", status.census_drops));
    single.push_back(pixel_p);
    census_send(first_col, single, 2);
    cycles(BinCycles * 115);
    census_send(first_col, crowd, 2);
    expect_census(12, first_col, "20 hits against a queue of 8");
    census_switch(1'b0);
    expect_census(20, first_col, "stop with 8 hits waiting");

    // RESTART ON THE SAME COLUMN
    // The count of P restarts, so its second hit leaves it at the threshold. Q goes over it.
    census_switch(1'b1);
    enable_cycle = model.now;
    expect_census(0, first_col, "enable after a stop");
    single = {pixel_p, pixel_q, pixel_q};
    census_send(first_col, single, 2);
    census_wait_move(first_col, enable_cycle + BinCycles * (Dwell + 140), moved);
    if (moved >= 0 && moved < enable_cycle + BinCycles * Dwell - 16)
      fail("census", model.now, $sformatf(
           "dwell of column %0d ended %0d cycles after the enable, the dwell is %0d bins",
           first_col,
           moved - enable_cycle,
           Dwell
           ));
    next_col = (first_col + 1) % NumCols;
    previous = moved;

    // LOG, INTERRUPT AND GOLDEN MASK
    apb_read(IrqStatusAddr, value);
    if (!value[1]) fail("irq", model.now, $sformatf("IRQ_STATUS %02x with a census log entry", value));
    apb_write(IrqStatusAddr, 32'h0000_0002);
    apb_read(IrqStatusAddr, value);
    if (!value[1])
      fail("irq", model.now, "census_log cleared while the census log still holds an entry");
    census_drain_log(entries);
    if (entries.size() != 1 || entries[0] != first_col * NumRows + pixel_q)
      fail("census", model.now, $sformatf(
           "census log holds %p, expected column %0d row %0d only", entries, first_col, pixel_q));
    apb_write(IrqStatusAddr, 32'h0000_0002);
    expect_reg(IrqStatusAddr, 32'h0, "census_log cleared with the log empty");
    expect_irq("census_log cleared");
    census_column(first_col, golden);
    if (golden != NumRows'(1) << pixel_q)
      fail("census", model.now, $sformatf(
           "column %0d masks %0d pixels, row %0d alone expected (P is row %0d)",
           first_col,
           $countones(golden),
           pixel_q,
           pixel_p
           ));
    model.set_golden(first_col, pixel_q, 1'b1);
    expect_reg(counter_addr(CntCensusMask), 32'd1, "census masks after the first column");
    if (u_matrix.census_masked.size() != 1)
      fail("census", model.now, $sformatf(
           "%0d latches masked by the census, 1 expected", u_matrix.census_masked.size()));

    // STOP WHILE THE QUEUE EMPTIES AFTER THE DWELL
    // S goes over the threshold early. R's two hits arrive 25 bins before the dwell ends and wait
    // some 80 bins past it, and the stop falls in that wait, so no pixel may be masked.
    single = {pixel_s, pixel_s};
    census_send(next_col, single, 2);
    until_cycle(previous + BinCycles * (Dwell - 25));
    single = {pixel_r, pixel_r};
    census_send(next_col, single, 2);
    until_cycle(previous + BinCycles * (Dwell + 40));
    census_switch(1'b0);
    expect_census(2, next_col, "stop while the queue empties");
    cycles(BinCycles * 150);
    census_column(next_col, golden);
    if (golden != '0)
      fail("census", model.now, $sformatf(
           "column %0d masks %0d pixels after a stop in the wait for the queue",
           next_col,
           $countones(golden)
           ));
    expect_reg(counter_addr(CntCensusMask), 32'd1, "census masks after the stop in the wait");

    // SATURATED DROPS
    // 320 hits in 200 bins, which the queue of 8 cannot take, and no pixel may be masked.
    census_settings(Dwell, 255);
    census_switch(1'b1);
    expect_census(0, next_col, "enable after a stop in the wait");
    rows.delete();
    for (int i = 0; i < 320; i++) rows.push_back(i % NumRows);
    census_send(next_col, rows, 5);
    expect_census(255, next_col, "320 hits against a queue of 8");
    census_switch(1'b0);
    expect_census(255, next_col, "stop with the drops saturated");

    // DROPS AT A SYNC
    // Three hits wait when the sync comes and two arrive in the quarantine after it.
    census_switch(1'b1);
    expect_census(0, next_col, "enable before a sync");

    // Hits of a pixel masked in the golden mask never reach the census queue.
    mask_pixel(next_col, pixel_q, 1'b1);
    single.delete();
    repeat (20) single.push_back(pixel_q);
    census_send(next_col, single, 2);
    expect_census(0, next_col, "20 hits of a masked pixel");
    mask_pixel(next_col, pixel_q, 1'b0);
    single = {pixel_p, pixel_q, pixel_s};
    census_send(next_col, single, 2);
    sync_pulse();
    single = {pixel_p, pixel_r};
    census_send(next_col, single, 2);
    cycles(BinCycles * 120);
    expect_census(5, next_col, "three hits waiting at a sync and two in its quarantine");
    census_switch(1'b0);
    expect_census(5, next_col, "stop after the sync");
    wait_live();

    // LOG OVERFLOW
    // Threshold 0 and forty single hits, eight at a time so that the queue never drops one. The
    // hits are 45 bins old on arrival, so each group is checked 64 bins later.
    census_settings(400, 0);
    census_switch(1'b1);
    enable_cycle = model.now;
    read_counter(CntCensusMask, masks_before);
    rows.delete();
    for (int i = 0; i < 40; i++) rows.push_back((pixel_r + 3 + 5 * i) % NumRows);
    for (int group = 0; group < 5; group++) begin
      census_send(next_col, rows[8*group:8*group+7], 2, 45);
      cycles(BinCycles * 70);
    end
    expect_census(0, next_col, "forty hits in groups of eight");
    census_wait_move(next_col, enable_cycle + BinCycles * (400 + 140), moved);
    cycles(200);
    census_drain_log(entries);
    read_counter(CntCensusMask, value);
    apb_read(StatusAddr, status);
    census_column(next_col, golden);
    for (int i = 0; i < 40; i++) model.set_golden(next_col, rows[i], 1'b1);
    $display("  census log: %0d pixels masked, %0d logged, overflow %0d", value - masks_before,
             entries.size(), status.census_overflow);
    if (value - masks_before != 40 || $countones(golden) != 40)
      fail("census", model.now, $sformatf(
           "%0d census masks counted and %0d pixels masked, 40 expected",
           value - masks_before,
           $countones(golden)
           ));
    foreach (entries[i])
      if (entries[i] / NumRows != next_col || !golden[entries[i]%NumRows])
        fail("census", model.now, $sformatf(
             "log entry column %0d row %0d was not masked", entries[i] / NumRows, entries[i] % NumRows
             ));
    if (status.census_overflow != (entries.size() < value - masks_before))
      fail("census", model.now, $sformatf(
           "STATUS.census_overflow %0d with %0d masks and %0d log entries",
           status.census_overflow,
           value - masks_before,
           entries.size()
           ));
    apb_read(IrqStatusAddr, value);
    if (value[2] != status.census_overflow)
      fail("irq", model.now, $sformatf(
           "IRQ_STATUS %02x with STATUS.census_overflow %0d", value, status.census_overflow));
    expect_irq("census overflow");
    census_switch(1'b0);

    // A WHOLE SWEEP
    // Four-bin dwells with no hits. Every move goes to the next column and no dwell is short.
    census_settings(4, 255);
    census_switch(1'b1);
    previous = current();
    steps = 0;
    wrapped = 1'b0;
    begin
      int col;
      longint limit = current() + 400_000;
      apb_read(StatusAddr, status);
      col = int'(status.census_col);
      while (steps <= NumCols && current() < limit) begin
        longint sample = current();
        apb_read(StatusAddr, status);
        if (int'(status.census_col) == col) continue;
        if (int'(status.census_col) != (col + 1) % NumCols)
          fail("census", model.now, $sformatf(
               "census moved from column %0d to %0d", col, status.census_col));
        if (steps > 0 && sample - previous < BinCycles * 4 - 4)
          fail("census", model.now, $sformatf(
               "column %0d watched for at most %0d cycles, the dwell is 4 bins",
               col,
               sample - previous
               ));
        wrapped |= status.census_col == 0;
        col = int'(status.census_col);
        previous = sample;
        steps++;
      end
      if (steps <= NumCols || !wrapped)
        fail("census", model.now, $sformatf(
             "%0d census moves seen, the sweep %s column 255", steps, wrapped ? "passed" : "never passed"));
    end
    census_switch(1'b0);
    expect_reg(counter_addr(CntCensusMask), 32'd41, "census masks after the sweep");
    drain();
  endtask

  // NO ROOM FOR AN ACCEPT
  localparam int DerandWords = 2048;

  // Takes the event of the last accept_i edge out of the model. The edge keeps its number, but no
  // frame and no accept count are due for it.
  function automatic void expect_room_veto();
    tb_event e;
    if (model.pending.size() == 0 || model.pending[$].accept_cycle != model.last_accept_cycle) begin
      fail("stimulus", model.now, "the vetoed accept_i edge did not reach the model");
      return;
    end
    e = model.pending.pop_back();
    model.accepts--;
    model.counted_accepts--;
    expected_vetoes++;
  endfunction

  // One accept_i edge, with CNT_VETO read before and after it. A vetoed edge leaves the model, and
  // it is an error unless the test expects no room.
  task automatic room_accept(bit no_room, string what);
    logic [ApbDataW-1:0] veto_before;
    logic [ApbDataW-1:0] veto_after;
    read_counter(CntVeto, veto_before);
    pulse_accept_in();
    cycles(16);
    read_counter(CntVeto, veto_after);
    if (veto_after != veto_before) begin
      expect_room_veto();
      if (!no_room)
        fail("trigger", model.now, $sformatf(
             "%s: accept_i edge vetoed, the queue and the records should still have room", what));
    end else if (no_room) begin
      fail("trigger", model.now, $sformatf("%s: accept_i edge taken with no room left", what));
    end
  endtask

  task automatic expect_level(int entries_low, int entries_high, int words_low, int words_high,
                              string what);
    level_reg_t level;
    apb_read(LevelAddr, level);
    $display("  %s: LEVEL shows %0d queue entries and %0d derandomizer words", what,
             level.queue_entries, level.derand_words);
    if (level.queue_entries < entries_low || level.queue_entries > entries_high ||
        level.derand_words < words_low || level.derand_words > words_high)
      fail("status", model.now, $sformatf(
           "%s: LEVEL shows %0d entries and %0d words, expected %0d to %0d and %0d to %0d",
           what,
           level.queue_entries,
           level.derand_words,
           entries_low,
           entries_high,
           words_low,
           words_high
           ));
  endtask

  task automatic test_no_room();
    longint end_abs;
    longint at;
    u_matrix.set_traffic(10.0e6, 40, 0.0, 0.0);
    u_serdes.set_ready(100, 4);
    program_config(base_config(50, 8, 50));
    expected_vetoes = 0;
    wait_live();

    // QUEUE ENTRY UNTIL THE SEAL
    // With the link stopped, one event keeps its entry until E leaves the horizon, and its frame then
    // waits in the derandomizer. The link may hold the first frame word behind the marker.
    u_matrix.quiet();
    cycles(BinCycles * (Horizon + 4));
    u_serdes.stall(1_000_000);
    end_abs = model.abs_bin + 6;
    at = model.cycle_of(end_abs + 1, 0);
    for (int i = 0; i < 12; i++)
      void'(send(rng.below(NumCols), rng.below(NumRows), end_abs - i % 4, rng.below(64), at + 3 * i));
    plan_accept_in_bin(end_abs + model.latency, 2);
    until_bin(end_abs + 100);
    expect_level(1, 1, 0, 15, "E 100 bins old");
    until_bin(end_abs + Horizon + 5);
    expect_level(0, 0, 14, 15, "E past the horizon");
    u_serdes.stall(0);
    while (!model.idle()) @(negedge clk);
    expect_level(0, 0, 0, 0, "after the frame");

    // FULL DERANDOMIZER
    // One window over each of 11 clusters gives some 2,800 hit words. A 250-hit event takes about 450
    // cycles to read, so the clusters come 60 bins apart to let each be read before its bins expire.
    // The derandomizer fills, and nothing leaves it from then on.
    u_serdes.stall(1_000_000);
    for (int i = 0; i < 11; i++) begin
      longint cluster_abs = model.abs_bin;
      u_matrix.cluster(250, rng.range(40, 215), rng.range(40, 215));
      plan_accept_in_bin(cluster_abs + 3 + model.latency, rng.below(BinCycles));
      cycles(BinCycles * 60);
    end
    while (accept_plan.size() > 0 || accept_hold > 0 || accept_gap > 0) @(negedge clk);
    begin
      level_reg_t level;
      longint limit = current() + 20000;
      do begin
        cycles(100);
        apb_read(LevelAddr, level);
      end while (level.derand_words != DerandWords && current() < limit);
    end
    expect_level(0, QueueSize, DerandWords, DerandWords, "derandomizer full");

    // QUEUE, SKIP RECORDS AND SPARE RECORDS
    // Accepts fill the queue and the 16 records, and each of 16 syncs with one accept after it takes
    // a spare record, with a repeat of it behind. The last spare record leaves no room, so the
    // repeat after the 16th sync is already vetoed.
    for (int i = 0; i < 36; i++) room_accept(1'b0, $sformatf("accept %0d of the fill", i + 1));
    for (int round = 0; round < 16; round++) begin
      sync_pulse();
      cycles(SyncMargin);
      room_accept(1'b0, $sformatf("first accept after sync %0d", round + 1));
      room_accept(round == 15, $sformatf("second accept after sync %0d", round + 1));
      cycles(SyncMargin);
    end
    expect_level(QueueSize, QueueSize, DerandWords, DerandWords, "queue and records full");

    // NO ROOM
    // Every edge from here is vetoed but numbered, after a sync and after a vetoed edge.
    sync_pulse();
    cycles(SyncMargin);
    room_accept(1'b1, "first accept after sync 17");
    room_accept(1'b1, "second accept after sync 17");
    cycles(SyncMargin);
    sync_pulse();
    cycles(SyncMargin);
    room_accept(1'b1, "first accept after sync 18");
    cycles(SyncMargin);
    check_vetoes("edges without room");
    expect_level(QueueSize, QueueSize, DerandWords, DerandWords, "after the vetoed edges");

    // ROOM AGAIN
    u_serdes.stall(0);
    while (model.pending.size() > 0) @(negedge clk);
    plan_accept(current() + 1);
    drain();
  endtask

  // LATE HIT IN OVERLAPPING WINDOWS
  // Three windows hold bin b, and a hit of b arrives at list-write age 60, after all three closed and
  // before any was sealed, so every one of the three frames must flag b late.
  task automatic test_late_overlap();
    u_serdes.set_ready(100, 2);
    program_config(base_config(40, 4, 50));
    wait_live();
    for (int round = 0; round < 3; round++) begin
      longint b = model.abs_bin + 4;
      longint late_before = model.late_bins;
      plan_accept_in_bin(b + model.latency, 1);
      plan_accept_in_bin(b + 1 + model.latency, 3);
      plan_accept_in_bin(b + 3 + model.latency, 5);
      for (int i = 0; i < 4; i++)
        void'(send(rng.below(NumCols), rng.below(NumRows), b - i % 2, rng.below(64),
                   model.cycle_of(b + 1, 0) + 3 * i));
      void'(send(rng.below(NumCols), rng.below(NumRows), b, rng.below(64),
                 model.cycle_of(b + 60, 2 + round) - CapLatency));
      until_bin(b + Horizon + 10);
      while (model.pending.size() > 0) @(negedge clk);
      if (model.late_bins - late_before != 3)
        fail("stimulus", model.now, $sformatf(
             "%0d late bins in the three frames over bin %0d, 3 expected",
             model.late_bins - late_before,
             b & 8'hFF
             ));
    end
    drain();
  endtask
