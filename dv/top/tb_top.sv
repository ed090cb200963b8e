// Top-level testbench: chip, matrix, layers, link and host models, reference model and tests.
module tb_top;
  import plt_pkg::*;
  import plt_reg_pkg::*;
  import tb_top_pkg::*;

  localparam real CyclesPerSecond = 400.0e6;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // The default time unit is 1 ps, so this is the 2.5 ns clock.
  localparam int ClockPeriod = 2500;
  always #(ClockPeriod / 2) clk = ~clk;

  // Reset falls at 1 ps so that every asynchronous reset sees an edge before the first clock edge,
  // whatever the random initial state of the flops.
  initial #1 rst_n = 1'b0;

  // CHIP PORTS
  logic      [NumRegions-1:0]             hit_valid;
  logic      [NumRegions-1:0]             hit_ready;
  port_hit_t [NumRegions-1:0]             hit;
  logic      [      BinW-1:0]             bin_gray;
  logic      [   NumCols-1:0]             col_or;
  logic      [NumRegions-1:0][  ColW-1:0] cfg_col;
  logic      [NumRegions-1:0]             cfg_capture;
  logic      [NumRegions-1:0]             cfg_shift;
  logic      [NumRegions-1:0]             cfg_update;
  logic      [NumRegions-1:0][ChainW-1:0] cfg_to_matrix;
  logic      [NumRegions-1:0][ChainW-1:0] cfg_from_matrix;
  logic                                   fast_or;
  logic      [ NumLayers-1:0]             layer_or;
  logic                                   accept_in = 1'b0;
  logic                                   accept_out;
  logic                                   busy;
  logic                                   ext_busy = 1'b0;
  logic                                   sync_in = 1'b0;
  logic      [           7:0]             chip_id = 8'h00;
  logic      [     WordW-1:0]             link_data;
  logic                                   link_valid;
  logic                                   link_ready;
  logic      [  ApbAddrW-1:0]             paddr;
  logic                                   psel;
  logic                                   penable;
  logic                                   pwrite;
  logic      [  ApbDataW-1:0]             pwdata;
  logic      [           3:0]             pstrb;
  logic      [           2:0]             pprot;
  logic      [  ApbDataW-1:0]             prdata;
  logic                                   pready;
  logic                                   pslverr;
  logic                                   irq;
  logic                                   ports_open;

  plt_top u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .hit_valid_i  (hit_valid),
      .hit_ready_o  (hit_ready),
      .hit_i        (hit),
      .bin_gray_o   (bin_gray),
      .col_or_i     (col_or),
      .cfg_col_o    (cfg_col),
      .cfg_capture_o(cfg_capture),
      .cfg_shift_o  (cfg_shift),
      .cfg_update_o (cfg_update),
      .cfg_data_o   (cfg_to_matrix),
      .cfg_data_i   (cfg_from_matrix),
      .fast_or_o    (fast_or),
      .layer_or_i   (layer_or),
      .accept_i     (accept_in),
      .accept_o     (accept_out),
      .busy_o       (busy),
      .ext_busy_i   (ext_busy),
      .sync_i       (sync_in),
      .chip_id_i    (chip_id),
      .link_data_o  (link_data),
      .link_valid_o (link_valid),
      .link_ready_i (link_ready),
      .paddr_i      (paddr),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (pprot),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .irq_o        (irq)
  );

  // MODELS AROUND THE CHIP
  tb_matrix u_matrix (
      .clk_i        (clk),
      .in_reset_i   (!rst_n),
      .active_i     (ports_open),
      .bin_gray_i   (bin_gray),
      .hit_ready_i  (hit_ready),
      .hit_valid_o  (hit_valid),
      .hit_o        (hit),
      .col_or_o     (col_or),
      .cfg_col_i    (cfg_col),
      .cfg_capture_i(cfg_capture),
      .cfg_shift_i  (cfg_shift),
      .cfg_update_i (cfg_update),
      .cfg_data_i   (cfg_to_matrix),
      .cfg_data_o   (cfg_from_matrix)
  );

  tb_layers u_layers (
      .clk_i     (clk),
      .layer_or_o(layer_or)
  );

  tb_serdes u_serdes (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .link_data_i (link_data),
      .link_valid_i(link_valid),
      .link_ready_o(link_ready)
  );

  tb_apb u_apb (
      .clk_i    (clk),
      .paddr_o  (paddr),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  // TEST STATE
  tb_model model;
  tb_random rng;
  string test_name;
  int seed;
  longint cycle_limit;
  longint accept_plan[$];
  int accept_hold;
  int accept_gap;
  longint region_free[NumRegions];
  bit busy_seen;
  int expected_vetoes = -1;  // checked against the veto counter when set
  localparam int PulseMin = 2;  // cycles high and then low on accept_i and sync_i
  tb_random pulse_rng;  // pulse and reset timing, apart from the test's own draws
  int accept_high_cycles[int];  // scheduled accept pulses by their high time
  int direct_high_cycles[int];  // accept pulses driven by a test itself
  int sync_high_cycles[int];
  int reset_lengths[$];
  int strobe_patterns[int];  // configuration writes by their byte strobes
  tb_config_t chip_config;  // as programmed through the host
  tb_random config_rng;

  // COLUMN LINE ACTIVITY
  tb_random column_rng;
  bit column_activity;
  real column_rate[NumCols];  // pulses per cycle
  int column_period[NumCols];  // pulses at a fixed period instead

  always @(negedge clk) begin
    if (column_activity)
      for (int c = 0; c < NumCols; c++) begin
        automatic bit fire_now;
        if (column_period[c] > 0) fire_now = current() % column_period[c] == 0;
        else fire_now = column_rate[c] > 0.0 && column_rng.chance(column_rate[c]);
        if (fire_now && !u_matrix.col_or_busy(c))
          u_matrix.pulse(c, column_rng.range(LinePulseMin, 8));
      end
  end

  // MONITOR
  always @(posedge clk) begin
    if (model != null) begin
      sample_t s;
      s.reset = !rst_n;
      s.valid = hit_valid;
      s.ready = hit_ready;
      for (int r = 0; r < NumRegions; r++) s.hit[r] = hit[r];
      s.bin_gray = bin_gray;
      s.accept_in = accept_in;
      s.accept_out = accept_out;
      s.sync = sync_in;
      s.busy = busy;
      s.fast_or = fast_or;
      s.col_or = col_or;
      s.layer_or = layer_or;
      s.link_valid = link_valid;
      s.link_ready = link_ready;
      s.link_data = link_data;
      s.psel = psel;
      s.penable = penable;
      s.pwrite = pwrite;
      s.paddr = paddr;
      s.pwdata = pwdata;
      s.pstrb = pstrb;
      s.prdata = prdata;
      s.pready = pready;
      s.irq = irq;
      model.cycle(s);
      ports_open <= model.ports_open && !model.in_reset;
      busy_seen |= busy;
    end
  end

  // PORT LOG
  // With +port_log=<file>, each chip output is written as "cycle name value" in every cycle where it
  // changes, counting cycles like the model, so that two runs can be compared cycle by cycle.
  typedef enum int {
    LogHitReady,
    LogBinGray,
    LogCfgCol,
    LogCfgCapture,
    LogCfgShift,
    LogCfgUpdate,
    LogCfgData,
    LogFastOr,
    LogAccept,
    LogBusy,
    LogLinkData,
    LogLinkValid,
    LogPrdata,
    LogPready,
    LogPslverr,
    LogIrq,
    LogPorts
  } port_log_t;

  localparam int PortLogW = 64;

  int port_log;
  longint port_cycle;
  logic [PortLogW-1:0] port_last[LogPorts][NumRegions];

  // A region of -1 marks an output that is not split by region.
  function automatic void log_port(port_log_t port, string name, int region,
                                   logic [PortLogW-1:0] value);
    int slot = region < 0 ? 0 : region;
    if (port_cycle > 0 && value == port_last[port][slot]) return;
    port_last[port][slot] = value;
    if (region < 0) $fwrite(port_log, "%0d %s %0h\n", port_cycle, name, value);
    else $fwrite(port_log, "%0d %s[%0d] %0h\n", port_cycle, name, region, value);
  endfunction

  initial begin
    string file_name;
    port_log   = 0;
    port_cycle = -1;
    if ($value$plusargs("port_log=%s", file_name)) begin
      port_log = $fopen(file_name, "w");
      if (port_log == 0) $fatal(1, "cannot write %s", file_name);
    end
  end

  always @(posedge clk) begin
    if (port_log != 0) begin
      port_cycle++;
      for (int r = 0; r < NumRegions; r++) begin
        log_port(LogHitReady, "hit_ready_o", r, PortLogW'(hit_ready[r]));
        log_port(LogCfgCol, "cfg_col_o", r, PortLogW'(cfg_col[r]));
        log_port(LogCfgCapture, "cfg_capture_o", r, PortLogW'(cfg_capture[r]));
        log_port(LogCfgShift, "cfg_shift_o", r, PortLogW'(cfg_shift[r]));
        log_port(LogCfgUpdate, "cfg_update_o", r, PortLogW'(cfg_update[r]));
        log_port(LogCfgData, "cfg_data_o", r, PortLogW'(cfg_to_matrix[r]));
      end
      log_port(LogBinGray, "bin_gray_o", -1, PortLogW'(bin_gray));
      log_port(LogFastOr, "fast_or_o", -1, PortLogW'(fast_or));
      log_port(LogAccept, "accept_o", -1, PortLogW'(accept_out));
      log_port(LogBusy, "busy_o", -1, PortLogW'(busy));
      log_port(LogLinkData, "link_data_o", -1, PortLogW'(link_data));
      log_port(LogLinkValid, "link_valid_o", -1, PortLogW'(link_valid));
      log_port(LogPrdata, "prdata_o", -1, PortLogW'(prdata));
      log_port(LogPready, "pready_o", -1, PortLogW'(pready));
      log_port(LogPslverr, "pslverr_o", -1, PortLogW'(pslverr));
      log_port(LogIrq, "irq_o", -1, PortLogW'(irq));
    end
  end

  // A run stopped by $fatal skips final blocks and so leaves the log without its end line.
  final begin
    if (port_log != 0) begin
      $fwrite(port_log, "end %0d\n", port_cycle);
      $fclose(port_log);
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (model != null && model.now >= cycle_limit) begin
      model.report(test_name);
      $fatal(1, "FAIL %s: watchdog after %0d cycles, %0d events without frame", test_name,
             model.now, model.pending.size());
    end
  end

  // ACCEPT SCHEDULER
  // Accepts are driven on the falling edge, high for 2 to 6 cycles and now and then up to 40, and
  // low for at least 2. The high time is cut so that the next planned accept keeps its cycle.
  always @(negedge clk) begin
    if (accept_hold > 0) begin
      accept_hold--;
      if (accept_hold == 0) begin
        accept_in  = 1'b0;
        accept_gap = PulseMin - 1;
      end
    end else if (accept_gap > 0) begin
      accept_gap--;
    end else if (accept_plan.size() > 0 && accept_plan[0] <= model.now + 1) begin
      void'(accept_plan.pop_front());
      accept_in   = 1'b1;
      accept_hold = accept_high_time();
    end
  end

  function automatic int accept_high_time();
    int high = pulse_rng.chance(0.1) ? pulse_rng.range(7, 40) : pulse_rng.range(PulseMin, 6);
    if (accept_plan.size() > 0) begin
      longint room = accept_plan[0] - current() - PulseMin;
      if (room < high) high = room < PulseMin ? PulseMin : int'(room);
    end
    accept_high_cycles[high]++;
    return high;
  endfunction

  // EXTERNAL BUSY IN SLAVE MODE
  // ext_busy_i vetoes coincidences only, so while a test stays in slave mode it toggles at random,
  // from single cycles to hundreds. The first write of master mode ends this for the rest of the test.
  tb_random line_rng;
  bit ext_busy_noise;
  bit master_written;
  int ext_busy_left;
  longint ext_busy_rises;

  always @(negedge clk) begin
    if (ext_busy_noise) begin
      if (ext_busy_left > 0) begin
        ext_busy_left--;
      end else begin
        ext_busy = !ext_busy;
        ext_busy_rises += longint'(ext_busy);
        ext_busy_left = line_rng.chance(0.3) ? line_rng.range(1, 3) : line_rng.range(4, 600);
      end
    end
  end

  // TOWER LINE RULES
  // accept_i and sync_i must stay high and then low for at least 2 cycles each, whatever drives them.
  bit accept_level;
  bit sync_level;
  int accept_run = PulseMin;
  int sync_run = PulseMin;

  function automatic void check_line(string name, bit line, ref bit level, ref int run);
    if (line != level) begin
      if (run < PulseMin)
        fail("stimulus", model.now, $sformatf("%s %s for %0d cycles", name, level ? "high" : "low", run));
      run = 0;
    end
    level = line;
    run++;
  endfunction

  always @(posedge clk) begin
    if (model != null) begin
      check_line("accept_i", accept_in, accept_level, accept_run);
      check_line("sync_i", sync_in, sync_level, sync_run);
    end
  end

  // LAYER AND COLUMN LINE RULES
  // layer_or_i and col_or_i follow the same rule. A test that drives single-cycle column pulses on
  // purpose, to probe the fast-OR, lowers column_high_min for its run. The column lines start from
  // random values, so the first two cycles are not checked.
  int column_high_min = LinePulseMin;
  longint line_cycle;
  bit [NumLayers-1:0] layer_level;
  bit [NumCols-1:0] column_level;
  longint layer_changed[NumLayers];
  longint column_changed[NumCols];
  longint short_column_pulses;

  function automatic string level_name(bit level);
    return level ? "high" : "low";
  endfunction

  always @(posedge clk) begin
    bit [NumLayers-1:0] layer_flip;
    bit [NumCols-1:0] column_flip;
    line_cycle++;
    if (model != null && line_cycle > 2) begin
      layer_flip  = layer_or ^ layer_level;
      column_flip = col_or ^ column_level;
      for (int l = 0; l < NumLayers && layer_flip != 0; l++)
      if (layer_flip[l]) begin
        if (line_cycle - layer_changed[l] < LinePulseMin)
          fail("stimulus", model.now, $sformatf(
               "layer_or_i[%0d] %s for %0d cycles", l, level_name(layer_level[l]),
               line_cycle - layer_changed[l]));
        layer_changed[l] = line_cycle;
      end
      for (int c = 0; c < NumCols && column_flip != 0; c++)
      if (column_flip[c]) begin
        automatic longint run = line_cycle - column_changed[c];
        if (column_level[c] && run < LinePulseMin) short_column_pulses++;
        if (run < (column_level[c] ? column_high_min : LinePulseMin))
          fail("stimulus", model.now, $sformatf(
               "col_or_i[%0d] %s for %0d cycles", c, level_name(column_level[c]), run));
        column_changed[c] = line_cycle;
      end
    end
    layer_level  = layer_or;
    column_level = col_or;
  end

  // STIMULUS HELPERS
  function automatic longint current();
    return model.now + 1;
  endfunction

  task automatic cycles(longint count);
    repeat (count) @(negedge clk);
  endtask

  task automatic until_cycle(longint target);
    while (current() < target) @(negedge clk);
  endtask

  task automatic until_bin(longint target_abs);
    while (model.abs_bin < target_abs) @(negedge clk);
  endtask

  function automatic void plan_accept(longint at);
    int index = 0;
    while (index < accept_plan.size() && accept_plan[index] <= at) index++;
    accept_plan.insert(index, at);
  endfunction

  // Accept in a given bin and phase, so E is that bin minus L.
  function automatic void plan_accept_in_bin(longint accept_abs, int phase);
    plan_accept(model.cycle_of(accept_abs, phase));
  endfunction

  // Directed hit of bin stamp_abs, transferred in cycle at unless its region is still busy. The label
  // is taken from the chip's bin count, which restarts at every reset and sync while the absolute
  // count of the model runs on.
  function automatic longint send(int col, int row, longint stamp_abs, int tot, longint at,
                                  bit exact = 1'b1);
    int region = col / RegionCols;
    int stamp = int'((stamp_abs - model.abs_bin + model.bin) & 8'hFF);
    if (at < region_free[region]) at = region_free[region];
    u_matrix.inject(col, row, stamp, tot, at, exact);
    region_free[region] = at + 2;
    return at;
  endfunction

  task automatic apb_write(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] data,
                           logic [3:0] strobe = 4'hF);
    bit error;
    u_apb.write(addr, data, error, strobe);
    if (error) fail("host", model.now, $sformatf("write to %03x answered with pslverr", addr));
  endtask

  task automatic apb_read(logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data);
    bit error;
    u_apb.read(addr, data, error);
    if (error) fail("host", model.now, $sformatf("read of %03x answered with pslverr", addr));
  endtask

  // CONFIGURATION
  // Slave-mode setup. Fields the test leaves alone get values away from reset that its traffic does
  // not feel: the throttle runs with a count above half its interval, which no line can exceed, and
  // about a quarter of the columns are masked in the fast-OR.
  function automatic tb_config_t base_config(int latency = 50, int window = 4,
                                             int late_limit = 50);
    tb_config_t value = reset_config();
    value.layer_enable = 16'(config_rng.next()) & 16'h7FFF;
    value.latency = latency;
    value.window = window;
    value.late_limit = late_limit;
    value.stretch = 12;
    value.layers = 4;
    value.dead_time = 200;
    value.throttle_enable = 1'b1;
    value.throttle_interval = 400;
    value.throttle_count = 250;
    value.census_dwell = 2500;
    value.census_threshold = 7;
    value.irq_enable = 8'h5A;
    for (int i = 0; i < ColMaskCount; i++)
      value.col_mask[32*i+:32] = 32'(config_rng.next()) & 32'(config_rng.next());
    return value;
  endfunction

  // Master-mode setup with every layer enabled and the stretch and layer count of reset. The dead
  // time stays well below the 64 cycles the tests keep between particles.
  function automatic tb_config_t master_config(int latency = 50, int window = 4,
                                               int late_limit = 50);
    tb_config_t reset = reset_config();
    tb_config_t value = base_config(latency, window, late_limit);
    value.master = 1'b1;
    value.layer_enable = '1;
    value.stretch = reset.stretch;
    value.layers = reset.layers;
    value.dead_time = 24;
    return value;
  endfunction

  // Waits until no accept is due within 16 cycles and the last one is 16 cycles old.
  task automatic accept_quiet();
    while (accept_plan.size() > 0 && accept_plan[0] < current() + 16) @(negedge clk);
    while (accept_hold > 0 || accept_gap > 0 || current() - model.last_accept_cycle < 16)
      @(negedge clk);
  endtask

  // CONFIGURATION ON THE BUS
  // Every configuration register as the writes seen on the host port leave it, so that a strobe is
  // dropped only where the chip holds the byte already, also after writes made around the record.
  logic [ApbDataW-1:0] bus_config[int];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (ConfigAddr[i]) bus_config[ConfigAddr[i]] = reset_value(ConfigAddr[i]);
    end else if (psel && penable && pready && pwrite && !pslverr && bus_config.exists(paddr)) begin
      bus_config[paddr] = after_write(paddr, bus_config[paddr], pwdata, pstrb);
    end
  end

  // Writes one register from the record. The model takes exactly the fields of that register.
  // Reserved bits carry random values, and a byte that keeps its value may go without its strobe.
  task automatic config_write(logic [ApbAddrW-1:0] addr);
    logic [ApbDataW-1:0] word = config_word(chip_config, addr);
    logic [ApbDataW-1:0] held = config_word(model.configuration, addr);
    logic [ApbDataW-1:0] data = word | (ApbDataW'(pulse_rng.next()) & ~writable_bits(addr));
    logic [ApbDataW-1:0] on_bus = bus_config.exists(addr) ? bus_config[addr] : ~word;
    logic [3:0] strobe = 4'hF;
    for (int b = 0; b < 4; b++)
      if (word[8*b+:8] == held[8*b+:8] && word[8*b+:8] == on_bus[8*b+:8] && pulse_rng.chance(0.5))
        strobe[b] = 1'b0;
    strobe_patterns[int'(strobe)]++;
    if (addr == CtrlAddr && chip_config.master) begin
      ext_busy_noise = 1'b0;
      ext_busy = 1'b0;
      master_written = 1'b1;
    end
    apb_write(addr, data, strobe);
    model.configure(config_merge(model.configuration, addr, word));
  endtask

  task automatic config_check(string what);
    foreach (ConfigAddr[i]) begin
      logic [ApbDataW-1:0] value;
      logic [ApbDataW-1:0] expected = config_word(chip_config, ConfigAddr[i]);
      apb_read(ConfigAddr[i], value);
      if (value !== expected)
        fail("host", model.now, $sformatf(
             "%s: %03x reads %08x, the configuration record gives %08x",
             what,
             ConfigAddr[i],
             value,
             expected
             ));
    end
  endtask

  // Programs every configuration register and reads all of them back. No coincidence may be in
  // flight, so a change of mode takes effect at once.
  task automatic program_config(tb_config_t value);
    accept_quiet();
    chip_config = value;
    foreach (ConfigAddr[i]) config_write(ConfigAddr[i]);
    model.master = chip_config.master;
    config_check("programmed configuration");
    if (!master_written) ext_busy_noise = 1'b1;
  endtask

  // Programs L, W and the late limit, away from any accept.
  task automatic set_trigger(int latency, int window, int late_limit);
    logic [ApbDataW-1:0] readback;
    accept_quiet();
    chip_config.latency = latency;
    chip_config.window = window;
    chip_config.late_limit = late_limit;
    config_write(TriggerAddr);
    apb_read(TriggerAddr, readback);
    if (readback != config_word(chip_config, TriggerAddr))
      fail("host", model.now, $sformatf(
           "trigger register reads %08x after writing %08x",
           readback,
           config_word(
               chip_config, TriggerAddr
           )
           ));
  endtask

  // Reset for 1 to twice the given number of cycles, or from shortest cycles on, asserted at any time
  // within a cycle. The release comes between a rising and a falling edge, so the caller goes on at
  // the falling edge before the first cycle out of reset, as with a release at that edge.
  task automatic reset_chip(int length, int shortest = 1);
    int low_cycles = pulse_rng.range(shortest, 2 * length > shortest ? 2 * length : shortest);
    #(pulse_rng.range(1, ClockPeriod - 1));
    rst_n = 1'b0;
    @(negedge clk);
    cycles(low_cycles - 1);
    #(pulse_rng.range(ClockPeriod / 2 + 1, ClockPeriod - 1));
    rst_n = 1'b1;
    @(negedge clk);
    reset_lengths.push_back(low_cycles);
    chip_config = reset_config();
    u_matrix.clear_golden();
    foreach (region_free[r]) region_free[r] = 0;
  endtask

  task automatic wait_open();
    while (!model.ports_open) @(negedge clk);
  endtask

  // Waits until the window of an accept from now on lies after the quarantine.
  task automatic wait_live();
    wait_open();
    until_bin(model.base_high + model.quarantine + model.latency + model.window + 2);
  endtask

  // A sync high for 2 to 6 cycles and low for 2 to 6 after it, unless the caller fixes either.
  task automatic sync_pulse(int high = 0, int low = 0);
    if (high == 0) high = pulse_rng.range(PulseMin, 6);
    if (low == 0) low = pulse_rng.range(PulseMin, 6);
    sync_in = 1'b1;
    cycles(high);
    sync_in = 1'b0;
    cycles(low);
    sync_high_cycles[high]++;
  endtask

  // Compares the chip's counters with the model after a drain. Where the model leaves an outcome open,
  // a range is accepted.
  task automatic check_counters();
    logic [ApbDataW-1:0] value[NumCounters];
    longint open_hits = model.counted[FateCandidate] - model.counted_must;
    longint sum;
    for (int i = 0; i < NumCounters; i++) apb_read(CntHitStoredAddr + 12'(4 * i), value[i]);
    sum = longint'(value[CntHitStored]) + value[CntHitOverflow] + value[CntHitLate] + value[CntHitMasked];
    if (value[CntHitStored] < model.counted_must || value[CntHitStored] > model.counted[FateCandidate])
      fail("counters", model.now, $sformatf(
           "stored hits %0d, model %0d to %0d",
           value[CntHitStored],
           model.counted_must,
           model.counted[FateCandidate]
           ));
    if (value[CntHitOverflow] < model.counted[FateOverflow] ||
        value[CntHitOverflow] > model.counted[FateOverflow] + open_hits)
      fail("counters", model.now, $sformatf(
           "overflow drops %0d, model %0d to %0d",
           value[CntHitOverflow],
           model.counted[FateOverflow],
           model.counted[FateOverflow] + open_hits
           ));
    if (value[CntHitLate] < model.counted[FateLate] + model.counted[FateBeyond] ||
        value[CntHitLate] > model.counted[FateLate] + model.counted[FateBeyond] + open_hits)
      fail("counters", model.now, $sformatf(
           "late hits %0d, model %0d to %0d",
           value[CntHitLate],
           model.counted[FateLate] + model.counted[FateBeyond],
           model.counted[FateLate] + model.counted[FateBeyond] + open_hits
           ));
    if (value[CntHitMasked] < model.counted[FateMasked] ||
        value[CntHitMasked] > model.counted[FateMasked] + model.counted_maybe_masked || sum != model.counted_transfers)
      fail("counters", model.now, $sformatf(
           "masked hits %0d (model %0d), all hits %0d (model %0d)",
           value[CntHitMasked],
           model.counted[FateMasked],
           sum,
           model.counted_transfers
           ));
    if (value[CntAccept] != model.counted_accepts || value[CntFrame] != model.counted_frames ||
        value[CntSkipped] != model.counted_skipped)
      fail("counters", model.now, $sformatf(
           "accepts %0d, frames %0d, skipped %0d; model %0d, %0d, %0d",
           value[CntAccept],
           value[CntFrame],
           value[CntSkipped],
           model.counted_accepts,
           model.counted_frames,
           model.counted_skipped
           ));
    if (expected_vetoes >= 0 && value[CntVeto] != expected_vetoes)
      fail("counters", model.now, $sformatf(
           "%0d vetoed coincidences counted, %0d expected", value[CntVeto], expected_vetoes));
    if (value[CntEccUncorrectable] != 0 || value[CntTmr] != 0)
      fail("counters", model.now, $sformatf(
           "%0d uncorrectable ECC errors and %0d TMR corrections without upsets",
           value[CntEccUncorrectable],
           value[CntTmr]
           ));
    $display(
        "  counters: stored %0d, overflow %0d, late %0d, masked %0d, accepts %0d, frames %0d, skipped %0d",
        value[CntHitStored], value[CntHitOverflow], value[CntHitLate], value[CntHitMasked],
        value[CntAccept], value[CntFrame], value[CntSkipped]);
  endtask

  // Stops new traffic and waits until every accept has its frame and the link is idle.
  task automatic drain();
    longint quiet_from;
    u_matrix.quiet();
    while (accept_plan.size() > 0 || accept_hold > 0) @(negedge clk);
    while (u_matrix.waiting() > 0) @(negedge clk);
    cycles(BinCycles * (Horizon + 8));
    while (!model.idle()) @(negedge clk);
    quiet_from = model.link_words;
    cycles(1000);
    if (model.link_words != quiet_from)
      fail("link", model.now, $sformatf(
           "%0d link words after every frame was out", model.link_words - quiet_from));
    check_counters();
  endtask

  // CLUSTERS IN WINDOWS
  // The clusters are what fill the buffers, the hold entries and the sorter, so a target-1 run needs
  // half the clusters that its length gives on average at the rate of accepts aimed at them, and at
  // least one, in the windows of framed events.
  localparam longint ClusterStep = 20_000;
  localparam longint DrainReserve = 100_000;
  longint clusters_aimed;
  int clusters_wanted;
  longint cluster_extension;

  function automatic int clusters_needed(longint length, real aimed_rate);
    int half = int'(0.5 * aimed_rate * real'(length) / CyclesPerSecond);
    return half < 1 ? 1 : half;
  endfunction

  // A run that has aimed accepts at fewer clusters than it needs goes on at the same rates, while
  // the cycle limit leaves room to drain.
  function automatic bit clusters_short();
    return clusters_aimed < clusters_wanted && current() + ClusterStep + DrainReserve < cycle_limit;
  endfunction

  function automatic void check_clusters();
    $display(
        "  clusters: %0d drawn, %0d with an accept aimed at them, %0d in windows of framed events (%0d hits in their bins), %0d needed, run extended by %0d cycles",
        model.clusters, clusters_aimed, model.clusters_in_window, model.cluster_bin_hits,
        clusters_wanted, cluster_extension);
    if (model.clusters_in_window < clusters_wanted)
      fail("test", model.now, $sformatf(
           "%0d clusters in windows of framed events, %0d needed",
           model.clusters_in_window,
           clusters_wanted
           ));
  endfunction

  // TRAFFIC
  // Poisson triggers and clusters. A share of the triggers comes from the clusters.
  task automatic traffic(longint length, real trigger_rate, real cluster_rate, int cluster_size,
                         real correlated);
    longint stop = current() + length;
    real trigger_per_cycle = trigger_rate / CyclesPerSecond;
    real cluster_per_cycle = cluster_rate / CyclesPerSecond;
    while (current() < stop) begin
      @(negedge clk);
      if (rng.chance(trigger_per_cycle * (1.0 - correlated))) plan_accept(current() + 1);
      if (rng.chance(cluster_per_cycle)) begin
        longint cluster_abs;
        int cluster_phase;
        // The matrix stamps a cluster with the bin of the cycle that requests it, not the next one.
        model.predict(current(), cluster_abs, cluster_phase);
        u_matrix.cluster(cluster_size, rng.below(NumCols), rng.below(NumRows));
        model.note_cluster(cluster_abs);
        // half of the cluster triggers put the cluster in the oldest window bin, the rest anywhere
        if (rng.chance(correlated * trigger_rate / (cluster_rate > 0.0 ? cluster_rate : 1.0))) begin
          plan_accept_in_bin(cluster_abs + (rng.chance(0.5) ? model.window - 1 : rng.below(
                             model.window)) + model.latency, rng.below(BinCycles));
          clusters_aimed++;
        end
      end
    end
  endtask

  // TESTS
  task automatic test_smoke();
    longint base;
    longint at;
    u_serdes.set_ready(100, 8);
    program_config(base_config());
    wait_live();
    base = model.abs_bin + 4;
    at   = model.cycle_of(base + 3, 0);
    for (int i = 0; i < 12; i++)
      void'(send(rng.below(NumCols), rng.below(NumRows), base + i % 4, rng.below(64), at + 3 * i));
    plan_accept_in_bin(base + 3 + model.latency, 2);
    drain();
    if (model.frames != 1 || model.frame_hits != 12)
      fail("test", model.now, $sformatf(
           "expected one frame of 12 hits, got %0d frames with %0d hits",
           model.frames,
           model.frame_hits
           ));
  endtask

  task automatic test_random_traffic();
    u_matrix.set_traffic(20.0e6, 40, 1.0e-3, 0.2);
    u_matrix.set_upsets(2.0e4);
    u_matrix.add_hot_pixel(17, 200, 2.0e5);
    u_matrix.add_hot_pixel(140, 3, 2.0e5);
    u_layers.set_noise(2.0e5);
    u_serdes.set_ready(50, 8);
    program_config(base_config());
    wait_live();
    for (int part = 0; part < 4; part++) begin
      traffic(40000, 4.0e4, 1.0e4, 200, 0.25);
      u_serdes.stall(rng.range(200, 2000));
    end
    drain();
  endtask

  // Windows whose bins run across the Gray wrap from 255 to 0.
  task automatic test_gray_wrap();
    u_matrix.set_traffic(10.0e6, 40, 0.0, 0.0);
    u_serdes.set_ready(80, 4);
    program_config(base_config());
    wait_live();
    for (int turn = 0; turn < 3; turn++) begin
      longint wrap_abs = model.abs_bin + ((256 - model.bin) & 8'hFF) + 256 * (turn == 0 && model.bin > 200);
      longint end_abs = wrap_abs + turn;  // E at bin 0, 1 or 2
      until_bin(wrap_abs - 3);
      for (int k = 0; k < model.window; k++)
      for (int i = 0; i < 6; i++)
      void'(send(
          rng.below(
              NumCols
          ),
          rng.below(
              NumRows
          ),
          end_abs - k,
          rng.below(
              64
          ),
          model.cycle_of(
              end_abs - k + 2, 0
          ) + 4 * i,
          1'b0
      ));
      until_bin(end_abs - 3);
      u_matrix.cluster(80, 128, 128);
      plan_accept_in_bin(end_abs + model.latency, turn);
      plan_accept_in_bin(end_abs + 1 + model.latency, 7);
      until_bin(end_abs + model.latency + 20);
    end
    drain();
  endtask

  // Accepts in the cycles around the tick at which a window bin of the previous event expires.
  task automatic test_accept_expiry();
    u_matrix.set_traffic(5.0e6, 40, 0.0, 0.0);
    u_serdes.set_ready(100, 2);
    program_config(base_config(100, 8, 50));
    wait_live();
    for (int offset = -4; offset <= 4; offset++) begin
      longint oldest;
      int unused_phase;
      model.predict(current() + 1, oldest, unused_phase);
      u_matrix.cluster(200, rng.range(40, 215), rng.range(40, 215));
      plan_accept_in_bin(oldest + 7 + model.latency, 3);
      // the oldest bin leaves the horizon at the tick into oldest + 128, the accept reaches the queue
      // about 3 cycles after accept_i is sampled
      plan_accept(model.cycle_of(oldest + Horizon, 0) + offset - 3);
      until_bin(oldest + Horizon + 30);
    end
    drain();
    // At most eight bins need a hold at any time and the derandomizer never fills, so nothing may be
    // truncated here.
    if (model.truncated_bins != 0)
      fail("test", model.now, $sformatf(
           "%0d window bins truncated with hold entries free", model.truncated_bins));
  endtask

  task automatic test_overlap();
    u_matrix.set_traffic(20.0e6, 40, 0.0, 0.1);
    u_serdes.set_ready(90, 8);
    program_config(base_config());
    wait_live();
    for (int spacing = 1; spacing <= 4; spacing++) begin
      longint end_abs = model.abs_bin + 3;
      u_matrix.cluster(150, rng.range(30, 225), rng.range(30, 225));
      until_bin(end_abs - 1);
      u_matrix.cluster(150, rng.range(30, 225), rng.range(30, 225));
      plan_accept_in_bin(end_abs + model.latency, 1);
      plan_accept_in_bin(end_abs + spacing + model.latency, 5);
      if (spacing == 2) plan_accept_in_bin(end_abs + spacing + model.latency, 7);
      until_bin(end_abs + model.latency + 40);
    end
    drain();
  endtask

  // The link stops while big frames arrive, so the derandomizer fills with triggers queued.
  task automatic test_derand_full();
    u_matrix.set_traffic(10.0e6, 40, 0.0, 0.0);
    u_serdes.set_ready(100, 8);
    program_config(base_config(50, 8, 50));
    wait_live();
    u_serdes.stall(60000);
    for (int i = 0; i < 14; i++) begin
      longint cluster_abs = model.abs_bin;
      u_matrix.cluster(250, rng.range(40, 215), rng.range(40, 215));
      plan_accept_in_bin(cluster_abs + 3 + model.latency, rng.below(BinCycles));
      cycles(BinCycles * rng.range(12, 30));
    end
    for (int i = 0; i < 10; i++) begin
      plan_accept(current() + 1);
      cycles(BinCycles * 4);
    end
    until_cycle(current() + 30000);
    if (!busy_seen) fail("test", model.now, "busy_o never rose with the derandomizer full");
    drain();
    if (busy) fail("test", model.now, "busy_o still high after the link drained");
  endtask

  // Queue full, then the skip records full, with accepts during and after.
  task automatic test_skip_order();
    u_matrix.set_traffic(10.0e6, 40, 0.0, 0.0);
    u_serdes.set_ready(100, 4);
    program_config(base_config(60, 4, 50));
    wait_live();
    for (int i = 0; i < 36; i++) plan_accept(current() + 2 + 5 * i);
    until_bin(model.abs_bin + 20);
    for (int i = 0; i < 60; i++) begin
      plan_accept(current() + 1);
      cycles(BinCycles * rng.range(1, 3));
    end
    drain();
    if (model.skipped_frames < 17 || model.unknown_frames < 1)
      fail("test", model.now, $sformatf(
           "only %0d skipped frames, %0d with window unknown",
           model.skipped_frames,
           model.unknown_frames
           ));
  endtask

  // Clusters in many window bins at L = 100, W = 8 use up the hold entries.
  task automatic test_hold_exhaust();
    u_matrix.set_traffic(20.0e6, 40, 0.0, 0.0);
    u_serdes.set_ready(100, 4);
    program_config(base_config(100, 8, 50));
    wait_live();
    for (int round = 0; round < 3; round++) begin
      longint first_abs = model.abs_bin + 2;
      for (int i = 0; i < 12; i++) begin
        until_bin(first_abs + i);
        u_matrix.cluster(120, rng.range(20, 235), rng.range(20, 235));
      end
      for (int i = 0; i < 6; i++)
      plan_accept_in_bin(first_abs + 7 + 2 * i + model.latency, rng.below(BinCycles));
      until_bin(first_abs + model.latency + 200);
    end
    drain();
    if (model.held_peak < HoldDepth)
      fail("test", model.now, $sformatf(
           "hold candidates peaked at %0d, the stimulus missed exhaustion", model.held_peak));
  endtask

  // The link stops for far longer than 256 bins with events queued behind a full derandomizer.
  task automatic test_link_stall();
    u_matrix.set_traffic(20.0e6, 40, 0.0, 0.0);
    u_serdes.set_ready(100, 8);
    program_config(base_config());
    wait_live();
    u_serdes.stall(40000);
    for (int i = 0; i < 12; i++) begin
      longint cluster_abs = model.abs_bin;
      u_matrix.cluster(250, rng.range(40, 215), rng.range(40, 215));
      plan_accept_in_bin(cluster_abs + rng.below(model.window) + model.latency, rng.below(BinCycles
                         ));
      cycles(BinCycles * rng.range(20, 60));
    end
    for (int i = 0; i < 8; i++) begin
      plan_accept(current() + 1);
      cycles(BinCycles * rng.range(100, 400));
    end
    drain();
  endtask

  // Sync with events pending, hits stamped before the sync, and windows in the quarantine.
  task automatic test_sync_traffic();
    longint sync_abs;
    u_matrix.set_traffic(20.0e6, 40, 0.0, 0.0);
    u_serdes.set_ready(70, 8);
    program_config(base_config());
    wait_live();
    for (int round = 0; round < 3; round++) begin
      longint old_abs;
      int unused_phase;
      traffic(20000, 5.0e4, 1.0e4, 150, 0.5);
      accept_plan.delete();
      model.predict(current() + 1, old_abs, unused_phase);
      u_matrix.cluster(200, rng.range(40, 215), rng.range(40, 215));
      plan_accept_in_bin(old_abs + 2 + model.latency, 0);
      until_bin(old_abs + 2 + model.latency + 10 + 5 * round);

      // hits stamped in the old time base and delivered after the sync, behind the background hits
      // that hold their ports
      for (int i = 0; i < NumRegions; i++) begin
        void'(send(i * RegionCols + 5, 7 * i, model.abs_bin - 2, 9, current() + 40 + 2 * i, 1'b0));
        void'(send(i * RegionCols + 6, 7 * i, model.abs_bin - 1, 9, current() + 90 + 2 * i, 1'b0));
      end
      while (accept_hold > 0 || accept_gap > 0 || current() - model.last_accept_cycle < 12)
      @(negedge clk);
      // the second round has two syncs at the minimum spacing
      if (round == 1) sync_pulse(PulseMin, PulseMin);
      sync_pulse();
      sync_abs = model.abs_bin;

      // windows before the sync, inside the quarantine, and just after it
      plan_accept_in_bin(sync_abs + 30, 4);
      plan_accept_in_bin(sync_abs + model.late_limit + model.latency - 2, 4);
      plan_accept_in_bin(sync_abs + model.late_limit + model.latency + 8, 4);
      until_bin(sync_abs + 200);
    end
    drain();
  endtask

  // Reset in mid-traffic, with a hit and an APB read offered in the first cycle after the reset, and a
  // golden mask read during the mask initialization.
  task automatic test_reset_traffic();
    logic [ApbDataW-1:0] value;
    status_reg_t status;
    bit error;
    longint release_cycle;
    longint answered;
    tb_config_t setup = base_config();
    u_matrix.set_traffic(20.0e6, 40, 1.0e-3, 0.0);
    u_serdes.set_ready(60, 8);
    program_config(setup);
    wait_live();
    for (int round = 0; round < 3; round++) begin
      traffic(12000 + 4000 * round, 2.0e5, 5.0e4, 150, 0.5);
      accept_plan.delete();
      while (accept_hold > 0 || accept_gap > 0) @(negedge clk);
      reset_chip(10 + 7 * round);
      release_cycle = current();
      for (int c = 0; c < NumCols; c += RegionCols)
      u_matrix.inject(c + round, 3, int'(model.bin), 5, current(), 1'b0);

      // Register reads wait only for the reset synchronizer.
      u_apb.read(ThrottleAddr, value, error);
      answered = model.now;
      if (error || value != ThrottleReset)
        fail("host", model.now, $sformatf(
             "first read after reset gives THROTTLE %08x, error %0d", value, error));
      if (answered - release_cycle > ResetSyncCycles + 1)
        fail("host", model.now, $sformatf(
             "register read answered %0d cycles after reset release", answered - release_cycle));
      u_apb.read(StatusAddr, status, error);
      if (error || status.init_done || model.ports_open)
        fail("host", model.now, $sformatf(
             "STATUS reads %08x, error %0d, during the mask initialization", status, error));
      config_check("after reset");
      program_config(setup);

      // A golden mask read is answered only after the initialization.
      u_apb.read(MaskDataAddr, value, error);
      if (error || value != 0)
        fail("host", model.now, $sformatf(
             "golden mask word 0 reads %08x, error %0d, after reset", value, error));
      if (model.now - release_cycle < InitCycles)
        fail("host", model.now, $sformatf(
             "MASK_DATA read answered %0d cycles after reset release, before the mask was initialized",
             model.now - release_cycle
             ));
      apb_read(StatusAddr, status);
      if (!status.init_done)
        fail("host", model.now, "STATUS.init_done low after a golden mask access was answered");
      $display("  reset %0d: register read after %0d cycles, MASK_DATA read after %0d cycles",
               round, answered - release_cycle, model.now - release_cycle);
      wait_live();
      cycles(2000);
    end
    traffic(12000, 2.0e5, 5.0e4, 150, 0.5);
    drain();
  endtask

  // Hits whose list-write cycle falls just before or after the close and the expiry ticks.
  task automatic test_late_ages();
    u_serdes.set_ready(100, 2);
    program_config(base_config(40, 1, 50));
    wait_live();
    for (int round = 0; round < 4; round++) begin
      longint e = model.abs_bin + 4;
      longint f;
      longint g;
      // list-write ages 49 to 51 around the close of the event that reads bin e
      // Phase 3 at age 51 is a transfer in the last cycle of bin e + 50.
      plan_accept_in_bin(e + model.latency, 3);
      for (int age = 49; age <= 51; age++)
      for (int phase = 0; phase < BinCycles; phase += (phase == 0) ? 3 : 4)
      void'(send(
          (age - 49) * 96 + phase * 3 + round,
          10 + age + round,
          e,
          1 + phase,
          model.cycle_of(
              e + age, phase) - CapLatency
      ));
      // ages 126 to 128 at the list write, for bins f (late flag due) and g (beyond, no flag)
      f = e + 2;
      g = e + 3;
      plan_accept_in_bin(f + model.latency, 0);
      plan_accept_in_bin(g + model.latency, 6);
      void'(send(40 + round, 50, f, 2, model.cycle_of(f + 127, BinCycles - 1) - CapLatency));
      void'(send(200 + round, 60, g, 3, model.cycle_of(g + 128, 0) - CapLatency));
      void'(send(72 + round, 70, f + 8, 4, model.cycle_of(f + 8 + 126, 3) - CapLatency));
      plan_accept_in_bin(f + 8 + model.latency, 2);
      until_bin(g + Horizon + 20);
    end
    drain();
    if (model.fate_count[FateCandidate] != 24 || model.fate_count[FateLate] != 20 ||
        model.fate_count[FateBeyond] != 4)
      fail("test", model.now, "directed hits did not reach the intended ages");
  endtask

  // The late limit is raised after the event was read.
  task automatic test_late_limit_change();
    u_serdes.set_ready(100, 2);
    program_config(base_config(30, 1, 25));
    for (int round = 0; round < 3; round++) begin
      longint e;
      set_trigger(30, 1, 25);
      wait_live();
      e = model.abs_bin + 2;
      void'(send(33 + round, 44, e, 7, model.cycle_of(e + 3, 2)));
      plan_accept_in_bin(e + 30, 4);
      until_bin(e + 33);
      set_trigger(30, 1, 100);
      void'(send(90 + round, 45, e, 8, model.cycle_of(e + 40, 1) - CapLatency));
      void'(send(170 + round, 46, e, 9, model.cycle_of(e + 60, 5) - CapLatency));
      until_bin(e + Horizon + 20);
    end
    drain();
  endtask

  // Several hits of one bin per region arrive in falling column order.
  task automatic test_reverse_columns();
    u_serdes.set_ready(100, 4);
    program_config(base_config());
    wait_live();
    for (int round = 0; round < 4; round++) begin
      longint end_abs = model.abs_bin + 4;
      longint at = model.cycle_of(end_abs + 1, 0);
      for (int k = 0; k < model.window; k++)
      for (int r = 0; r < NumRegions; r++)
      for (int i = 0; i < 5; i++) begin
        int col = r * RegionCols + 31 - 6 * i - rng.below(2);
        void'(send(col, 10 * i + k, end_abs - k, i, at));
        if (i == 2) void'(send(col, 10 * i + k + 1, end_abs - k, i + 40, at));
      end
      plan_accept_in_bin(end_abs + model.latency, 0);
      until_bin(end_abs + model.latency + 20);
    end
    drain();
  endtask

  // One region receives 256 hits in live bins, then more, which must be dropped with a truncated flag.
  task automatic test_buffer_full();
    longint first_abs;
    longint last_abs;
    int last_phase;
    longint at;
    u_serdes.set_ready(100, 4);
    program_config(base_config());
    wait_live();
    for (int round = 0; round < 2; round++) begin
      int region = 3 + round;
      first_abs = model.abs_bin + 1;
      at = model.cycle_of(first_abs, 0);
      for (int i = 0; i < BufDepth + 24; i++) begin
        longint stamp_abs;
        int unused_phase;
        model.predict(at, stamp_abs, unused_phase);
        at = send(region * RegionCols + i % RegionCols, i / RegionCols, stamp_abs, i % 64, at) + 2;
      end
      model.predict(at, last_abs, last_phase);
      // windows over the first bins, the bins where the buffer fills up and the dropped hits
      plan_accept_in_bin(first_abs + 3 + model.latency, 1);
      plan_accept_in_bin(last_abs - 8 + model.latency, 1);
      plan_accept_in_bin(last_abs - 4 + model.latency, 1);
      plan_accept_in_bin(last_abs + model.latency, 1);
      until_bin(last_abs + Horizon + 10);
    end
    drain();
    if (model.fate_count[FateOverflow] < 40)
      fail("test", model.now, $sformatf(
           "only %0d hits met a full buffer", model.fate_count[FateOverflow]));
  endtask

  // A coincidence of the needed layers from a random first layer; returns the cycle of its accept_o.
  function automatic longint coincidence(longint at, int latency, bit vetoed = 1'b0, int first = -1,
                                         int count = 4);
    longint edge_cycle;
    if (first < 0) first = rng.range(0, NumLayers - 4);
    edge_cycle = u_layers.particle(first, count, at, 3);
    void'(send(
        rng.below(
            NumCols
        ),
        rng.below(
            NumRows
        ),
        model.abs_bin + (edge_cycle - current()) / BinCycles + 1,
        rng.below(
            64
        ),
        edge_cycle + 2 * BinCycles,
        1'b0
    ));
    if (!vetoed) model.expect_master(edge_cycle + BinCycles * latency, latency);
    return edge_cycle + BinCycles * latency;
  endfunction

  // Master mode with accept_o exactly 8L cycles after the completing layer edge, and latency changes
  // with a coincidence in flight.
  task automatic test_master_latency();
    int latencies[4] = '{25, 50, 100, 73};
    longint accept_cycle;
    u_serdes.set_ready(100, 4);
    program_config(master_config(latencies[0], 4, 50));
    wait_live();
    expected_vetoes = 0;
    foreach (latencies[i]) begin
      set_trigger(latencies[i], 4, 50);
      for (int j = 0; j < 3; j++) begin
        accept_cycle = coincidence(current() + 20 + rng.below(BinCycles), latencies[i]);
        until_cycle(accept_cycle + 40 + rng.below(BinCycles));
      end
    end

    // a change from 50 to 25 and from 25 to 100 while a coincidence is in flight
    set_trigger(50, 4, 50);
    accept_cycle = coincidence(current() + 20, 50);
    cycles(100);
    set_trigger(25, 4, 50);
    void'(coincidence(current() + 20, 25, 1'b1));
    expected_vetoes++;
    until_cycle(accept_cycle + 40);
    accept_cycle = coincidence(current() + 20, 25);
    cycles(60);
    set_trigger(100, 4, 50);
    void'(coincidence(current() + 20, 100, 1'b1));
    expected_vetoes++;
    until_cycle(accept_cycle + 40);
    accept_cycle = coincidence(current() + 20, 100);
    until_cycle(accept_cycle + 40);
    drain();
  endtask

  // MASTER MODE VETOES
  task automatic set_coinc(int stretch, int layers, int dead_time);
    logic [ApbDataW-1:0] readback;
    chip_config.stretch = stretch;
    chip_config.layers = layers;
    chip_config.dead_time = dead_time;
    config_write(CoincAddr);
    apb_read(CoincAddr, readback);
    if (readback != config_word(chip_config, CoincAddr))
      fail("host", model.now, $sformatf(
           "coincidence register reads %08x after writing %08x",
           readback,
           config_word(
               chip_config, CoincAddr
           )
           ));
  endtask

  task automatic check_vetoes(string phase);
    logic [ApbDataW-1:0] value;
    cycles(16);
    apb_read(CntVetoAddr, value);
    if (value != expected_vetoes)
      fail("trigger", model.now, $sformatf(
           "%s: %0d vetoed coincidences counted, %0d expected", phase, value, expected_vetoes));
  endtask

  // Three layers whose last edge falls in the given cycle. The layer lines must be set to 2-cycle pulses
  // without jitter, so the run of three rises exactly 2 cycles after the first line of a group with
  // cable delays 0 to 2 or 1 to 3.
  function automatic longint coincidence_at(longint edge_cycle, bit vetoed);
    int first = 4 * rng.below(NumLayers / 4) + rng.below(2);
    longint accept_cycle = coincidence(edge_cycle - first % 4 - 2, model.latency, vetoed, first, 3);
    if (accept_cycle != edge_cycle + BinCycles * model.latency)
      fail("stimulus", model.now, "layer edges did not come in the planned cycle");
    if (vetoed) expected_vetoes++;
    return edge_cycle;
  endfunction

  // Fails the stimulus unless busy_o stays high around the edge of a coincidence.
  task automatic hold_busy(longint edge_cycle);
    until_cycle(edge_cycle - 8);
    repeat (16) begin
      if (!busy) fail("stimulus", model.now, "busy_o fell around a coincidence meant to be vetoed");
      @(negedge clk);
    end
  endtask

  // Coincidences in the dead time, while busy_o is high and while ext_busy_i is high.
  task automatic test_master_veto();
    int dead_times[4] = '{8, 57, 300, 1023};
    longint edge_cycle;
    longint wait_limit;
    tb_config_t setup = master_config(25, 2, 50);
    u_serdes.set_ready(100, 4);
    u_layers.set_shape(2, 2, 0);
    setup.stretch = 4;
    setup.dead_time = dead_times[0];
    program_config(setup);
    wait_live();
    expected_vetoes = 0;

    // DEAD TIME
    // A vetoed coincidence does not restart the dead time, so the one after it is taken.
    foreach (dead_times[i]) begin
      int dead = dead_times[i];
      set_coinc(4, 3, dead);
      edge_cycle = coincidence_at(current() + 20, 1'b0);
      if (dead >= 16) void'(coincidence_at(edge_cycle + dead / 2, 1'b1));
      void'(coincidence_at(edge_cycle + dead - 1, 1'b1));
      until_cycle(edge_cycle + dead + BinCycles * model.latency + 40);

      edge_cycle = coincidence_at(current() + 20, 1'b0);
      if (dead >= 16) void'(coincidence_at(edge_cycle + dead / 2, 1'b1));
      edge_cycle = coincidence_at(edge_cycle + dead + 1, 1'b0);
      until_cycle(edge_cycle + dead + BinCycles * model.latency + 40);
      check_vetoes($sformatf("dead time %0d", dead));
    end

    // BUSY
    set_coinc(4, 3, 8);
    for (int i = 0; i <= QueueBusy; i++) edge_cycle = coincidence_at(current() + 20 + 24 * i, 1'b0);
    wait_limit = current() + 2000;
    while (!busy && current() < wait_limit) @(negedge clk);
    if (!busy) fail("test", model.now, "busy_o did not rise with 13 events queued");
    for (int i = 0; i < 2; i++) begin
      cycles(16);
      edge_cycle = coincidence_at(current() + 20, 1'b1);
      hold_busy(edge_cycle);
    end
    while (busy) @(negedge clk);
    cycles(100);
    edge_cycle = coincidence_at(current() + 20, 1'b0);
    until_cycle(edge_cycle + BinCycles * model.latency + 40);
    check_vetoes("busy");

    // EXTERNAL BUSY
    // The first coincidence is taken before ext_busy_i rises and its accept must still leave.
    edge_cycle = coincidence_at(current() + 20, 1'b0);
    until_cycle(edge_cycle + 40);
    ext_busy = 1'b1;
    cycles(20);
    void'(coincidence_at(current() + 20, 1'b1));
    void'(coincidence_at(current() + 80, 1'b1));
    until_cycle(edge_cycle + BinCycles * model.latency + 40);
    ext_busy = 1'b0;
    cycles(20);
    edge_cycle = coincidence_at(current() + 20, 1'b0);
    until_cycle(edge_cycle + BinCycles * model.latency + 40);
    check_vetoes("external busy");
    drain();
  endtask

  // FAST-OR COLUMN MASK AND THROTTLE
  // Reads the throttled status and compares every column the model is sure of.
  task automatic check_throttled(int hot, ref int known, ref int hot_set, ref int hot_clear);
    for (int i = 0; i < ThrottledCount; i++) begin
      logic [31:0] sure_before = model.throttled_sure_now[32*i+:32];
      logic [31:0] maybe_before = model.throttled_maybe_now[32*i+:32];
      logic [31:0] value;
      apb_read(ThrottledAddr + 12'(4 * i), value);
      for (int b = 0; b < 32; b++) begin
        int col = 32 * i + b;
        bit sure = model.throttled_sure_now[col];
        if (model.col_masked[col] || sure != model.throttled_maybe_now[col] ||
            sure_before[b] != sure || maybe_before[b] != sure)
          continue;
        known++;
        if (col == hot) begin
          if (sure) hot_set++;
          else hot_clear++;
        end
        if (value[b] != sure)
          fail("throttle", model.now, $sformatf(
               "THROTTLED shows column %0d as %0d, the model has %0d", col, value[b], sure));
      end
    end
  endtask

  task automatic test_fastor_mask();
    localparam int Interval = 800;
    localparam int Count = 8;
    tb_config_t setup = base_config();
    logic [ApbDataW-1:0] value;
    int hot = 200;
    int known = 0;
    int hot_set = 0;
    int hot_clear = 0;
    int warm = 0;
    longint excluded_before;
    longint sample_cycle;
    longint wait_limit;
    column_rng = new(longint'(seed) * 11 + 5);
    u_serdes.set_ready(100, 4);
    setup.throttle_enable = 1'b0;
    setup.throttle_interval = Interval;
    setup.throttle_count = Count;
    program_config(setup);
    wait_open();

    // COLUMN MASK
    // About a quarter of the columns and one whole region are masked in each round.
    for (int round = 0; round < 2; round++) begin
      for (int i = 0; i < ColMaskCount; i++) begin
        logic [31:0] mask = 32'(rng.next()) & 32'(rng.next());
        if (i == 5 - 3 * round) mask = '1;
        chip_config.col_mask[32*i+:32] = mask;
        config_write(ColMaskAddr + 12'(4 * i));
        apb_read(ColMaskAddr + 12'(4 * i), value);
        if (value != mask)
          fail("host", model.now, $sformatf(
               "COL_MASK%0d reads %08x after writing %08x", i, value, mask));
      end
      excluded_before = model.or_excluded_cycles;
      foreach (column_rate[c]) column_rate[c] = 0.1 / NumCols;
      column_activity = 1'b1;
      cycles(6000);
      $display("  column mask round %0d: %0d cycles with masked columns alone active", round,
               model.or_excluded_cycles - excluded_before);
      if (model.or_excluded_cycles - excluded_before < 100)
        fail("test", model.now, $sformatf(
             "only %0d cycles with masked columns alone active",
             model.or_excluded_cycles - excluded_before
             ));
    end

    // THROTTLE INTERVAL PHASE
    // The lines rest for two intervals so that no count from before the enable remains.
    column_activity = 1'b0;
    foreach (column_rate[c]) column_rate[c] = 0.0;
    for (int i = 0; i < ColMaskCount; i++) begin
      chip_config.col_mask[32*i+:32] = i == 3 ? 32'h0000_FFFF : '0;
      config_write(ColMaskAddr + 12'(4 * i));
    end
    cycles(2 * Interval + 200);
    chip_config.throttle_enable = 1'b1;
    config_write(CtrlAddr);
    column_period[hot] = 20;
    column_activity = 1'b1;
    wait_limit = current() + 3 * Interval;
    do begin
      sample_cycle = current();
      apb_read(ThrottledAddr + 12'(4 * (hot / 32)), value);
      if (current() > wait_limit) begin
        fail("throttle", model.now, $sformatf(
             "column %0d with %0d edges per interval never shown as throttled", hot, Interval / 20
             ));
        break;
      end
    end while (!value[hot%32]);
    model.set_throttle_phase(sample_cycle);
    $display("  throttle: column %0d first shown throttled in cycle %0d", hot, sample_cycle);

    // THROTTLE DECISIONS
    // Warm columns average the count per interval, so they cross it in either direction.
    while (warm < 12) begin
      int col = rng.below(NumCols);
      if (col == hot || col / 16 == 6 || column_rate[col] > 0.0) continue;
      column_rate[col] = real'(Count) / real'(Interval);
      warm++;
    end
    for (int col = 0; col < NumCols; col++) begin
      if (col / 16 == 6) column_rate[col] = 0.01;
      else if (column_rate[col] == 0.0 && col != hot) column_rate[col] = 0.03 / NumCols;
    end
    excluded_before = model.or_excluded_cycles;
    for (int i = 0; i < 40; i++) begin
      cycles(100 + rng.below(40));
      check_throttled(hot, known, hot_set, hot_clear);
    end
    column_period[hot] = 0;
    for (int i = 0; i < 30; i++) begin
      cycles(100 + rng.below(40));
      check_throttled(hot, known, hot_set, hot_clear);
    end
    column_activity = 1'b0;
    $display(
        "  throttle: %0d column states compared, hot column throttled %0d and free %0d times, %0d cycles with removed columns alone active",
        known, hot_set, hot_clear, model.or_excluded_cycles - excluded_before);
    if (hot_set < 10 || hot_clear < 5)
      fail("test", model.now, "the hot column was not seen both throttled and free");
    if (model.or_excluded_cycles - excluded_before < 100)
      fail("test", model.now, $sformatf(
           "only %0d cycles with removed columns alone active",
           model.or_excluded_cycles - excluded_before
           ));
    drain();
  endtask

  // Writes one pixel's bit of the golden mask through MASK_SELECT and MASK_DATA.
  task automatic mask_pixel(int col, int row, bit value);
    mask_select_reg_t select = '0;
    logic [ApbDataW-1:0] word;
    select.region = 3'(col / RegionCols);
    select.word   = 8'((col % RegionCols) * 8 + row / 32);
    apb_write(MaskSelectAddr, select);
    apb_read(MaskDataAddr, word);
    word[row%32] = value;
    apb_write(MaskDataAddr, word);
    model.set_golden(col, row, value);
    u_matrix.set_golden(col, row, value);
    apb_read(MaskDataAddr, word);
    if (word[row%32] != value)
      fail("host", model.now, $sformatf(
           "golden mask of column %0d row %0d reads %0d", col, row, word[row%32]));
  endtask

  // Hits of a pixel masked by the host, latch upsets that let them leak, and the column reload racing
  // hits of other pixels of the same column.
  task automatic test_mask_leak();
    int col = 70;
    u_matrix.set_traffic(2.0e6, 40, 0.0, 0.0);
    u_matrix.add_hot_pixel(col, 37, 5.0e6);
    u_matrix.add_hot_pixel(col, 38, 2.0e6);
    u_matrix.add_hot_pixel(col, 200, 2.0e6);
    u_matrix.add_hot_pixel(col + 1, 37, 2.0e6);
    u_serdes.set_ready(100, 4);
    program_config(base_config());
    wait_live();
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 10; i++) plan_accept(current() + 150 + 400 * i);
      cycles(1000);
      mask_pixel(col, 37, 1'b1);
      mask_pixel(col, 201 + round, 1'b1);
      cycles(1500);
      for (int i = 0; i < 4; i++) begin
        if (u_matrix.latch_masked(col, 37)) u_matrix.upset(col, 37);
        cycles(400);
      end
      mask_pixel(col, 37, 1'b0);
      cycles(1500);
    end
    drain();
    if (model.fate_count[FateMasked] == 0)
      fail("test", model.now, "no hit leaked through a masked latch");
  endtask

  // Target 1: 20 Mhit/s Poisson, 300-hit clusters at 5 kHz, triggers at 20 kHz.
  task automatic test_target1(int latency, int window, longint length);
    clusters_wanted = clusters_needed(length, 5.0e3);
    u_matrix.set_traffic(20.0e6, 40, 0.0, 0.0);
    for (int i = 0; i < 8; i++)
      u_matrix.add_hot_pixel(rng.below(NumCols), rng.below(NumRows), 1.0e5);
    u_serdes.set_ready(90, 8);
    program_config(base_config(latency, window));
    wait_live();
    traffic(length, 2.0e4, 5.0e3, 300, 0.25);
    while (clusters_short()) begin
      traffic(ClusterStep, 2.0e4, 5.0e3, 300, 0.25);
      cluster_extension += ClusterStep;
    end
    drain();
    check_clusters();
    if (u_matrix.readout_slow != 0)
      fail("stimulus", model.now, $sformatf(
           "%0d hits took longer than 1 us to leave the matrix", u_matrix.readout_slow));
    if (model.target_fraction() < 0.999)
      fail("target", model.now, $sformatf(
           "%.4f%% of in-window hits in frames, target 99.9%%", 100.0 * model.target_fraction()));
  endtask

  // EXTRACTION PROBE
  // Times each event from its accept inside the chip to its trailer reserve word, the last word that
  // plt_match writes for its body, and tracks the hold entries in use over all regions. Skipped accepts
  // write no reserve word, so timing stops at the first one.
  longint probe_accepts[$];
  longint probe_latency[$];
  int probe_holds;
  int probe_holds_peak;
  bit probe_skipped;
  int unsigned region_holds[NumRegions];

  // The netlist of the gate-level test has no internal names, so the probe stays idle there.
`ifndef PLT_GATE
  for (genvar r = 0; r < NumRegions; r++) begin : g_hold_probe
    assign region_holds[r] = $countones(u_dut.g_region[r].u_buf.hold_valid);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      probe_accepts.delete();
    end else begin
      int holds;
      holds = 0;
      foreach (region_holds[r]) holds += region_holds[r];
      probe_holds = holds;
      if (holds > probe_holds_peak) probe_holds_peak = holds;
      if (u_dut.skipped) probe_skipped = 1'b1;
      if (u_dut.accept.valid) probe_accepts.push_back(model.now);
      if (u_dut.body_valid && u_dut.body_ready && u_dut.body.reserve && probe_accepts.size() > 0)
        probe_latency.push_back(model.now - probe_accepts.pop_front());
    end
  end
`endif

  function automatic void report_probe();
    longint low = 0;
    longint high = 0;
    foreach (probe_latency[i]) begin
      if (i == 0 || probe_latency[i] < low) low = probe_latency[i];
      if (probe_latency[i] > high) high = probe_latency[i];
    end
    if (probe_skipped)
      $display("  extraction: not timed, accepts were skipped; hold entries in use peaked at %0d",
               probe_holds_peak);
    else
      $display(
          "  extraction: %0d events, accept to last body word %0d to %0d cycles; hold entries in use peaked at %0d",
          probe_latency.size(), low, high, probe_holds_peak);
  endfunction

  function automatic string spread(int counts[int]);
    int total = 0;
    int low = 0;
    int high = 0;
    foreach (counts[width]) begin
      if (total == 0 || width < low) low = width;
      if (width > high) high = width;
      total += counts[width];
    end
    if (total == 0) return "none";
    return $sformatf("%0d, %0d to %0d cycles high", total, low, high);
  endfunction

  function automatic void report_pulses();
    int low = 0;
    int high = 0;
    int writes = 0;
    foreach (reset_lengths[i]) begin
      if (i == 0 || reset_lengths[i] < low) low = reset_lengths[i];
      if (reset_lengths[i] > high) high = reset_lengths[i];
    end
    $display("  tower pulses: scheduled accepts %s; direct accepts %s; syncs %s", spread(
             accept_high_cycles), spread(direct_high_cycles), spread(sync_high_cycles));
    foreach (strobe_patterns[pattern]) writes += strobe_patterns[pattern];
    $display("  configuration writes: %0d, with %0d strobe patterns", writes,
             strobe_patterns.size());
    if (ext_busy_rises > 0) $display("  ext_busy_i raised %0d times in slave mode", ext_busy_rises);
    if (reset_lengths.size() > 0)
      $display("  resets in the test: %0d, %0d to %0d cycles", reset_lengths.size(), low, high);
  endfunction

  // FURTHER TESTS
  // Each file of further tests runs from an initial block of its own, started by the main block for
  // a test name that it does not know. This keeps every test coroutine small enough to compile.
  longint test_length;
  bit further_start = 1'b0;
  bit trigger_done = 1'b0;
  bit trigger_found;
  bit control_done = 1'b0;
  bit control_found;
  bit gaps_done = 1'b0;
  bit gaps_found;
  bit release_done = 1'b0;
  bit release_found;
  bit limits_done = 1'b0;
  bit limits_found;

  `include "tests_trigger.svh"
  `include "tests_control.svh"
  `include "tests_gaps.svh"
  `include "tests_release.svh"
  `include "tests_limits.svh"

  initial begin
    wait (further_start);
    run_trigger_test(test_name, test_length, trigger_found);
    trigger_done = 1'b1;
  end

  initial begin
    wait (further_start);
    run_control_test(test_name, test_length, control_found);
    control_done = 1'b1;
  end

  initial begin
    wait (further_start);
    run_gaps_test(test_name, test_length, gaps_found);
    gaps_done = 1'b1;
  end

  initial begin
    wait (further_start);
    run_release_test(test_name, test_length, release_found);
    release_done = 1'b1;
  end

  initial begin
    wait (further_start);
    run_limits_test(test_name, test_length, limits_found);
    limits_done = 1'b1;
  end

  // MAIN
  initial begin
    longint length;
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 2_000_000;
    if (!$value$plusargs("length=%d", length)) length = 800_000;
    rng = new(longint'(seed));
    config_rng = new(longint'(seed) * 13 + 7);
    pulse_rng = new(longint'(seed) * 17 + 11);
    line_rng = new(longint'(seed) * 23 + 17);
    chip_config = reset_config();
    chip_id = 8'(rng.range(1, 254));
    model = new(int'(chip_id));
    model.trace = $test$plusargs("trace");
    u_matrix.seed(longint'(seed) * 3 + 1);
    u_layers.seed(longint'(seed) * 5 + 2);
    u_serdes.open(test_name, longint'(seed) * 7 + 3);
    u_apb.seed(longint'(seed) * 19 + 13);
    $display("TEST %s seed %0d chip %0d", test_name, seed, chip_id);

    cycles(8);
    rst_n = 1'b1;

    case (test_name)
      "smoke": test_smoke();
      "random_traffic": test_random_traffic();
      "gray_wrap": test_gray_wrap();
      "accept_expiry": test_accept_expiry();
      "overlap": test_overlap();
      "derand_full": test_derand_full();
      "skip_order": test_skip_order();
      "hold_exhaust": test_hold_exhaust();
      "link_stall": test_link_stall();
      "sync_traffic": test_sync_traffic();
      "reset_traffic": test_reset_traffic();
      "late_ages": test_late_ages();
      "late_limit_change": test_late_limit_change();
      "reverse_columns": test_reverse_columns();
      "buffer_full": test_buffer_full();
      "master_latency": test_master_latency();
      "mask_leak": test_mask_leak();
      "master_veto": test_master_veto();
      "fastor_mask": test_fastor_mask();
      "target1": test_target1(50, 4, length);
      "target1_mid": test_target1(75, 6, length);
      "target1_l100_w8": test_target1(100, 8, length);
      "target1_long": test_target1(100, 8, length);
      default: begin
        test_length = length;
        further_start = 1'b1;
        wait (trigger_done && control_done && gaps_done && release_done && limits_done);
        if (!trigger_found && !control_found && !gaps_found && !release_found && !limits_found)
          $fatal(1, "unknown test %s", test_name);
      end
    endcase

    model.report(test_name);
    report_probe();
    report_pulses();
    u_matrix.report();
    $display("  host: %0d accesses; link: %0d words logged, %0d with flipped bits", u_apb.accesses,
             u_serdes.words, u_serdes.flipped_words);
    u_serdes.close();
    if (error_count != 0) $fatal(1, "FAIL %s: %0d errors", test_name, error_count);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
