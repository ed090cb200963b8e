module tb_cap;
  import plt_pkg::*;

  localparam int unsigned Seed = 32'h0C0F_FEE5;
  localparam longint MaxCycles = 400_000;
  localparam int unsigned QuarantineAtReset = 127;
  localparam int unsigned DeliveryBins = 50;  // a hit reaches its port up to 1 us after its bin
  localparam int unsigned SinceMax = 255;
  localparam int unsigned MaskWords = 256;
  localparam longint BinPeriod = longint'(BinCycles);
  localparam longint WordPeriod = longint'(WordCycles);
  localparam longint OutcomeDelay = longint'(CapLatency) - 1;
  localparam longint BankDelay = longint'(MaskLookupLatency);

  // DUT SIGNALS
  logic clk_i;
  logic rst_ni;
  logic sync_i;
  logic init_done_i;
  logic [LateLimitW-1:0] late_limit_i;
  logic hit_valid_i;
  port_hit_t hit_i;
  logic [MaskDataW-1:0] lookup_word_i;
  timebase_t tb;
  logic [BinW-1:0] bin_gray;
  logic hit_ready;
  mask_lookup_t lookup;
  col_request_t reload;
  buf_append_t append;
  census_tap_t tap;
  logic masked;

  plt_timebase u_timebase (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sync_i      (sync_i),
      .init_done_i (init_done_i),
      .late_limit_i(late_limit_i),
      .tb_o        (tb),
      .bin_gray_o  (bin_gray)
  );

  plt_cap u_cap (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tb_i         (tb),
      .init_done_i  (init_done_i),
      .hit_valid_i  (hit_valid_i),
      .hit_ready_o  (hit_ready),
      .hit_i        (hit_i),
      .lookup_o     (lookup),
      .lookup_word_i(lookup_word_i),
      .reload_o     (reload),
      .append_o     (append),
      .tap_o        (tap),
      .masked_o     (masked)
  );

  // CLOCK
  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = !clk_i;
  end

  // STIMULUS FOR THE NEXT CYCLE
  logic stim_rst_n;
  logic stim_sync;
  logic stim_init_done;
  logic [LateLimitW-1:0] stim_late_limit;
  logic stim_valid;
  port_hit_t stim_hit;
  logic stim_write;
  logic [MaskAddrW-1:0] stim_write_addr;
  logic [MaskDataW-1:0] stim_write_data;

  // REFERENCE MODEL STATE
  typedef struct {
    logic masked;
    port_hit_t hit;
  } outcome_t;

  longint cycle;
  longint bin_start;  // first cycle of bin 0
  bit bin_start_sync;  // bin 0 was started by a sync, not by reset
  longint word_base;  // cycle of the last reset release
  bit sync_last_sample;
  longint sync_due[$];
  int unsigned since;
  int unsigned quarantine;
  bit ready_reg;
  bit in_reset;
  port_hit_t lookup_due[longint];
  outcome_t outcome_due[longint];
  logic [MaskDataW-1:0] bank_reply[longint];
  logic [MaskDataW-1:0] mask_mem[MaskWords];
  timebase_t tb_expected;
  logic expected_ready;
  logic [BinW-1:0] last_gray;
  logic [BinW-1:0] last_bin;
  logic last_live_any;
  logic last_init_done;

  // COVERAGE COUNTS
  int unsigned transfers;
  int unsigned appends;
  int unsigned drops;
  int unsigned syncs;
  int unsigned resets;
  int unsigned resets_in_traffic;
  int unsigned first_cycle_offers;
  int unsigned closed_offers;
  int unsigned write_seen_races;
  int unsigned write_hidden_races;
  int unsigned live_rises;
  int unsigned live_saturated;
  int unsigned gray_wraps;
  int unsigned word_ticks;
  int unsigned init_drops;
  int unsigned ready_init_drops;
  int unsigned old_stamp_checks;

  // HELPERS
  function automatic logic [BinW-1:0] model_gray(logic [BinW-1:0] value);
    return value ^ (value >> 1);
  endfunction

  function automatic logic [BinW-1:0] model_binary(logic [BinW-1:0] code);
    logic [BinW-1:0] value;
    for (int i = 0; i < BinW; i++) begin
      value[i] = ^(code >> i);
    end
    return value;
  endfunction

  function automatic logic [MaskAddrW-1:0] word_address(port_hit_t hit);
    return {hit.col, hit.row[7:5]};
  endfunction

  function automatic void expect_value(string what, longint got, longint want);
    if (got != want) begin
      $fatal(1, "cycle %0d: %s is 0x%0h, expected 0x%0h", cycle, what, got, want);
    end
  endfunction

  // EXPECTED TIME BASE
  function automatic timebase_t model_timebase();
    timebase_t result;
    longint offset;
    offset = cycle - bin_start;
    result.tick = (offset % BinPeriod == 0) && (offset != 0);
    result.sync = bin_start_sync && (offset == 0);
    result.bin = BinW'((offset / BinPeriod) % 256);
    result.word_tick = ((cycle - word_base) % WordPeriod == 0) && (cycle != word_base);
    result.live_any = (since >= quarantine);
    result.live_max = '0;
    if (result.live_any) begin
      result.live_max = BinW'(since - quarantine);
      if (since - quarantine >= Horizon) begin
        result.live_max = BinW'(Horizon - 1);
      end
    end
    return result;
  endfunction

  // The reset is asynchronous, so its values show in the cycle in which it is asserted.
  task automatic model_reset(longint first_cycle);
    bin_start = first_cycle;
    bin_start_sync = 1'b0;
    word_base = first_cycle;
    sync_last_sample = 1'b0;
    sync_due.delete();
    since = 0;
    quarantine = QuarantineAtReset;
    ready_reg = 1'b0;
    lookup_due.delete();
    outcome_due.delete();
    bank_reply.delete();
  endtask

  // CHECK ONE CYCLE
  // One checker takes fields of every width.
  /* verilator lint_off WIDTHEXPAND */
  task automatic check_cycle();
    bit has_outcome;
    outcome_t outcome;

    tb_expected = model_timebase();
    expect_value("tb.tick", tb.tick, tb_expected.tick);
    expect_value("tb.word_tick", tb.word_tick, tb_expected.word_tick);
    expect_value("tb.sync", tb.sync, tb_expected.sync);
    expect_value("tb.bin", tb.bin, tb_expected.bin);
    expect_value("tb.live_any", tb.live_any, tb_expected.live_any);
    expect_value("tb.live_max", tb.live_max, tb_expected.live_max);
    expect_value("bin_gray_o", bin_gray, model_gray(tb_expected.bin));
    if (tb.tick) begin
      expect_value("Gray bits changed at a bin step", $countones(bin_gray ^ last_gray), 1);
      if (last_bin == 8'hFF && tb.bin == 8'h00 && tb.tick) begin
        gray_wraps++;
      end
    end
    last_bin  = tb.bin;
    last_gray = bin_gray;
    if (tb.word_tick) begin
      word_ticks++;
    end
    if (tb.sync) begin
      syncs++;
    end
    if (tb.live_any && !last_live_any) begin
      live_rises++;
    end
    last_live_any = tb.live_any;
    if (tb.live_max == BinW'(Horizon - 1)) begin
      live_saturated++;
    end

    expected_ready = ready_reg && init_done_i;
    expect_value("hit_ready_o", hit_ready, expected_ready);

    expect_value("lookup_o.valid", lookup.valid, lookup_due.exists(cycle));
    if (lookup_due.exists(cycle)) begin
      expect_value("lookup_o.addr", lookup.addr, word_address(lookup_due[cycle]));
    end

    has_outcome = outcome_due.exists(cycle);
    if (has_outcome) begin
      outcome = outcome_due[cycle];
    end
    expect_value("masked_o", masked, has_outcome && outcome.masked);
    expect_value("reload_o.valid", reload.valid, has_outcome && outcome.masked);
    expect_value("append_o.valid", append.valid, has_outcome && !outcome.masked);
    expect_value("tap_o.valid", tap.valid, has_outcome && !outcome.masked);
    if (has_outcome && outcome.masked) begin
      expect_value("reload_o.col", reload.col, outcome.hit.col);
      drops++;
    end
    if (has_outcome && !outcome.masked) begin
      expect_value("append_o.bin", append.bin, model_binary(outcome.hit.bin_gray));
      expect_value("append_o.hit.col", append.hit.col, outcome.hit.col);
      expect_value("append_o.hit.row", append.hit.row, outcome.hit.row);
      expect_value("append_o.hit.tot", append.hit.tot, outcome.hit.tot);
      expect_value("tap_o.col", tap.col, outcome.hit.col);
      expect_value("tap_o.row", tap.row, outcome.hit.row);
      expect_value("tap_o.bin", tap.bin, model_binary(outcome.hit.bin_gray));
      appends++;
    end
  endtask
  /* verilator lint_on WIDTHEXPAND */

  // ADVANCE THE MODEL TO THE NEXT CYCLE
  task automatic model_advance();
    bit transfer;
    bit sync_next;
    bit tick_next;
    longint next_offset;
    port_hit_t looked_up;
    logic [MaskAddrW-1:0] address;

    if (!rst_ni) begin
      in_reset = 1'b1;
      model_reset(cycle + 1);
    end else begin
      in_reset = 1'b0;

      // time base
      if (sync_i && !sync_last_sample) begin
        sync_due.push_back(cycle + 3);
      end
      sync_last_sample = sync_i;
      sync_next = (sync_due.size() != 0) && (sync_due[0] == cycle + 1);
      if (sync_next) begin
        void'(sync_due.pop_front());
        bin_start = cycle + 1;
        bin_start_sync = 1'b1;
      end
      next_offset = cycle + 1 - bin_start;
      tick_next   = (next_offset % BinPeriod == 0) && (next_offset != 0);
      if (sync_next || !init_done_i) begin
        since = 0;
        quarantine = (32'(late_limit_i) > DeliveryBins) ? 32'(late_limit_i) : DeliveryBins;
      end else if (tick_next && since < SinceMax) begin
        since++;
      end

      // capture
      transfer = hit_valid_i && expected_ready;
      if (hit_valid_i && !expected_ready && !init_done_i) begin
        closed_offers++;
      end
      if (lookup_due.exists(cycle)) begin
        looked_up = lookup_due[cycle];
        address = word_address(looked_up);
        outcome_due[cycle+OutcomeDelay] = '{
            masked: mask_mem[address][looked_up.row[4:0]],
            hit: looked_up
        };
        if (stim_write && stim_write_addr == address) begin
          write_hidden_races++;
        end
        lookup_due.delete(cycle);
      end
      if (transfer) begin
        lookup_due[cycle+1] = hit_i;
        transfers++;
        if (stim_write && stim_write_addr == word_address(hit_i)) begin
          write_seen_races++;
        end
      end
      ready_reg = init_done_i && !transfer;
    end

    // mask bank, answering the lookups the DUT actually issues
    if (lookup.valid) begin
      bank_reply[cycle+BankDelay] = mask_mem[lookup.addr];
    end
    if (stim_write) begin
      mask_mem[stim_write_addr] = stim_write_data;
    end

    outcome_due.delete(cycle);
    bank_reply.delete(cycle);
  endtask

  // ONE CLOCK CYCLE
  task automatic run_cycle();
    @(negedge clk_i);
    rst_ni = stim_rst_n;
    sync_i = stim_sync;
    init_done_i = stim_init_done;
    late_limit_i = stim_late_limit;
    hit_valid_i = stim_valid;
    hit_i = stim_hit;
    lookup_word_i = bank_reply.exists(cycle) ? bank_reply[cycle] : $urandom();
    if (in_reset && rst_ni && stim_valid) begin
      first_cycle_offers++;
    end
    if (rst_ni && !in_reset && last_init_done && !init_done_i) begin
      init_drops++;
      if (ready_reg) begin
        ready_init_drops++;
      end
    end
    last_init_done = init_done_i;
    if (!rst_ni && !in_reset) begin
      resets++;
      if (lookup_due.size() + outcome_due.size() != 0) begin
        resets_in_traffic++;
      end
      model_reset(cycle);
    end
    #1;
    check_cycle();
    model_advance();
    stim_write = 1'b0;
    cycle++;
    if (cycle > MaxCycles) begin
      $fatal(1, "watchdog: test still running after %0d cycles", cycle);
    end
  endtask

  task automatic run_cycles(int unsigned count);
    repeat (count) run_cycle();
  endtask

  // Ready of the cycle about to run, known before its inputs are applied.
  function automatic bit ready_next();
    return ready_reg && stim_init_done && stim_rst_n;
  endfunction

  task automatic offer_until_taken(port_hit_t hit);
    stim_hit   = hit;
    stim_valid = 1'b1;
    do begin
      run_cycle();
    end while (!expected_ready);
    stim_valid = 1'b0;
  endtask

  // HIT SOURCE
  // Hits crowd onto a few mask words half of the time, so lookups and mask writes collide.
  function automatic port_hit_t random_hit();
    port_hit_t hit;
    hit.col = ColW'($urandom_range(0, RegionCols - 1));
    hit.row = RowW'($urandom_range(0, NumRows - 1));
    if ($urandom_range(0, 1) == 0) begin
      hit.col = ColW'($urandom_range(0, 2));
      hit.row[7:5] = 3'($urandom_range(0, 1));
    end
    hit.bin_gray = BinW'($urandom());
    hit.tot = TotW'($urandom());
    return hit;
  endfunction

  // The source keeps an offered hit until it is taken, except when told to change it.
  task automatic offer_hits(int unsigned valid_percent, int unsigned change_percent);
    if (stim_valid && expected_ready && rst_ni) begin
      stim_valid = 1'b0;
    end
    if (!stim_valid) begin
      stim_valid = ($urandom_range(1, 100) <= valid_percent);
      stim_hit   = random_hit();
    end else if ($urandom_range(1, 100) <= change_percent) begin
      stim_hit = random_hit();
    end
  endtask

  // A mask write aimed at the word of a lookup that is about to be issued or is issued now.
  task automatic random_mask_write(int unsigned write_percent);
    port_hit_t target;
    if ($urandom_range(1, 100) > write_percent) begin
      return;
    end
    stim_write = 1'b1;
    stim_write_addr = MaskAddrW'($urandom());
    stim_write_data = $urandom() & $urandom();
    if (lookup_due.exists(cycle) && $urandom_range(0, 1) == 0) begin
      target = lookup_due[cycle];
      stim_write_addr = word_address(target);
      stim_write_data = mask_mem[stim_write_addr] ^ (32'd1 << target.row[4:0]);
    end else if (stim_valid && ready_next() && $urandom_range(0, 1) == 0) begin
      target = stim_hit;
      stim_write_addr = word_address(target);
      stim_write_data = mask_mem[stim_write_addr] ^ (32'd1 << target.row[4:0]);
    end
  endtask

  // DIRECTED PHASES
  task automatic power_on();
    stim_rst_n = 1'b0;
    stim_sync = 1'b0;
    stim_init_done = 1'b0;
    stim_late_limit = 7'd30;
    stim_valid = 1'b1;
    stim_hit = random_hit();
    stim_write = 1'b0;
    run_cycles(5);

    // ports stay closed while the mask initializes, with a hit offered from the first cycle
    stim_rst_n = 1'b1;
    run_cycles(40);
    stim_init_done = 1'b1;

    // steady offers: one transfer every two cycles, quarantine of 30 bins then live
    for (int i = 0; i < 300 * BinCycles; i++) begin
      stim_valid = 1'b1;
      if (expected_ready) begin
        stim_hit = random_hit();
      end
      run_cycle();
    end
  endtask

  task automatic sync_pulse(int unsigned width, int unsigned gap);
    stim_sync = 1'b1;
    run_cycles(width);
    stim_sync = 1'b0;
    run_cycles(gap);
  endtask

  task automatic directed_syncs();
    stim_valid = 1'b0;
    sync_pulse(1, 13);
    sync_pulse(2, 37);
    sync_pulse(5, 3);
    sync_pulse(1, 1);
    sync_pulse(1, 1);
    sync_pulse(100, 20);
    for (int i = 0; i < 16; i++) begin
      stim_late_limit = LateLimitW'($urandom_range(25, 100));
      sync_pulse($urandom_range(1, 4), $urandom_range(1, 60));
    end

    // the limit seen at the sync holds even if the register changes later
    stim_late_limit = 7'd25;
    sync_pulse(1, 5);
    stim_late_limit = 7'd100;
    run_cycles(40 * BinCycles);
  endtask

  // A hit stamped at old bin 30 and delivered 36 bins later, at new bin 35 after a sync at old bin
  // 31, reads as age 5. With a late limit of 25 it must still fall in the quarantine, which lasts
  // for the delivery limit, and the live window opens at bin 50 of the new count.
  task automatic old_stamp_after_sync();
    port_hit_t   hit;
    int unsigned syncs_before;
    stim_valid = 1'b0;
    stim_late_limit = 7'd25;
    while (tb.bin != 8'd30) begin
      run_cycle();
    end
    hit = '{col: 5'd3, row: 8'd200, bin_gray: model_gray(8'd30), tot: 6'd9};
    while (tb.bin != 8'd31) begin
      run_cycle();
    end
    syncs_before = syncs;
    sync_pulse(2, 2);
    while (syncs == syncs_before) begin
      run_cycle();
    end
    while (tb.bin != 8'd35) begin
      run_cycle();
    end
    offer_until_taken(hit);
    while (!append.valid) begin
      run_cycle();
    end
    expect_value("append_o.bin of the old stamp", longint'(append.bin), 30);
    expect_value("live window at new bin 35", longint'(tb.live_any), 0);
    while (tb.bin != 8'd49) begin
      run_cycle();
    end
    expect_value("live window at new bin 49", longint'(tb.live_any), 0);
    while (tb.bin != 8'd50) begin
      run_cycle();
    end
    expect_value("live window at new bin 50", longint'(tb.live_any), 1);
    expect_value("oldest live age at new bin 50", longint'(tb.live_max), 0);
    old_stamp_checks++;
  endtask

  task automatic directed_masks();
    port_hit_t hit;
    for (int word = 0; word < MaskWords; word++) begin
      stim_write = 1'b1;
      stim_write_addr = MaskAddrW'(word);
      stim_write_data = '0;
      run_cycle();
    end

    // one masked pixel, hit alone and next to its unmasked neighbours
    hit = '{col: 5'd7, row: 8'd77, bin_gray: 8'h5A, tot: 6'd33};
    stim_write = 1'b1;
    stim_write_addr = word_address(hit);
    stim_write_data = 32'd1 << hit.row[4:0];
    run_cycle();
    for (int i = 0; i < 6; i++) begin
      offer_until_taken('{col: hit.col, row: hit.row + RowW'(i % 3) - 1'b1,
                        bin_gray: BinW'($urandom()), tot: TotW'(i)});
      run_cycles(i);
    end
    run_cycles(8);

    // a write in the transfer cycle is seen, a write in the lookup cycle is not
    stim_hit   = hit;
    stim_valid = 1'b1;
    while (!ready_next()) begin
      run_cycle();
    end
    stim_write = 1'b1;
    stim_write_addr = word_address(hit);
    stim_write_data = '0;
    run_cycle();
    stim_valid = 1'b0;
    stim_write = 1'b1;
    stim_write_addr = word_address(hit);
    stim_write_data = 32'd1 << hit.row[4:0];
    run_cycles(8);
  endtask

  task automatic drop_init_done();
    stim_valid = 1'b1;
    run_cycles(3);
    stim_init_done  = 1'b0;
    stim_late_limit = 7'd40;
    run_cycles(20);
    stim_init_done  = 1'b1;
    stim_late_limit = 7'd90;
    for (int i = 0; i < 60 * BinCycles; i++) begin
      offer_hits(80, 10);
      run_cycle();
    end
  endtask

  // RANDOM PHASE
  task automatic random_traffic(int unsigned cycles);
    int unsigned valid_percent;
    int unsigned reset_left;
    int unsigned closed_left;
    int unsigned sync_left;
    valid_percent = 70;
    reset_left = 0;
    closed_left = 0;
    sync_left = 0;
    for (int unsigned i = 0; i < cycles; i++) begin
      if ($urandom_range(0, 999) == 0) begin
        valid_percent = $urandom_range(5, 100);
      end

      // Resets land in traffic, and the source offers a hit in the first cycle after each one.
      if (reset_left == 0 && $urandom_range(0, 2999) == 0) begin
        reset_left = $urandom_range(1, 6);
      end
      if (reset_left != 0) begin
        stim_rst_n = 1'b0;
        stim_init_done = 1'b0;
        stim_sync = 1'($urandom_range(0, 1));
        reset_left--;
        if (reset_left == 0) begin
          closed_left = $urandom_range(0, 30);
          stim_valid  = 1'b1;
          sync_left   = stim_sync ? $urandom_range(1, 3) : 0;
        end
      end else begin
        stim_rst_n = 1'b1;
        if (closed_left == 0 && $urandom_range(0, 1499) == 0) begin
          closed_left = $urandom_range(1, 5);
        end
        if (closed_left != 0) begin
          closed_left--;
          stim_init_done = 1'b0;
        end else begin
          stim_init_done = 1'b1;
        end
      end

      // sync pulses and limit changes
      if (reset_left == 0) begin
        if (sync_left != 0) begin
          sync_left--;
          stim_sync = (sync_left != 0);
        end else if ($urandom_range(0, 2499) == 0) begin
          sync_left = $urandom_range(2, 12);
          stim_sync = 1'b1;
        end else begin
          stim_sync = 1'b0;
        end
      end
      if ($urandom_range(0, 1999) == 0) begin
        stim_late_limit = LateLimitW'($urandom_range(25, 100));
      end

      if (stim_rst_n && (stim_valid == 1'b0 || in_reset == 1'b0)) begin
        offer_hits(valid_percent, 15);
      end
      random_mask_write(20);
      run_cycle();
    end
  endtask

  // MAIN
  initial begin
    void'($urandom(Seed));
    cycle = 0;
    in_reset = 1'b1;
    transfers = 0;
    appends = 0;
    drops = 0;
    syncs = 0;
    resets = 0;
    resets_in_traffic = 0;
    first_cycle_offers = 0;
    closed_offers = 0;
    write_seen_races = 0;
    write_hidden_races = 0;
    live_rises = 0;
    live_saturated = 0;
    gray_wraps = 0;
    word_ticks = 0;
    init_drops = 0;
    last_bin = '0;
    last_gray = '0;
    last_live_any = 1'b0;
    last_init_done = 1'b0;
    ready_init_drops = 0;
    old_stamp_checks = 0;
    stim_write_addr = '0;
    stim_write_data = '0;
    for (int word = 0; word < MaskWords; word++) begin
      mask_mem[word] = '0;
    end
    model_reset(0);

    power_on();
    directed_syncs();
    old_stamp_after_sync();
    directed_masks();
    drop_init_done();
    random_traffic(250_000);

    // every case above must have happened, or the run proves nothing
    $display("transfers %0d, appends %0d, masked drops %0d, syncs %0d", transfers, appends, drops,
             syncs);
    $display("resets %0d (%0d in traffic, %0d with a first-cycle offer)", resets,
             resets_in_traffic, first_cycle_offers);
    $display("init_done drops %0d (%0d with ready high), offers while closed %0d", init_drops,
             ready_init_drops, closed_offers);
    $display("mask writes seen %0d, hidden %0d", write_seen_races, write_hidden_races);
    $display("live rises %0d, cycles at the horizon %0d, Gray wraps %0d, word ticks %0d",
             live_rises, live_saturated, gray_wraps, word_ticks);
    if (transfers < 20_000 || appends < 10_000 || drops < 1_000 || syncs < 40 || resets < 40
        || resets_in_traffic < 20 || first_cycle_offers < 20 || closed_offers < 100
        || ready_init_drops < 20 || write_seen_races < 100 || write_hidden_races < 100
        || live_rises < 1 || live_saturated < 1000 || gray_wraps < 5 || word_ticks < 1000
        || old_stamp_checks != 1) begin
      $fatal(1, "coverage short of a directed minimum");
    end
    $display("PASS tb_cap: %0d cycles, every output matched the model", cycle);
    $finish;
  end

endmodule
