module tb_mask;
  import plt_pkg::*;

  localparam int unsigned Seed = 32'h0A5C_0DE5;
  localparam longint WatchdogCycles = 40_000_000;

  // Upset repair limit, 8 us at 400 MHz
  localparam longint RepairLimit = 3200;

  // Reload of a leaking column, well under one sweep pass
  localparam longint LeakRepairLimit = 150;

  // Noise census run. The rates are fixed at 100 kHz for noisy and 1 Hz for quiet pixels
  // with 20 ns bins. A dwell of 2,500 bins (50 us) gives a noisy pixel 5 hits on average,
  // and a threshold of 1 masks a pixel with 2 or more hits.
  localparam int unsigned CensusDwell = 2500;
  localparam int unsigned CensusThreshold = 1;
  localparam int unsigned CensusSweeps = 3;

  // The census visits only the first 64 columns here, to keep the run near 30 s. Every pixel
  // still makes hits, and only noisy pixels of visited columns count towards the target.
  // make target3-full sets 256.
  parameter int unsigned CensusSweepColumns = 64;
  localparam real NoisyRateHz = 100.0e3;
  localparam real QuietRateHz = 1.0;
  localparam real BinSeconds = 20.0e-9;
  localparam int unsigned NoisyPixels = 655;  // 1% of 65,536

  // DUT SIGNALS
  logic clk;
  logic rst_n;
  timebase_t tb;
  cfg_t cfg;
  mask_lookup_t [NumRegions-1:0] lookup;
  logic [NumRegions-1:0][MaskDataW-1:0] lookup_word;
  col_request_t [NumRegions-1:0] reload;
  census_tap_t [NumRegions-1:0] tap;
  logic [NumSlots-1:0] coverage;
  logic init_done;
  logic [NumRegions-1:0][ColW-1:0] cfg_col;
  logic [NumRegions-1:0] cfg_capture;
  logic [NumRegions-1:0] cfg_shift;
  logic [NumRegions-1:0] cfg_update;
  logic [NumRegions-1:0][ChainW-1:0] cfg_data_out;
  logic [NumRegions-1:0][ChainW-1:0] cfg_data_in;
  mask_host_req_t host_req;
  logic host_ack;
  logic [MaskDataW-1:0] host_rdata;
  census_log_t census_log;
  logic census_log_pop;
  logic [GlobalColW-1:0] census_col;
  logic census_log_overflow;
  logic ecc_double;
  logic [RegionW+MaskAddrW-1:0] ecc_double_addr;
  logic [NumRegions-1:0] col_reload;
  logic [NumRegions-1:0] latch_mismatch;
  logic [NumRegions-1:0] ecc_corrected;
  logic [NumRegions-1:0] ecc_uncorrectable;
  logic census_mask;
  logic [CensusDropW-1:0] census_drops;

  plt_mask #(
      .CensusColumns(CensusSweepColumns)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .tb_i                 (tb),
      .cfg_i                (cfg),
      .lookup_i             (lookup),
      .lookup_word_o        (lookup_word),
      .reload_i             (reload),
      .tap_i                (tap),
      .coverage_i           (coverage),
      .init_done_o          (init_done),
      .cfg_col_o            (cfg_col),
      .cfg_capture_o        (cfg_capture),
      .cfg_shift_o          (cfg_shift),
      .cfg_update_o         (cfg_update),
      .cfg_data_o           (cfg_data_out),
      .cfg_data_i           (cfg_data_in),
      .host_req_i           (host_req),
      .host_ack_o           (host_ack),
      .host_rdata_o         (host_rdata),
      .census_log_o         (census_log),
      .census_log_pop_i     (census_log_pop),
      .census_col_o         (census_col),
      .census_log_overflow_o(census_log_overflow),
      .ecc_double_o         (ecc_double),
      .ecc_double_addr_o    (ecc_double_addr),
      .col_reload_o         (col_reload),
      .latch_mismatch_o     (latch_mismatch),
      .ecc_corrected_o      (ecc_corrected),
      .ecc_uncorrectable_o  (ecc_uncorrectable),
      .census_mask_o        (census_mask),
      .census_drops_o       (census_drops)
  );

  // CLOCK, TIME BASE AND WATCHDOG
  longint cycle;
  bit quarantine;  // no bin is live, as after a sync

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
  end

  always_comb begin
    tb.bin = cycle[3+:BinW];
    tb.tick = (cycle[2:0] == 3'd0);
    tb.word_tick = (cycle % longint'(WordCycles)) == 0;
    tb.sync = 1'b0;
    tb.live_any = !quarantine;
    tb.live_max = quarantine ? 8'd0 : 8'd127;
  end

  // GOLDEN MASK MODEL
  logic [MaskDataW-1:0] golden[NumRegions][NumCols];
  bit double_pending[NumRegions][NumCols];  // a double error was injected and not yet rewritten
  bit unchecked_col[NumRegions][RegionCols];  // columns rewritten while lookups run

  function automatic bit golden_bit(int region, int col, int row);
    return golden[region][col*8+row/32][row%32];
  endfunction

  function automatic logic [MaskDataW-1:0] expected_lookup(int region, int addr);
    return double_pending[region][addr] ? '1 : golden[region][addr];
  endfunction

  // Hsiao check bits, written out here apart from the RTL
  localparam logic [MaskCheckW-1:0] Column[MaskDataW] = '{
      7'h07,
      7'h0B,
      7'h0D,
      7'h0E,
      7'h13,
      7'h15,
      7'h16,
      7'h19,
      7'h1A,
      7'h1C,
      7'h23,
      7'h25,
      7'h26,
      7'h29,
      7'h2A,
      7'h2C,
      7'h31,
      7'h32,
      7'h34,
      7'h38,
      7'h43,
      7'h45,
      7'h46,
      7'h49,
      7'h4A,
      7'h4C,
      7'h51,
      7'h52,
      7'h54,
      7'h58,
      7'h61,
      7'h62
  };

  function automatic logic [MaskCodeW-1:0] model_code(logic [MaskDataW-1:0] data);
    logic [MaskCheckW-1:0] check;
    check = '0;
    for (int i = 0; i < MaskDataW; i++) begin
      if (data[i]) check ^= Column[i];
    end
    return {check, data};
  endfunction

  // BANK BACKDOOR
  // Only used to plant ECC errors and to read the stored code word.
  task automatic ram_flip(int region, int addr, logic [MaskCodeW-1:0] flips);
    case (region)
      0: dut.g_region[0].u_bank.u_ram.mem_q[addr] ^= flips;
      1: dut.g_region[1].u_bank.u_ram.mem_q[addr] ^= flips;
      2: dut.g_region[2].u_bank.u_ram.mem_q[addr] ^= flips;
      3: dut.g_region[3].u_bank.u_ram.mem_q[addr] ^= flips;
      4: dut.g_region[4].u_bank.u_ram.mem_q[addr] ^= flips;
      5: dut.g_region[5].u_bank.u_ram.mem_q[addr] ^= flips;
      6: dut.g_region[6].u_bank.u_ram.mem_q[addr] ^= flips;
      default: dut.g_region[7].u_bank.u_ram.mem_q[addr] ^= flips;
    endcase
  endtask

  function automatic logic [MaskCodeW-1:0] ram_peek(int region, int addr);
    case (region)
      0: return dut.g_region[0].u_bank.u_ram.mem_q[addr];
      1: return dut.g_region[1].u_bank.u_ram.mem_q[addr];
      2: return dut.g_region[2].u_bank.u_ram.mem_q[addr];
      3: return dut.g_region[3].u_bank.u_ram.mem_q[addr];
      4: return dut.g_region[4].u_bank.u_ram.mem_q[addr];
      5: return dut.g_region[5].u_bank.u_ram.mem_q[addr];
      6: return dut.g_region[6].u_bank.u_ram.mem_q[addr];
      default: return dut.g_region[7].u_bank.u_ram.mem_q[addr];
    endcase
  endfunction

  // MATRIX CHAIN MODEL
  logic [NumRows-1:0] latch[NumRegions][RegionCols];
  logic [NumRows-1:0] shadow[NumRegions];
  int unsigned shifts[NumRegions];
  bit captured[NumRegions];
  logic [ColW-1:0] captured_col[NumRegions];

  typedef struct {
    int region;
    int col;
    int row;
  } pixel_t;

  pixel_t upset_queue[$];

  for (genvar r = 0; r < NumRegions; r++) begin : g_chain
    assign cfg_data_in[r] = shadow[r][ChainW-1:0];
  end

  // Chain commands act on the rising edge and upsets land on the falling edge.
  always @(posedge clk or negedge clk) begin
    while (!clk && upset_queue.size() > 0) begin
      pixel_t p;
      p = upset_queue.pop_front();
      latch[p.region][p.col][p.row] <= !latch[p.region][p.col][p.row];
    end

    for (int r = 0; r < NumRegions && clk; r++) begin
      if (!rst_n) begin
        captured[r] = 1'b0;
        continue;
      end

      if (int'(cfg_capture[r]) + int'(cfg_shift[r]) + int'(cfg_update[r]) > 1) begin
        $fatal(1, "chain %0d: two commands in one cycle", r);
      end

      if (cfg_capture[r]) begin
        if (captured[r] && shifts[r] != NumRows / ChainW) begin
          $fatal(1, "chain %0d: capture after %0d shifts", r, shifts[r]);
        end
        shadow[r] <= latch[r][cfg_col[r]];
        captured[r] = 1'b1;
        captured_col[r] = cfg_col[r];
        shifts[r] = 0;
      end

      if (cfg_shift[r]) begin
        if (!captured[r] || cfg_col[r] != captured_col[r] || shifts[r] >= NumRows / ChainW) begin
          $fatal(1, "chain %0d: stray shift", r);
        end
        shadow[r] <= {cfg_data_out[r], shadow[r][NumRows-1:ChainW]};
        shifts[r]++;
      end

      if (cfg_update[r]) begin
        if (!captured[r] || cfg_col[r] != captured_col[r] || shifts[r] != NumRows / ChainW) begin
          $fatal(1, "chain %0d: update of column %0d after %0d shifts", r, cfg_col[r], shifts[r]);
        end
        latch[r][cfg_col[r]] <= shadow[r];
        captured[r] = 1'b0;
      end

      if (captured[r] && cfg_col[r] != captured_col[r]) begin
        $fatal(1, "chain %0d: column changed before the update", r);
      end
    end
  end

  // Every chain output must be low in reset and after it, until the first capture of the region.
  bit chain_fresh[NumRegions];
  int unsigned chain_reset_checks = 0;

  // Sampled 1 ns after the falling edge, where the testbench changes the reset. The first falling
  // edge is the clock's start at time 0, before the reset has acted.
  always @(negedge clk) begin
    #1;
    for (int r = 0; r < NumRegions && cycle > 0; r++) begin
      if (!rst_n) chain_fresh[r] = 1'b1;
      if (chain_fresh[r] && rst_n && cfg_capture[r]) begin
        chain_fresh[r] = 1'b0;
      end else if (chain_fresh[r]) begin
        if (cfg_col[r] !== '0 || cfg_capture[r] !== 1'b0 || cfg_shift[r] !== 1'b0
            || cfg_update[r] !== 1'b0 || cfg_data_out[r] !== '0) begin
          $fatal(1, "chain %0d: outputs col %h capture %b shift %b update %b data %h %s", r,
                 cfg_col[r], cfg_capture[r], cfg_shift[r], cfg_update[r], cfg_data_out[r],
                 rst_n ? "before the first capture" : "in reset");
        end
        chain_reset_checks++;
      end
    end
  end

  function automatic bit latches_match_golden(int region, int col);
    for (int row = 0; row < NumRows; row++) begin
      if (latch[region][col][row] !== golden_bit(region, col, row)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // EVENT COUNTERS
  int unsigned reload_count[NumRegions];
  int unsigned mismatch_count[NumRegions];
  int unsigned corrected_count;
  int unsigned uncorrectable_count;
  int unsigned double_count;
  logic [RegionW+MaskAddrW-1:0] double_addr_seen;
  int unsigned census_mask_count;

  always @(posedge clk) begin
    for (int r = 0; r < NumRegions; r++) begin
      reload_count[r] += int'(col_reload[r]);
      mismatch_count[r] += int'(latch_mismatch[r]);
      corrected_count += int'(ecc_corrected[r]);
      uncorrectable_count += int'(ecc_uncorrectable[r]);
    end
    if (ecc_double) begin
      double_count++;
      double_addr_seen = ecc_double_addr;
    end
    census_mask_count += int'(census_mask);
  end

  task automatic clear_counts();
    for (int r = 0; r < NumRegions; r++) begin
      reload_count[r]   = 0;
      mismatch_count[r] = 0;
    end
    corrected_count = 0;
    uncorrectable_count = 0;
    double_count = 0;
    census_mask_count = 0;
  endtask

  function automatic int unsigned total(int unsigned counts[NumRegions]);
    int unsigned sum;
    sum = 0;
    for (int r = 0; r < NumRegions; r++) sum += counts[r];
    return sum;
  endfunction

  // CAPTURE MODEL
  // Stands in for plt_cap: at most one lookup every other cycle per region, the word is taken
  // exactly two cycles after the request, then a hit is dropped with a reload or tapped.
  typedef struct {
    int col;
    int row;
    int bin;
    bit hit;  // a pixel hit rather than a plain lookup
  } probe_t;

  probe_t probe_queue[NumRegions][$];
  probe_t pipe[NumRegions][3];  // lookups valid in this cycle, one and two cycles ago
  bit pipe_valid[NumRegions][3];
  logic [MaskDataW-1:0] last_result[NumRegions];
  int unsigned lookups_checked;
  int unsigned leaks_seen;

  // Requests from the tests, set between clock edges and driven for one cycle.
  col_request_t forced_reload[NumRegions];
  census_tap_t forced_tap[NumRegions];

  always @(posedge clk) begin
    for (int r = 0; r < NumRegions; r++) begin
      col_request_t next_reload;
      census_tap_t  next_tap;
      mask_lookup_t next_lookup;

      next_reload = forced_reload[r];
      next_tap = forced_tap[r];
      next_lookup = '0;
      forced_reload[r] = '0;
      forced_tap[r] = '0;

      if (!rst_n) begin
        for (int s = 0; s < 3; s++) pipe_valid[r][s] = 1'b0;
        last_result[r] = '0;
      end else begin
        // The word must not change one cycle after a request.
        if (pipe_valid[r][1] && lookup_word[r] !== last_result[r]) begin
          $fatal(1, "region %0d: lookup word changed one cycle after the request", r);
        end

        // The word shows exactly two cycles after the request.
        if (pipe_valid[r][2]) begin
          probe_t p;
          int addr;
          p = pipe[r][2];
          addr = p.col * 8 + p.row / 32;
          if (!unchecked_col[r][p.col]) begin
            if (lookup_word[r] !== expected_lookup(r, addr)) begin
              $fatal(1, "region %0d word %0d: lookup gave %h, expected %h", r, addr,
                     lookup_word[r], expected_lookup(r, addr));
            end
            lookups_checked++;
          end
          last_result[r] = lookup_word[r];
          if (p.hit) begin
            if (lookup_word[r][p.row%32]) begin
              next_reload = '{valid: 1'b1, col: ColW'(p.col)};
              leaks_seen++;
            end else begin
              next_tap = '{
                  valid: 1'b1,
                  col: ColW'(p.col),
                  row: RowW'(p.row),
                  bin: BinW'(p.bin)
              };
            end
          end
        end

        pipe[r][2] = pipe[r][1];
        pipe_valid[r][2] = pipe_valid[r][1];
        pipe[r][1] = pipe[r][0];
        pipe_valid[r][1] = pipe_valid[r][0];
        pipe_valid[r][0] = 1'b0;
        if (!pipe_valid[r][1] && probe_queue[r].size() > 0 && init_done) begin
          pipe[r][0] = probe_queue[r].pop_front();
          pipe_valid[r][0] = 1'b1;
          next_lookup = '{
              valid: 1'b1,
              addr: MaskAddrW'(pipe[r][0].col * 8 + pipe[r][0].row / 32)
          };
        end
      end

      reload[r] <= next_reload;
      tap[r] <= next_tap;
      lookup[r] <= next_lookup;
    end
  end

  // Keep every region's lookup port at its full rate with random words.
  bit lookup_load;

  always @(posedge clk) begin
    if (lookup_load) begin
      for (int r = 0; r < NumRegions; r++) begin
        if (probe_queue[r].size() < 2) begin
          probe_queue[r].push_back('{col: $urandom_range(RegionCols - 1),
                                   row: $urandom_range(NumRows - 1), bin: 0, hit: 1'b0});
        end
      end
    end
  end

  function automatic bit lookups_idle();
    for (int r = 0; r < NumRegions; r++) begin
      if (probe_queue[r].size() > 0 || pipe_valid[r][0] || pipe_valid[r][1] || pipe_valid[r][2]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Test sequencing only: no reload pending or running.
  logic [NumRegions-1:0] sweep_idle;

  for (genvar r = 0; r < NumRegions; r++) begin : g_idle
    assign sweep_idle[r] = (dut.g_region[r].u_sweep.pending_q == '0)
        && !dut.g_region[r].u_sweep.issuing_q && (dut.g_region[r].u_sweep.chain_q == 2'd0);
  end

  task automatic wait_reloads_done();
    longint start;
    start = cycle;
    do begin
      @(posedge clk);
      if (cycle - start > 20000) $fatal(1, "reloads never finished");
    end while (sweep_idle != '1);
  endtask

  // UPSET REPAIR MONITOR
  typedef struct {
    pixel_t pixel;
    longint start;
  } upset_record_t;

  upset_record_t open_upsets[$];
  int unsigned repairs;
  longint worst_repair;

  always @(posedge clk) begin
    for (int i = open_upsets.size() - 1; i >= 0; i--) begin
      pixel_t p;
      p = open_upsets[i].pixel;
      if (latch[p.region][p.col][p.row] === golden_bit(p.region, p.col, p.row)) begin
        if (cycle - open_upsets[i].start > worst_repair) begin
          worst_repair = cycle - open_upsets[i].start;
        end
        repairs++;
        open_upsets.delete(i);
      end
    end
  end

  task automatic inject_upset(pixel_t p);
    @(negedge clk);
    upset_queue.push_back(p);
    open_upsets.push_back('{pixel: p, start: cycle});
  endtask

  // HOST ACCESS
  task automatic host_access(int region, int addr, bit write, logic [MaskDataW-1:0] wdata,
                             output logic [MaskDataW-1:0] rdata);
    int unsigned waited;
    @(negedge clk);
    host_req = '{
        valid: 1'b1,
        write: write,
        region: RegionW'(region),
        addr: MaskAddrW'(addr),
        wdata: wdata
    };
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 200) $fatal(1, "host access to %0d/%0d not acknowledged", region, addr);
    end while (!host_ack);
    rdata = host_rdata;
    if (write) begin
      golden[region][addr] = wdata;
      double_pending[region][addr] = 1'b0;
    end
    @(negedge clk);
    host_req = '0;
  endtask

  task automatic host_write(int region, int addr, logic [MaskDataW-1:0] data);
    logic [MaskDataW-1:0] ignored;
    host_access(region, addr, 1'b1, data, ignored);
  endtask

  task automatic host_read(int region, int addr, output logic [MaskDataW-1:0] data);
    host_access(region, addr, 1'b0, '0, data);
  endtask

  // COMMON STEPS
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    host_req = '0;
    coverage = '0;
    census_log_pop = 1'b0;
    wait_cycles(4);
    for (int r = 0; r < NumRegions; r++) begin
      for (int a = 0; a < NumCols; a++) begin
        golden[r][a] = '0;
        double_pending[r][a] = 1'b0;
      end
      for (int c = 0; c < RegionCols; c++) unchecked_col[r][c] = 1'b0;
      probe_queue[r].delete();
      shifts[r]   = 0;
      captured[r] = 1'b0;
    end
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    longint start;
    start = cycle;
    while (!init_done) begin
      @(posedge clk);
      if (cycle - start > 1000) $fatal(1, "init_done never rose");
    end
  endtask

  // Wait until every latch matches the golden mask, or fail after the limit.
  task automatic wait_latches_settle(longint limit, string what);
    longint start;
    bit settled;
    start = cycle;
    do begin
      wait_cycles(64);
      settled = 1'b1;
      for (int r = 0; r < NumRegions && settled; r++) begin
        for (int c = 0; c < RegionCols && settled; c++) begin
          if (!unchecked_col[r][c] && !latches_match_golden(r, c)) settled = 1'b0;
        end
      end
      if (!settled && cycle - start > limit) begin
        $fatal(1, "%s: latches differ from the golden mask after %0d cycles", what, limit);
      end
    end while (!settled);
  endtask

  function automatic pixel_t random_pixel();
    return
    '{
        region: $urandom_range(NumRegions - 1),
        col: $urandom_range(RegionCols - 1),
        row: $urandom_range(NumRows - 1)
    }
    ;
  endfunction

  // TEST: INITIALIZATION
  // Random RAM and latches at power-up. After reset the banks must read as all unmasked
  // with valid check bits, and the first pass must clear every latch.
  task automatic test_init();
    longint start;
    longint ready;
    reset_dut();
    start = cycle;
    clear_counts();
    while (!init_done) begin
      if (|cfg_capture || |cfg_shift || |cfg_update || host_ack) begin
        $fatal(1, "init: chain or host active before init_done");
      end
      @(posedge clk);
      if (cycle - start > 1000) $fatal(1, "init: init_done never rose");
    end
    ready = cycle - start;
    if (ready < longint'(NumCols)) $fatal(1, "init: init_done after %0d cycles, too early", ready);

    for (int r = 0; r < NumRegions; r++) begin
      for (int a = 0; a < NumCols; a++) begin
        if (ram_peek(r, a) !== model_code('0)) begin
          $fatal(1, "init: word %0d/%0d holds %h", r, a, ram_peek(r, a));
        end
        probe_queue[r].push_back('{col: a / 8, row: (a % 8) * 32, bin: 0, hit: 1'b0});
      end
    end
    while (!lookups_idle()) @(posedge clk);

    wait_latches_settle(3000, "init");
    if (total(mismatch_count) != NumRegions * RegionCols) begin
      $fatal(1, "init: %0d latch mismatches in the first pass, expected %0d", total(mismatch_count
             ), NumRegions * RegionCols);
    end
    clear_counts();
    wait_cycles(1200);
    if (total(mismatch_count) != 0 || corrected_count != 0 || uncorrectable_count != 0) begin
      $fatal(1, "init: %0d mismatches and %0d ECC errors on a clean second pass", total(
             mismatch_count), corrected_count + uncorrectable_count);
    end
    $display(
        "init: init_done after %0d cycles, %0d lookups unmasked, first pass cleared all latches",
        ready, lookups_checked);
  endtask

  // TEST: LOOKUPS, HOST READS AND SINGLE ERRORS
  task automatic test_lookup_ecc();
    logic [MaskDataW-1:0] data;
    int unsigned flipped;
    int unsigned lookups_before;

    @(negedge clk);
    cfg.sweep_enable = 1'b0;
    wait_cycles(100);

    for (int r = 0; r < NumRegions; r++) begin
      for (int a = 0; a < NumCols; a++) begin
        host_write(r, a, ($urandom_range(3) == 0) ? $urandom : '0);
      end
    end

    // one single-bit error in about a third of the words, data and check bits alike
    wait_reloads_done();
    clear_counts();
    flipped = 0;
    for (int r = 0; r < NumRegions; r++) begin
      for (int a = 0; a < NumCols; a++) begin
        if ($urandom_range(2) == 0) begin
          @(negedge clk);
          ram_flip(r, a, MaskCodeW'(1) << $urandom_range(MaskCodeW - 1));
          flipped++;
        end
      end
    end

    lookups_before = lookups_checked;
    for (int n = 0; n < 4; n++) begin
      for (int r = 0; r < NumRegions; r++) begin
        for (int a = 0; a < NumCols; a++) begin
          probe_queue[r].push_back('{col: a / 8,
                                   row: $urandom_range(NumRows - 1) % 32 + (a % 8) * 32, bin: 0,
                                   hit: 1'b0});
        end
      end
    end
    while (!lookups_idle()) @(posedge clk);
    if (corrected_count != 0) $fatal(1, "lookup: a lookup reported a corrected error");

    // host reads return the corrected word and scrub it
    for (int r = 0; r < NumRegions; r++) begin
      for (int a = 0; a < NumCols; a++) begin
        host_read(r, a, data);
        if (data !== golden[r][a]) begin
          $fatal(1, "lookup: host read %0d/%0d gave %h, expected %h", r, a, data, golden[r][a]);
        end
        if (ram_peek(r, a) !== model_code(golden[r][a])) begin
          $fatal(1, "lookup: word %0d/%0d not scrubbed by the read", r, a);
        end
      end
    end
    if (corrected_count != flipped || uncorrectable_count != 0) begin
      $fatal(1, "lookup: %0d corrected and %0d uncorrectable, expected %0d and 0", corrected_count,
             uncorrectable_count, flipped);
    end
    $display("lookup: %0d lookups with exact latency, %0d single errors corrected",
             lookups_checked - lookups_before, flipped);

    // scrub by the sweep, one error in each of 64 words
    clear_counts();
    flipped = 0;
    for (int r = 0; r < NumRegions; r++) begin
      for (int a = $urandom_range(31); a < NumCols; a += 32) begin
        @(negedge clk);
        ram_flip(r, a, MaskCodeW'(1) << $urandom_range(MaskCodeW - 1));
        flipped++;
      end
    end
    @(negedge clk);
    cfg.sweep_enable = 1'b1;
    wait_cycles(2500);
    for (int r = 0; r < NumRegions; r++) begin
      for (int a = 0; a < NumCols; a++) begin
        if (ram_peek(r, a) !== model_code(golden[r][a])) begin
          $fatal(1, "scrub: word %0d/%0d still holds an error", r, a);
        end
      end
    end
    if (corrected_count != flipped) begin
      $fatal(1, "scrub: %0d corrections for %0d planted errors", corrected_count, flipped);
    end
    wait_latches_settle(3000, "lookup");
    $display("scrub: every planted error removed by the sweep (%0d corrections)", corrected_count);
  endtask

  // TEST: DOUBLE ERRORS
  task automatic test_double();
    logic [MaskDataW-1:0] data;
    int region;
    int addr;
    int first;
    int second;

    @(negedge clk);
    cfg.sweep_enable = 1'b0;
    wait_cycles(100);
    for (int n = 0; n < 8; n++) begin
      region = $urandom_range(NumRegions - 1);
      addr   = $urandom_range(NumCols - 1);
      first  = $urandom_range(MaskCodeW - 1);
      second = (first + 1 + $urandom_range(MaskCodeW - 2)) % MaskCodeW;
      clear_counts();
      @(negedge clk);
      ram_flip(region, addr, (MaskCodeW'(1) << first) | (MaskCodeW'(1) << second));
      double_pending[region][addr] = 1'b1;

      // a lookup sees the word as all masked
      probe_queue[region].push_back('{col: addr / 8, row: (addr % 8) * 32, bin: 0, hit: 1'b0});
      while (!lookups_idle()) @(posedge clk);

      // the host read finds it, rewrites it as all masked and reports the address
      host_read(region, addr, data);
      wait_cycles(4);
      if (data !== '1 || double_count != 1 || uncorrectable_count != 1
          || double_addr_seen !== {RegionW'(region), MaskAddrW'(addr)}) begin
        $fatal(1, "double: read %h, %0d reports at %h for %0d/%0d", data, double_count,
               double_addr_seen, region, addr);
      end
      golden[region][addr] = '1;
      double_pending[region][addr] = 1'b0;
      if (ram_peek(region, addr) !== model_code('1)) begin
        $fatal(1, "double: word %0d/%0d not rewritten as all masked", region, addr);
      end
    end

    // the sweep finds one and loads the masked word into the latches
    clear_counts();
    region = $urandom_range(NumRegions - 1);
    addr   = $urandom_range(NumCols - 1);
    @(negedge clk);
    ram_flip(region, addr, MaskCodeW'(3) << $urandom_range(MaskCodeW - 2));
    @(negedge clk);
    cfg.sweep_enable = 1'b1;
    golden[region][addr] = '1;
    wait_latches_settle(3000, "double");
    if (double_count != 1 || double_addr_seen !== {RegionW'(region), MaskAddrW'(addr)}) begin
      $fatal(1, "double: the sweep gave %0d reports", double_count);
    end
    $display("double: 9 double errors reported with their address and rewritten as masked");
  endtask

  // TEST: SCRUB RACE
  // A word with one upset bit is read by a reload while a host write to the same word is
  // requested at every offset around that read. The stale corrected word must never win.
  int race_region;
  int race_addr;
  longint race_read_cycle;  // first sweep or reload read of the word
  longint race_host_cycle;
  longint race_census_cycle;

  always @(posedge clk) begin
    if (dut.sweep_valid[race_region] && dut.sweep_ready[race_region]
        && dut.sweep_addr[race_region] == MaskAddrW'(race_addr) && race_read_cycle == 0) begin
      race_read_cycle = cycle;
    end
    if (dut.host_valid[race_region] && dut.host_ready[race_region]
        && host_req.addr == MaskAddrW'(race_addr) && race_host_cycle == 0) begin
      race_host_cycle = cycle;
    end
    if (dut.census_valid[race_region] && dut.census_ready[race_region]
        && dut.census_write_addr == MaskAddrW'(race_addr) && race_census_cycle == 0) begin
      race_census_cycle = cycle;
    end
  end

  function automatic bit close_call(longint first, longint second);
    return first != 0 && second != 0 && first - second <= 3 && second - first <= 3;
  endfunction

  task automatic test_scrub_race();
    localparam int Region = 3;
    localparam int Col = 11;
    localparam int Addr = Col * 8 + 5;
    int unsigned close_calls;
    logic [MaskDataW-1:0] data;
    logic [MaskDataW-1:0] after;

    @(negedge clk);
    cfg.sweep_enable = 1'b0;
    race_region = Region;
    race_addr = Addr;
    wait_reloads_done();
    close_calls = 0;

    for (int delay = 0; delay < 40; delay++) begin
      host_write(Region, Addr, $urandom);
      wait_reloads_done();
      clear_counts();
      after = $urandom;
      @(negedge clk);
      ram_flip(Region, Addr, MaskCodeW'(1) << $urandom_range(MaskCodeW - 1));
      forced_reload[Region] = '{valid: 1'b1, col: ColW'(Col)};
      race_read_cycle = 0;
      race_host_cycle = 0;
      wait_cycles(unsigned'(delay));
      host_write(Region, Addr, after);
      wait_reloads_done();
      if (close_call(race_read_cycle, race_host_cycle)) close_calls++;

      host_read(Region, Addr, data);
      if (data !== after || ram_peek(Region, Addr) !== model_code(after)) begin
        $fatal(1, "race: delay %0d left %h in the bank, host wrote %h", delay, data, after);
      end
      if (corrected_count != 1) begin
        $fatal(1, "race: delay %0d counted %0d corrections", delay, corrected_count);
      end
      if (!latches_match_golden(Region, Col)) begin
        $fatal(1, "race: delay %0d, latches of the column not reloaded", delay);
      end
    end
    if (close_calls < 3) $fatal(1, "race: only %0d runs met the scrub window", close_calls);
    $display(
        "race: host write at 40 delays after a scrub reload, %0d within 3 cycles of the read, newest word kept",
        close_calls);
  endtask

  // TEST: MASK LEAK
  // A masked latch flips to unmasked. The next hit of that pixel is seen as masked by the
  // lookup and must get its column reloaded at once, sweep on or off.
  task automatic test_leak();
    pixel_t p;
    longint start;
    longint worst;
    int unsigned reloads_before;
    logic [MaskDataW-1:0] word;

    worst = 0;
    for (int n = 0; n < 16; n++) begin
      @(negedge clk);
      cfg.sweep_enable = n[0];
      p = random_pixel();
      word = golden[p.region][p.col*8+p.row/32];
      word[p.row%32] = 1'b1;
      host_write(p.region, p.col * 8 + p.row / 32, word);
      wait_latches_settle(3000, "leak setup");
      if (!latch[p.region][p.col][p.row]) $fatal(1, "leak: pixel not masked by the host write");

      reloads_before = reload_count[p.region];
      upset_queue.push_back(p);
      wait_cycles(3);
      leaks_seen = 0;
      probe_queue[p.region].push_back('{col: p.col, row: p.row, bin: 0, hit: 1'b1});
      start = cycle;
      while (!latch[p.region][p.col][p.row]) begin
        @(posedge clk);
        if (cycle - start > LeakRepairLimit) begin
          $fatal(1, "leak: column %0d/%0d not reloaded within %0d cycles (sweep %0d)", p.region,
                 p.col, LeakRepairLimit, n[0]);
        end
      end
      if (cycle - start > worst) worst = cycle - start;
      if (leaks_seen != 1) $fatal(1, "leak: the hit was not seen as masked");
      wait_cycles(40);
      if (reload_count[p.region] == reloads_before) $fatal(1, "leak: no col_reload pulse");
    end
    @(negedge clk);
    cfg.sweep_enable = 1'b1;
    $display("leak: 16 leaking pixels reloaded, worst %0d cycles from the hit", worst);
  endtask

  // Put masked pixels in about a quarter of the words, then let the latches follow.
  task automatic random_golden();
    for (int r = 0; r < NumRegions; r++) begin
      for (int a = 0; a < NumCols; a++) begin
        host_write(r, a, ($urandom_range(3) == 0) ? ($urandom & $urandom) : '0);
      end
    end
    wait_latches_settle(6000, "random golden");
  endtask

  // Inject single upsets, at most one open per region, and wait for all repairs.
  task automatic upset_run(int unsigned count, bit skip_region0_col, int busy_col);
    pixel_t p;
    bit busy;
    repairs = 0;
    worst_repair = 0;
    for (int n = 0; n < count; n++) begin
      bit want_masked;
      want_masked = n[0];
      do begin
        p = random_pixel();
        busy = 1'b0;
        foreach (open_upsets[i]) if (open_upsets[i].pixel.region == p.region) busy = 1'b1;
        if (skip_region0_col && p.region == 0 && p.col == busy_col) busy = 1'b1;
        if (golden_bit(p.region, p.col, p.row) != want_masked) busy = 1'b1;
      end while (busy);
      inject_upset(p);
      wait_cycles($urandom_range(400));
    end
    while (open_upsets.size() > 0) begin
      @(posedge clk);
      foreach (open_upsets[i]) begin
        if (cycle - open_upsets[i].start > 2 * RepairLimit) begin
          $fatal(1, "upset at %0d/%0d/%0d never repaired", open_upsets[i].pixel.region,
                 open_upsets[i].pixel.col, open_upsets[i].pixel.row);
        end
      end
    end
  endtask

  // TEST: RELOAD PRESSURE
  // The host rewrites one column of region 0 without pause, so a reload of it is always
  // pending, while upsets land in other columns.
  task automatic test_reload_pressure();
    bit host_busy;
    int unsigned writes;
    int busy_col;

    busy_col = 7;
    unchecked_col[0][busy_col] = 1'b1;
    host_busy = 1'b1;
    writes = 0;
    clear_counts();
    lookup_load = 1'b1;
    fork
      while (host_busy) begin
        host_write(0, busy_col * 8 + writes % 8, $urandom & $urandom);
        writes++;
      end
      begin
        upset_run(120, 1'b1, busy_col);
        host_busy = 1'b0;
      end
    join
    lookup_load = 1'b0;
    if (worst_repair > RepairLimit) begin
      $fatal(1, "pressure: worst repair %0d cycles, limit %0d", worst_repair, RepairLimit);
    end
    if (reload_count[0] < 20) begin
      $fatal(1, "pressure: only %0d reloads of region 0", reload_count[0]);
    end
    unchecked_col[0][busy_col] = 1'b0;
    while (!lookups_idle()) @(posedge clk);
    wait_latches_settle(6000, "pressure");
    $display(
        "pressure: %0d host writes, %0d reloads of region 0, %0d upsets, worst repair %0d cycles (%0.2f us)",
        writes, reload_count[0], repairs, worst_repair, real'(worst_repair) * 2.5e-3);
  endtask

  // TEST: TARGET 4
  // Single upsets in random latches at random times, half of them masking and half unmasking,
  // with every lookup port at its full rate.
  task automatic test_target4();
    clear_counts();
    lookup_load = 1'b1;
    upset_run(400, 1'b0, 0);
    lookup_load = 1'b0;
    while (!lookups_idle()) @(posedge clk);
    if (worst_repair > RepairLimit) begin
      $fatal(1, "target 4: worst repair %0d cycles, limit %0d", worst_repair, RepairLimit);
    end
    if (total(mismatch_count) != repairs) begin
      $fatal(1, "target 4: %0d mismatch pulses for %0d upsets", total(mismatch_count), repairs);
    end
    $display(
        "target 4: %0d upsets repaired with as many mismatch pulses, worst %0d cycles (%0.2f us), limit 8 us",
        repairs, worst_repair, real'(worst_repair) * 2.5e-3);
  endtask

  // TEST: CENSUS RULES
  // Column 0 of the census with a dwell of 64 bins, threshold 3, L = 30 and W = 4.
  // The hit is stamped skew bins before the current one.
  task automatic send_tap(int global_col, int row, bit covered, int skew = 0);
    logic [BinW-1:0] bin;
    @(negedge clk);
    bin = tb.bin - BinW'(skew);
    forced_tap[global_col/RegionCols] = '{
        valid: 1'b1,
        col: ColW'(global_col % RegionCols),
        row: RowW'(row),
        bin: bin
    };
    if (covered) coverage[bin[SlotW-1:0]] = 1'b1;
    @(negedge clk);
  endtask

  // A column lasts its dwell, the wait of its last hits (under 128 bins) and the mask writes.
  task automatic wait_census_column(int global_col);
    longint start;
    longint limit;
    start = cycle;
    limit = longint'(BinCycles) * (longint'(cfg.census_dwell) + 2 * Horizon);
    while (int'(census_col) == global_col) begin
      @(posedge clk);
      if (cycle - start > limit) $fatal(1, "census: column %0d never finished", global_col);
    end
  endtask

  task automatic read_log(ref int rows[$]);
    rows.delete();
    @(negedge clk);
    while (census_log.valid) begin
      rows.push_back(int'(census_log.row));
      census_log_pop = 1'b1;
      @(negedge clk);
      census_log_pop = 1'b0;
    end
  endtask

  task automatic test_census_rules();
    logic [MaskDataW-1:0] data;
    int expected_rows[$];
    int logged[$];

    @(negedge clk);
    cfg.census_enable = 1'b0;
    cfg.census_dwell = 16'd200;
    cfg.census_threshold = 8'd3;
    cfg.latency = 7'd30;
    cfg.window = 4'd4;
    reset_dut();
    wait_init();
    wait_latches_settle(3000, "census setup");
    clear_counts();

    @(negedge clk);
    cfg.census_enable = 1'b1;
    wait_cycles(2);
    if (census_col != 0) $fatal(1, "census: starts at column %0d", census_col);

    // bins 110 old are checked at once: row 10 gets 4 hits and is masked, row 20 gets 3
    for (int i = 0; i < 4; i++) send_tap(0, 10, 1'b0, 110);
    for (int i = 0; i < 3; i++) send_tap(0, 20, 1'b0, 110);
    wait_cycles(8 * 2);
    if (census_drops != 0) $fatal(1, "census: %0d drops with an empty queue", census_drops);

    // covered bins: 6 hits of row 30 and 2 of row 40 fill the queue and are not counted, then
    // 4 more of row 40 and 3 of row 50 find it full and are dropped unchecked
    for (int i = 0; i < 6; i++) send_tap(0, 30, 1'b1);
    for (int i = 0; i < 6; i++) send_tap(0, 40, 1'b1);
    for (int i = 0; i < 3; i++) send_tap(0, 50, 1'b1);

    // once the queue has drained, bins beyond the horizon are dropped for want of a coverage bit
    wait_cycles(BinCycles * 112);
    send_tap(0, 60, 1'b0, Horizon);
    send_tap(0, 60, 1'b0, 200);

    // other columns are ignored
    for (int i = 0; i < 6; i++) send_tap(1, 60, 1'b0);
    for (int i = 0; i < 6; i++) send_tap(RegionCols, 70, 1'b0);

    wait_census_column(0);
    @(negedge clk);
    cfg.census_enable = 1'b0;
    coverage = '0;
    golden[0][10/32][10%32] = 1'b1;
    for (int r = 0; r < 2; r++) begin
      for (int a = 0; a < NumCols; a++) begin
        host_read(r, a, data);
        if (data !== golden[r][a]) begin
          $fatal(1, "census: word %0d/%0d is %h, expected %h", r, a, data, golden[r][a]);
        end
      end
    end
    if (census_mask_count != 1) $fatal(1, "census: %0d census_mask pulses", census_mask_count);
    if (census_drops != 9) $fatal(1, "census: %0d drops, expected 9", census_drops);
    if (int'(census_log.col) != 0) $fatal(1, "census: log column %0d", census_log.col);
    read_log(logged);
    expected_rows = '{10};
    if (logged != expected_rows || census_log_overflow) begin
      $fatal(1, "census: log holds %p, expected %p", logged, expected_rows);
    end
    wait_latches_settle(3000, "census");
    if (reload_count[0] == 0) $fatal(1, "census: column not reloaded");

    // threshold 0 and one hit on each of 20 pixels of column 1 overflow the 16-entry log
    @(negedge clk);
    cfg.census_threshold = 8'd0;
    cfg.census_enable = 1'b1;
    for (int i = 0; i < 20; i++) begin
      send_tap(1, 5 + 12 * i, 1'b0, 110);
      golden[0][8+(5+12*i)/32][(5+12*i)%32] = 1'b1;
    end
    wait_census_column(1);
    @(negedge clk);
    cfg.census_enable = 1'b0;
    if (!census_log_overflow || census_mask_count != 21 || census_drops != 0) begin
      $fatal(1, "census: overflow %b after %0d masks", census_log_overflow, census_mask_count);
    end
    read_log(logged);
    if (logged.size() != 16 || logged[0] != 5 || logged[15] != 5 + 12 * 15) begin
      $fatal(1, "census: overflow log holds %p", logged);
    end
    wait_latches_settle(3000, "census overflow");
    $display("census: threshold, coverage, full queue, dead bins and log overflow as specified");
  endtask

  // TEST: CENSUS RACE
  // The census masks one pixel of a word that holds an upset bit while a reload of the same
  // column scrubs that word. The reload is forced at delays around the census write.
  task automatic test_census_race();
    localparam int Row = 5 * 32 + 7;
    int global_col;
    int region;
    int col;
    int addr;
    int census_offset;
    int read_offset;
    int unsigned close_calls;
    int unsigned runs;
    longint hit_cycle;
    longint reload_cycle;
    logic [MaskDataW-1:0] expected;
    logic [MaskDataW-1:0] data;

    @(negedge clk);
    cfg.census_enable = 1'b0;
    cfg.census_dwell = 16'd2;
    cfg.census_threshold = 8'd0;
    cfg.latency = 7'd25;
    cfg.window = 4'd1;
    cfg.sweep_enable = 1'b0;
    reset_dut();
    wait_init();
    coverage = '0;
    @(negedge clk);
    cfg.census_enable = 1'b1;
    close_calls = 0;
    runs = 0;
    census_offset = 0;
    read_offset = 0;

    for (int k = -1; k <= 12; k++) begin
      // a fresh column, just entered
      global_col = int'(census_col);
      wait_census_column(global_col);
      global_col = int'(census_col);
      region = global_col / RegionCols;
      col = global_col % RegionCols;
      addr = col * 8 + Row / 32;

      clear_counts();
      race_region = region;
      race_addr = addr;
      race_read_cycle = 0;
      race_census_cycle = 0;
      @(negedge clk);
      ram_flip(region, addr, MaskCodeW'(1) << $urandom_range(MaskCodeW - 1));
      send_tap(global_col, Row, 1'b0);
      hit_cycle = cycle;

      // the first run finds both offsets, the others aim the reload read at the census write
      if (k >= 0) wait_cycles(unsigned'(census_offset - read_offset + k - 6));
      @(negedge clk);
      forced_reload[region] = '{valid: 1'b1, col: ColW'(col)};
      reload_cycle = cycle;
      wait_census_column(global_col);
      wait_cycles(100);
      if (k < 0) begin
        census_offset = int'(race_census_cycle - hit_cycle);
        read_offset   = int'(race_read_cycle - reload_cycle);
      end

      expected = '0;
      expected[Row%32] = 1'b1;
      golden[region][addr] = expected;
      if (ram_peek(region, addr) !== model_code(expected) || corrected_count != 1) begin
        $fatal(1, "census race: run %0d left %h, %0d corrections", k, ram_peek(region, addr),
               corrected_count);
      end
      if (close_call(race_read_cycle, race_census_cycle)) close_calls++;
      runs++;
    end
    @(negedge clk);
    cfg.census_enable = 1'b0;
    wait_reloads_done();
    for (int r = 0; r < NumRegions; r++) begin
      for (int a = 0; a < NumCols; a++) begin
        host_read(r, a, data);
        if (data !== golden[r][a]) $fatal(1, "census race: word %0d/%0d is %h", r, a, data);
      end
    end
    if (close_calls < 3) $fatal(1, "census race: only %0d runs met the scrub window", close_calls);
    $display(
        "census race: %0d census writes into a word being scrubbed, %0d within 3 cycles of the read, none lost",
        runs, close_calls);
  endtask

  // ACCEPT MODEL
  // Stands in for the coverage map of plt_match. At the tick of a planned accept bin the W bins
  // ending L bins back are set, and the slot of every new bin is cleared. Bins are counted from
  // the start of the run, so the model still knows which window holds a hit after the map has
  // wrapped. Updates land on the falling edge, half a cycle ahead of the map they stand for.
  bit accept_model_on;
  bit accept_plan[longint];
  longint model_latency;
  longint model_window;

  function automatic longint now_bin();
    return cycle / longint'(BinCycles);
  endfunction

  function automatic bit model_covered(longint bin);
    for (longint k = 0; k < model_window; k++) begin
      if (accept_plan.exists(bin + model_latency + k)) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(negedge clk) begin
    if (accept_model_on && tb.tick) begin
      longint bin;
      bin = now_bin();
      coverage[SlotW'(bin)] = 1'b0;
      if (accept_plan.exists(bin)) begin
        for (longint k = 0; k < model_window; k++) begin
          coverage[SlotW'(bin-model_latency-k)] = 1'b1;
        end
      end
    end
  end

  task automatic start_accept_model(longint latency, longint window);
    accept_plan.delete();
    model_latency = latency;
    model_window = window;
    coverage = '0;
    accept_model_on = 1'b1;
  endtask

  // The stamp is the bin counted from the start, so a tick before the drive cannot shift it.
  task automatic send_tap_at(int global_col, int row, longint bin);
    @(negedge clk);
    forced_tap[global_col/RegionCols] = '{
        valid: 1'b1,
        col: ColW'(global_col % RegionCols),
        row: RowW'(row),
        bin: BinW'(bin)
    };
    @(negedge clk);
  endtask

  // Checks the watched column against the rows the model expects masked, in the golden mask,
  // the log and the census_mask pulses.
  task automatic check_census_column(string what, int global_col, int expected_rows[$]);
    logic [MaskDataW-1:0] data;
    logic [MaskDataW-1:0] expected;
    int logged[$];
    int region;
    int col;
    region = global_col / RegionCols;
    col = global_col % RegionCols;
    for (int w = 0; w < NumRows / MaskDataW; w++) begin
      expected = '0;
      foreach (expected_rows[i]) begin
        if (expected_rows[i] / MaskDataW == w) expected[expected_rows[i]%MaskDataW] = 1'b1;
      end
      host_read(region, col * 8 + w, data);
      if (data !== expected) begin
        $fatal(1, "%s: column %0d word %0d is %h, expected %h", what, global_col, w, data,
               expected);
      end
      golden[region][col*8+w] = expected;
    end
    read_log(logged);
    if (logged != expected_rows || census_mask_count != expected_rows.size()) begin
      $fatal(1, "%s: log holds %p after %0d census_mask pulses, expected %p", what, logged,
             census_mask_count, expected_rows);
    end
  endtask

  // TEST: CENSUS SKEW
  // L = 100 and W = 8, so a bin is checked 109 bins after it. Each young hit is followed by one
  // up to the late limit (50 bins) older, which waits behind it in arrival order, and now and
  // then by one that is checkable at once or beyond the horizon. Every row gets exactly
  // Threshold or Threshold + 1 hits outside every window, so one hit judged by another bin's
  // coverage bit flips the row's decision. The queue is kept below full.
  task automatic test_census_skew();
    localparam int Threshold = 2;
    localparam longint Dwell = 2400;
    localparam int NumSkewRows = 24;
    localparam int LateLimit = 50;
    int global_col;
    int rows[$];
    int target[int];
    int uncovered_sent[int];
    int expected_rows[$];
    longint in_flight[$];
    longint start;
    int unsigned sent;
    int unsigned covered_sent;
    int unsigned behind_young;
    int unsigned expected_drops;

    @(negedge clk);
    cfg.census_enable = 1'b0;
    cfg.census_dwell = 16'(Dwell);
    cfg.census_threshold = 8'(Threshold);
    cfg.latency = 7'd100;
    cfg.window = 4'd8;
    cfg.late_limit = 7'(LateLimit);
    reset_dut();
    wait_init();
    wait_latches_settle(3000, "census skew setup");
    clear_counts();

    // accepts every 8 to 40 bins, from the dwell start to past its last check
    start_accept_model(100, 8);
    start = now_bin();
    for (longint b = start + 2; b < start + Dwell + 256; b += longint'($urandom_range(8, 40))) begin
      accept_plan[b] = 1'b1;
    end

    while (rows.size() < NumSkewRows) begin
      int row;
      row = $urandom_range(NumRows - 1);
      if (!target.exists(row)) begin
        target[row] = Threshold + int'(rows.size() < NumSkewRows / 2);
        rows.push_back(row);
        uncovered_sent[row] = 0;
      end
    end

    @(negedge clk);
    cfg.census_enable = 1'b1;
    wait_cycles(2);
    global_col = int'(census_col);
    sent = 0;
    covered_sent = 0;
    behind_young = 0;
    expected_drops = 0;

    while (now_bin() < start + Dwell - 16) begin
      longint stamps[$];
      int extra;

      // an entry is gone once its bin is 109 old and checked, and up to 3 hits follow
      while (in_flight.size() > 0 && in_flight[0] + 111 <= now_bin()) void'(in_flight.pop_front());
      if (in_flight.size() > 5) begin
        wait_cycles(BinCycles);
        continue;
      end

      // young hit, then an old one inside or outside a window at random
      stamps.push_back(now_bin() - longint'($urandom_range(3)));
      begin
        bit want_covered;
        int skew;
        want_covered = 1'($urandom);
        skew = $urandom_range(10, LateLimit);
        for (int tries = 0; tries < LateLimit; tries++) begin
          if (model_covered(now_bin() - longint'(skew)) == want_covered) break;
          skew = (skew == LateLimit) ? 10 : skew + 1;
        end
        stamps.push_back(now_bin() - longint'(skew));
      end

      // now and then a hit checkable at once, or one beyond the horizon
      extra = $urandom_range(7);
      if (extra == 0) stamps.push_back(now_bin() - longint'($urandom_range(110, 120)));
      if (extra == 1) stamps.push_back(now_bin() - longint'($urandom_range(Horizon + 2, 250)));

      foreach (stamps[i]) begin
        int row;
        int open_rows[$];
        bit beyond;
        bit covered;
        beyond  = (now_bin() - stamps[i] > longint'(Horizon));
        covered = model_covered(stamps[i]);
        if (beyond || covered) begin
          row = rows[$urandom_range(rows.size()-1)];
        end else begin
          open_rows = rows.find(r) with (uncovered_sent[r] < target[r]);
          if (open_rows.size() == 0) continue;
          row = open_rows[$urandom_range(open_rows.size()-1)];
          uncovered_sent[row]++;
        end
        send_tap_at(global_col, row, stamps[i]);
        sent++;
        if (beyond) begin
          expected_drops++;
        end else begin
          if (covered) covered_sent++;
          if (in_flight.size() > 0 && stamps[i] < in_flight[$]) behind_young++;
          in_flight.push_back(stamps[i]);
          in_flight.sort();
        end
      end
      wait_cycles(BinCycles * $urandom_range(2, 12));
    end

    foreach (rows[i]) begin
      if (uncovered_sent[rows[i]] != target[rows[i]]) begin
        $fatal(1, "census skew: row %0d got %0d of its %0d uncovered hits", rows[i],
               uncovered_sent[rows[i]], target[rows[i]]);
      end
      if (target[rows[i]] > Threshold) expected_rows.push_back(rows[i]);
    end
    expected_rows.sort();

    wait_census_column(global_col);
    @(negedge clk);
    cfg.census_enable = 1'b0;
    accept_model_on = 1'b0;
    coverage = '0;
    if (census_drops != CensusDropW'(expected_drops)) begin
      $fatal(1, "census skew: %0d drops, expected %0d", census_drops, expected_drops);
    end
    check_census_column("census skew", global_col, expected_rows);
    wait_latches_settle(3000, "census skew");
    $display(
        "census skew: %0d hits (%0d in windows, %0d queued behind a younger hit), %0d of %0d rows masked, %0d dropped beyond the horizon",
        sent, covered_sent, behind_young, expected_rows.size(), rows.size(), expected_drops);
  endtask

  // TEST: CENSUS CLUSTER
  // A 40-hit cluster of one bin in the watched column, read out at one hit per two cycles,
  // inside an accept window. The queue takes 8 of its hits and the other 32 find it full. With
  // a threshold of 0 no cluster pixel may be masked. A row with two hits outside every window
  // afterwards must still be masked.
  task automatic test_census_cluster();
    localparam int ClusterHits = 40;
    localparam int HitDepth = 8;
    int global_col;
    int noisy_row;
    int cluster_rows[$];
    bit taken[int];
    int expected_rows[$];
    longint cluster_bin;

    @(negedge clk);
    cfg.census_enable = 1'b0;
    cfg.census_dwell = 16'd400;
    cfg.census_threshold = 8'd0;
    cfg.latency = 7'd100;
    cfg.window = 4'd8;
    reset_dut();
    wait_init();
    wait_latches_settle(3000, "census cluster setup");
    clear_counts();

    // one accept whose window holds the cluster bin
    start_accept_model(100, 8);
    cluster_bin = now_bin() + 20;
    accept_plan[cluster_bin+103] = 1'b1;

    noisy_row = $urandom_range(NumRows - 1);
    taken[noisy_row] = 1'b1;
    while (cluster_rows.size() < ClusterHits) begin
      int row;
      row = $urandom_range(NumRows - 1);
      if (!taken.exists(row)) begin
        taken[row] = 1'b1;
        cluster_rows.push_back(row);
      end
    end

    @(negedge clk);
    cfg.census_enable = 1'b1;
    wait_cycles(2);
    global_col = int'(census_col);

    while (now_bin() < cluster_bin) @(posedge clk);
    foreach (cluster_rows[i]) send_tap_at(global_col, cluster_rows[i], cluster_bin);
    if (!model_covered(cluster_bin)) $fatal(1, "census cluster: bin outside the window");

    while (now_bin() < cluster_bin + longint'(Horizon)) @(posedge clk);
    for (int i = 0; i < 2; i++) begin
      if (model_covered(now_bin())) $fatal(1, "census cluster: noisy hit inside a window");
      send_tap_at(global_col, noisy_row, now_bin());
    end

    wait_census_column(global_col);
    @(negedge clk);
    cfg.census_enable = 1'b0;
    accept_model_on = 1'b0;
    coverage = '0;
    if (census_drops != CensusDropW'(ClusterHits - HitDepth)) begin
      $fatal(1, "census cluster: %0d drops, expected %0d", census_drops, ClusterHits - HitDepth);
    end
    expected_rows = '{noisy_row};
    check_census_column("census cluster", global_col, expected_rows);
    wait_latches_settle(3000, "census cluster");
    $display("census cluster: %0d cluster hits in a window, %0d dropped unchecked, none masked",
             ClusterHits, census_drops);
  endtask

  // TEST: CENSUS SYNC
  // Five hits wait in the queue when the time base starts a quarantine, as it does after a sync.
  // Their bins are no longer live, so all five are dropped uncounted with a threshold of 0. A row
  // hit twice after the quarantine must still be masked.
  task automatic test_census_sync();
    localparam int Waiting = 5;
    int global_col;
    int noisy_row;
    int expected_rows[$];

    @(negedge clk);
    cfg.census_enable = 1'b0;
    cfg.census_dwell = 16'd300;
    cfg.census_threshold = 8'd0;
    reset_dut();
    wait_init();
    wait_latches_settle(3000, "census sync setup");
    clear_counts();
    coverage = '0;

    @(negedge clk);
    cfg.census_enable = 1'b1;
    wait_cycles(2);
    global_col = int'(census_col);
    noisy_row  = $urandom_range(NumRows - 1);
    for (int i = 0; i < Waiting; i++) send_tap(global_col, (noisy_row + 1 + 7 * i) % NumRows, 1'b0);

    wait_cycles(BinCycles * 10);
    if (census_drops != 0) $fatal(1, "census sync: %0d drops before the quarantine", census_drops);
    @(negedge clk);
    quarantine = 1'b1;
    wait_cycles(BinCycles * 30);
    @(negedge clk);
    quarantine = 1'b0;
    if (census_drops != CensusDropW'(Waiting)) begin
      $fatal(1, "census sync: %0d drops, expected %0d", census_drops, Waiting);
    end

    for (int i = 0; i < 2; i++) send_tap(global_col, noisy_row, 1'b0);
    wait_census_column(global_col);
    @(negedge clk);
    cfg.census_enable = 1'b0;
    expected_rows = '{noisy_row};
    check_census_column("census sync", global_col, expected_rows);
    wait_latches_settle(3000, "census sync");
    $display("census sync: %0d waiting hits dropped when their bins stopped being live", Waiting);
  endtask

  // TEST: CENSUS DISABLE
  // The enable is cleared in each phase of a dwell. While hits wait (counting or draining) the
  // census stops at once and the waiting hits count as drops. While it decides, the golden word in
  // hand is finished and logged, no later word is touched, and the column is kept.
  task automatic census_disable_setup(int dwell, string what);
    @(negedge clk);
    cfg.census_enable = 1'b0;
    cfg.census_dwell = 16'(dwell);
    cfg.census_threshold = 8'd0;
    cfg.latency = 7'd30;
    cfg.window = 4'd4;
    reset_dut();
    wait_init();
    wait_latches_settle(3000, what);
    clear_counts();
    coverage = '0;
    @(negedge clk);
    cfg.census_enable = 1'b1;
    wait_cycles(2);
  endtask

  task automatic census_disable_check(string what, int global_col, int drops, int rows[$]);
    @(negedge clk);
    cfg.census_enable = 1'b0;
    wait_cycles(4);
    if (census_drops != CensusDropW'(drops)) begin
      $fatal(1, "%s: %0d drops after the enable fell, expected %0d", what, census_drops, drops);
    end
    wait_cycles(BinCycles * 130);
    if (census_drops != CensusDropW'(drops) || int'(census_col) != global_col) begin
      $fatal(1, "%s: %0d drops at column %0d while disabled", what, census_drops, census_col);
    end
    check_census_column(what, global_col, rows);

    // The next dwell starts on the same column with the drops cleared
    @(negedge clk);
    cfg.census_enable = 1'b1;
    wait_cycles(4);
    if (census_drops != 0 || int'(census_col) != global_col) begin
      $fatal(1, "%s: restart at column %0d with %0d drops", what, census_col, census_drops);
    end
    @(negedge clk);
    cfg.census_enable = 1'b0;
    wait_latches_settle(3000, what);
  endtask

  task automatic test_census_disable();
    int global_col;
    int none[$];
    int first_word[$];
    int last_word[$];
    longint start;

    // Counting with four hits waiting for their check age
    census_disable_setup(200, "census off while counting");
    global_col = int'(census_col);
    for (int i = 0; i < 4; i++) send_tap(global_col, 11 + 40 * i, 1'b0);
    wait_cycles(BinCycles * 10);
    if (census_drops != 0) $fatal(1, "census off while counting: %0d early drops", census_drops);
    census_disable_check("census off while counting", global_col, 4, none);

    // Draining, after a dwell of 20 bins, with three hits still waiting and one sent too late
    census_disable_setup(20, "census off while draining");
    global_col = int'(census_col);
    for (int i = 0; i < 3; i++) send_tap(global_col, 17 + 60 * i, 1'b0);
    wait_cycles(BinCycles * 30);
    send_tap(global_col, 200, 1'b0);
    wait_cycles(8);
    if (census_drops != 0) $fatal(1, "census off while draining: %0d early drops", census_drops);
    census_disable_check("census off while draining", global_col, 3, none);

    // Deciding, cleared after the first census mask pulse of a column with hot rows in three words
    census_disable_setup(20, "census off while deciding");
    global_col = int'(census_col);
    send_tap(global_col, 3, 1'b0, 110);
    send_tap(global_col, 9, 1'b0, 110);
    send_tap(global_col, 70, 1'b0, 110);
    send_tap(global_col, 170, 1'b0, 110);
    start = now_bin();
    while (census_mask_count == 0) begin
      @(posedge clk);
      if (now_bin() - start > 200) $fatal(1, "census off while deciding: no census mask");
    end
    first_word = '{3, 9};
    census_disable_check("census off while deciding", global_col, 0, first_word);

    // Deciding, cleared while the golden word of the column's last word is written
    census_disable_setup(20, "census off in the last word");
    cfg.census_threshold = 8'd1;
    global_col = int'(census_col);
    for (int i = 0; i < 3; i++) send_tap(global_col, 230, 1'b0, 110);
    start = now_bin();
    while (!(dut.u_census.write_valid_o && dut.u_census.write_addr_o[2:0] == 3'd7)) begin
      @(posedge clk);
      if (now_bin() - start > 200) $fatal(1, "census off in the last word: no write of word 7");
    end
    last_word = '{230};
    census_disable_check("census off in the last word", global_col, 0, last_word);
    $display("census disable: stops while counting, draining and deciding, waiting hits counted");
  endtask

  // TEST: RESET IN TRAFFIC
  // Reset lands one cycle after a host write is requested, with lookups, sweeps and reloads
  // running. The request stays valid into the first cycle after reset, and must be served
  // once the banks are initialized again.
  task automatic test_reset();
    logic [MaskDataW-1:0] value;
    logic [MaskDataW-1:0] data;
    longint released;
    longint served;
    bit seen_init;

    @(negedge clk);
    cfg.sweep_enable = 1'b1;
    lookup_load = 1'b1;
    for (int r = 0; r < NumRegions; r++) forced_reload[r] = '{valid: 1'b1, col: ColW'(r)};
    wait_cycles(300);
    value = $urandom | 32'h1;

    @(negedge clk);
    host_req = '{valid: 1'b1, write: 1'b1, region: 3'd5, addr: 8'd77, wdata: value};
    @(negedge clk);
    rst_n = 1'b0;
    lookup_load = 1'b0;
    for (int r = 0; r < NumRegions; r++) begin
      probe_queue[r].delete();
      for (int a = 0; a < NumCols; a++) begin
        golden[r][a] = '0;
        double_pending[r][a] = 1'b0;
      end
    end
    wait_cycles(3);
    if (host_ack || init_done) $fatal(1, "reset: ack or init_done during reset");
    @(negedge clk);
    rst_n = 1'b1;
    released = cycle;

    seen_init = 1'b0;
    do begin
      @(posedge clk);
      if (host_ack && !seen_init) $fatal(1, "reset: host acknowledged before init_done");
      seen_init |= init_done;
      if (cycle - released > 2000) $fatal(1, "reset: held request never served");
    end while (!host_ack);
    served = cycle - released;
    @(negedge clk);
    host_req = '0;
    golden[5][77] = value;
    for (int a = 0; a < NumCols; a++) begin
      host_read(5, a, data);
      if (data !== golden[5][a]) $fatal(1, "reset: word 5/%0d is %h", a, data);
    end
    wait_latches_settle(3000, "reset");
    $display("reset: mid-traffic reset, held write served %0d cycles after release", served);
  endtask

  // TEST: TARGET 3
  // Poisson hits from every pixel go through the lookup model, so a masked pixel stops
  // reaching the census once its golden bit or its latch is set.
  bit noisy[NumCols*NumRows];
  pixel_t noisy_list[$];
  bit noise_on;
  real noisy_per_bin;
  real quiet_per_bin;
  int unsigned noisy_hits;
  int unsigned quiet_hits;

  function automatic int unsigned poisson(real mean);
    real u;
    real p;
    real s;
    int unsigned k;
    u = real'($urandom) / 4294967296.0;
    p = $exp(-mean);
    s = p;
    k = 0;
    while (u > s && k < 100) begin
      k++;
      p = p * mean / real'(k);
      s = s + p;
    end
    return k;
  endfunction

  function automatic int pixel_index(pixel_t p);
    return (p.region * RegionCols + p.col) * NumRows + p.row;
  endfunction

  always @(posedge clk) begin
    if (noise_on && tb.tick) begin
      int unsigned n;
      pixel_t p;
      n = poisson(noisy_per_bin);
      for (int i = 0; i < n; i++) begin
        p = noisy_list[$urandom_range(noisy_list.size()-1)];
        if (!latch[p.region][p.col][p.row]) begin
          probe_queue[p.region].push_back('{col: p.col, row: p.row, bin: int'(tb.bin), hit: 1'b1
                                          });
          noisy_hits++;
        end
      end
      n = poisson(quiet_per_bin);
      for (int i = 0; i < n; i++) begin
        do p = random_pixel(); while (noisy[pixel_index(p)]);
        if (!latch[p.region][p.col][p.row]) begin
          probe_queue[p.region].push_back('{col: p.col, row: p.row, bin: int'(tb.bin), hit: 1'b1
                                          });
          quiet_hits++;
        end
      end
    end
  end

  task automatic test_target3();
    int unsigned sweeps;
    int unsigned noisy_total;
    int unsigned noisy_masked;
    int unsigned quiet_masked;
    logic [GlobalColW-1:0] last_col;
    logic [MaskDataW-1:0] data;
    longint start;

    @(negedge clk);
    cfg.census_enable = 1'b0;
    cfg.census_dwell = 16'(CensusDwell);
    cfg.census_threshold = 8'(CensusThreshold);
    cfg.latency = 7'd50;
    cfg.window = 4'd4;
    reset_dut();
    wait_init();
    wait_latches_settle(3000, "target 3 setup");
    for (int r = 0; r < NumRegions; r++) begin
      for (int c = 0; c < RegionCols; c++) unchecked_col[r][c] = 1'b1;
    end

    foreach (noisy[i]) noisy[i] = 1'b0;
    noisy_list.delete();
    while (noisy_list.size() < NoisyPixels) begin
      pixel_t p;
      p = random_pixel();
      if (!noisy[pixel_index(p)]) begin
        noisy[pixel_index(p)] = 1'b1;
        noisy_list.push_back(p);
      end
    end
    noisy_per_bin = real'(NoisyPixels) * NoisyRateHz * BinSeconds;
    quiet_per_bin = real'(NumCols * NumRows - NoisyPixels) * QuietRateHz * BinSeconds;
    noisy_hits = 0;
    quiet_hits = 0;
    clear_counts();

    noise_on = 1'b1;
    @(negedge clk);
    cfg.census_enable = 1'b1;
    start = cycle;
    sweeps = 0;
    last_col = census_col;
    while (sweeps < CensusSweeps) begin
      @(posedge clk);
      if (census_col != last_col) begin
        if (int'(last_col) == CensusSweepColumns - 1) sweeps++;
        last_col = census_col;
      end
    end
    noise_on = 1'b0;
    @(negedge clk);
    cfg.census_enable = 1'b0;
    while (!lookups_idle()) @(posedge clk);

    noisy_total = 0;
    foreach (noisy_list[i]) begin
      if (noisy_list[i].region * RegionCols + noisy_list[i].col < CensusSweepColumns) begin
        noisy_total++;
      end
    end
    noisy_masked = 0;
    quiet_masked = 0;
    for (int r = 0; r < NumRegions; r++) begin
      for (int a = 0; a < NumCols; a++) begin
        host_read(r, a, data);
        golden[r][a] = data;
        for (int b = 0; b < MaskDataW; b++) begin
          pixel_t p;
          p = '{region: r, col: a / 8, row: (a % 8) * 32 + b};
          if (data[b] && noisy[pixel_index(p)]) noisy_masked++;
          if (data[b] && !noisy[pixel_index(p)]) quiet_masked++;
        end
      end
      for (int c = 0; c < RegionCols; c++) unchecked_col[r][c] = 1'b0;
    end
    wait_latches_settle(6000, "target 3");

    $display(
        "target 3: dwell %0d bins, threshold %0d, %0d columns per sweep, %0d sweeps in %0d cycles",
        CensusDwell, CensusThreshold, CensusSweepColumns, CensusSweeps, cycle - start);
    $display("target 3: %0d noisy and %0d quiet hits, %0d leaks reloaded, %0d census drops",
             noisy_hits, quiet_hits, leaks_seen, census_drops);
    $display(
        "target 3: noisy pixels masked %0d of %0d in the visited columns (%0.2f%%), quiet pixels masked %0d of %0d",
        noisy_masked, noisy_total, 100.0 * real'(noisy_masked) / real'(noisy_total), quiet_masked,
        NumCols * NumRows - NoisyPixels);
    if (census_mask_count != noisy_masked + quiet_masked) begin
      $fatal(1, "target 3: %0d census_mask pulses for %0d masked pixels", census_mask_count,
             noisy_masked + quiet_masked);
    end
    if (real'(noisy_masked) < 0.99 * real'(noisy_total) || quiet_masked != 0) begin
      $fatal(1, "target 3 missed");
    end
  endtask

  // TEST: CENSUS THRESHOLD LIMIT
  // The two largest thresholds, each with rows one hit below, at and above it. A row with 520 hits
  // passes the largest count, which must hold rather than wrap. Every hit is 110 bins old on
  // arrival and checked at once, so none waits and none is dropped.
  task automatic census_limit_column(string what, int threshold, int rows[$], int hits[$]);
    int global_col;
    int most;
    int expected_rows[$];

    @(negedge clk);
    cfg.census_threshold = 8'(threshold);
    cfg.census_enable = 1'b1;
    wait_cycles(2);
    global_col = int'(census_col);
    clear_counts();

    most = 0;
    foreach (hits[i]) most = (hits[i] > most) ? hits[i] : most;
    for (int n = 0; n < most; n++) begin
      foreach (rows[i]) begin
        if (n < hits[i]) send_tap(global_col, rows[i], 1'b0, 110);
      end
    end
    if (census_col != global_col) $fatal(1, "%s: dwell ended before the last hit", what);

    foreach (rows[i]) begin
      if (hits[i] > threshold) expected_rows.push_back(rows[i]);
    end
    expected_rows.sort();

    wait_census_column(global_col);
    @(negedge clk);
    cfg.census_enable = 1'b0;
    if (census_drops != 0) $fatal(1, "%s: %0d drops", what, census_drops);
    check_census_column(what, global_col, expected_rows);
    wait_latches_settle(3000, what);
    if (expected_rows.size() > 0 && reload_count[global_col/RegionCols] == 0) begin
      $fatal(1, "%s: column %0d not reloaded", what, global_col);
    end
  endtask

  task automatic test_census_limit();
    @(negedge clk);
    cfg.census_enable = 1'b0;
    cfg.census_dwell = 16'd600;
    cfg.latency = 7'd30;
    cfg.window = 4'd4;
    reset_dut();
    wait_init();
    wait_latches_settle(3000, "census limit setup");
    coverage = '0;

    census_limit_column("census threshold 254", 254, '{37, 200, 201}, '{255, 254, 253});
    census_limit_column("census threshold 255", 255, '{61, 133, 250, 7}, '{260, 256, 255, 520});
    $display(
        "census limit: thresholds 254 and 255 mask a pixel one hit above them and not one at them, 520 hits still mask");
  endtask

  // SEQUENCE
  initial begin
    void'($urandom(Seed));
    rst_n = 1'b0;
    cfg = CfgReset;
    cfg.census_enable = 1'b0;
    host_req = '0;
    coverage = '0;
    census_log_pop = 1'b0;
    lookup = '0;
    reload = '0;
    tap = '0;
    lookup_load = 1'b0;
    noise_on = 1'b0;
    accept_model_on = 1'b0;
    quarantine = 1'b0;
    lookups_checked = 0;
    leaks_seen = 0;
    repairs = 0;
    worst_repair = 0;
    for (int r = 0; r < NumRegions; r++) begin
      for (int c = 0; c < RegionCols; c++) begin
        latch[r][c] = {
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        };
      end
      shadow[r] = '0;
    end

    if ($test$plusargs("target3_only")) begin
      test_target3();
    end else begin
      test_init();
      test_lookup_ecc();
      test_double();
      test_scrub_race();
      test_leak();
      random_golden();
      test_reload_pressure();
      test_target4();
      test_census_rules();
      test_census_skew();
      test_census_cluster();
      test_census_sync();
      test_census_disable();
      test_census_race();
      test_reset();
      test_target3();
      test_census_limit();
    end

    if (chain_reset_checks == 0) $fatal(1, "chain outputs never checked in reset");
    $display("chain outputs low in %0d region cycles of reset and before the first capture",
             chain_reset_checks);
    $display("PASS tb_mask");
    $finish;
  end

endmodule
