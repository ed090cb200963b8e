  // CONTROL TESTS
  task automatic run_control_test(string name, longint length, output bit found);
    found = 1'b1;
    case (name)
      "regs": test_regs();
      "counters_hits": test_counters_hits();
      "counters_mask": test_counters_mask();
      "counters_tmr": test_counters_tmr();
      "census_skew": test_census_skew();
      "census_top": test_census_top(length);
      "irq_sources": test_irq_sources();
      default: found = 1'b0;
    endcase
  endtask

  // HOST HELPERS
  int host_waited;  // wait states of the last access
  bit host_error;
  bit pready_checked = 1'b1;

  always @(posedge clk) begin
    if (pready_checked && !rst_n && pready) fail("host", model.now, "pready_o high in reset");
  end

  task automatic host(input bit write, input logic [ApbAddrW-1:0] addr,
                      input logic [ApbDataW-1:0] data, input logic [3:0] strobe,
                      output logic [ApbDataW-1:0] rdata, input bit chained = 1'b0,
                      input logic [2:0] prot = 3'b000);
    u_apb.transfer(write, addr, data, strobe, prot, chained, rdata, host_error, host_waited);
  endtask

  // Reads a register that must answer without an error and compares it.
  task automatic expect_reg(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] expected, string what);
    logic [ApbDataW-1:0] value;
    host(1'b0, addr, '0, 4'h0, value);
    if (host_error)
      fail("host", model.now, $sformatf("%s: read of %03x gives pslverr", what, addr));
    else if (value !== expected)
      fail("host", model.now, $sformatf(
           "%s: %03x reads %08x, expected %08x", what, addr, value, expected));
  endtask

  task automatic expect_error(bit write, logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] data,
                              logic [3:0] strobe, string what);
    logic [ApbDataW-1:0] value;
    host(write, addr, data, strobe, value);
    if (!host_error)
      fail("host", model.now, $sformatf(
           "%s: %s of %03x answered without pslverr", what, write ? "write" : "read", addr));
    if (!write && value != 0)
      fail("host", model.now, $sformatf("%s: refused read of %03x returns %08x", what, addr, value
           ));
  endtask

  task automatic read_counters(output logic [ApbDataW-1:0] value[NumCounters]);
    for (int i = 0; i < NumCounters; i++) apb_read(CntHitStoredAddr + 12'(4 * i), value[i]);
  endtask

  function automatic logic [ApbAddrW-1:0] counter_addr(counter_e which);
    return CntHitStoredAddr + 12'(4 * int'(which));
  endfunction

  task automatic read_counter(counter_e which, output logic [ApbDataW-1:0] value);
    apb_read(counter_addr(which), value);
  endtask

  // Compares the change of every counter since the baseline with the expected change. A negative
  // expectation leaves that counter unchecked.
  task automatic expect_counters(string what, logic [ApbDataW-1:0] baseline[NumCounters],
                                 longint expected[NumCounters]);
    logic [ApbDataW-1:0] now_value[NumCounters];
    read_counters(now_value);
    for (int i = 0; i < NumCounters; i++) begin
      counter_e which = counter_e'(i);
      longint   change = longint'(now_value[i]) - longint'(baseline[i]);
      if (expected[i] >= 0 && change != expected[i])
        fail("counters", model.now, $sformatf(
             "%s: %s rose by %0d, expected %0d", what, which.name(), change, expected[i]));
    end
  endtask

  task automatic read_config(output logic [ApbDataW-1:0] value[ConfigRegs]);
    foreach (ConfigAddr[i]) apb_read(ConfigAddr[i], value[i]);
  endtask

  task automatic expect_config(string what, logic [ApbDataW-1:0] expected[ConfigRegs]);
    foreach (ConfigAddr[i]) expect_reg(ConfigAddr[i], expected[i], what);
  endtask

  // irq_o follows the enabled sticky bits one cycle after them.
  task automatic expect_irq(string what);
    logic [ApbDataW-1:0] status;
    logic [ApbDataW-1:0] enable;
    apb_read(IrqEnableAddr, enable);
    apb_read(IrqStatusAddr, status);
    cycles(2);
    if (irq != |(status & enable))
      fail("irq", model.now, $sformatf(
           "%s: irq_o is %0d with IRQ_STATUS %02x and IRQ_ENABLE %02x", what, irq, status, enable));
  endtask

  // Writes one golden mask word and keeps the matrix and the model in step.
  task automatic write_mask_word(int region, int word, logic [31:0] value);
    mask_select_reg_t select = '0;
    int col = region * RegionCols + word / 8;
    select.region = 3'(region);
    select.word   = 8'(word);
    apb_write(MaskSelectAddr, select);
    apb_write(MaskDataAddr, value);
    u_matrix.set_golden_word(col, word % 8, value);
    for (int i = 0; i < 32; i++) model.set_golden(col, 32 * (word % 8) + i, value[i]);
  endtask

  task automatic read_mask_word(int region, int word, output logic [31:0] value);
    mask_select_reg_t select = '0;
    select.region = 3'(region);
    select.word   = 8'(word);
    apb_write(MaskSelectAddr, select);
    apb_read(MaskDataAddr, value);
  endtask

  task automatic census_column(int col, output logic [NumRows-1:0] value);
    for (int word = 0; word < 8; word++) begin
      logic [31:0] data;
      read_mask_word(col / RegionCols, (col % RegionCols) * 8 + word, data);
      value[32*word+:32] = data;
    end
  endtask

  // Directed hit of a random pixel of one region.
  task automatic send_region(int region, longint stamp_abs, longint at);
    int col = region * RegionCols + rng.below(RegionCols);
    void'(send(col, rng.below(NumRows), stamp_abs, rng.below(64), at));
  endtask

  // REGISTER EXPECTATIONS
  function automatic int clamp_field(int value, int low, int high);
    return value < low ? low : value > high ? high : value;
  endfunction

  function automatic logic [ApbDataW-1:0] writable_bits(logic [ApbAddrW-1:0] addr);
    case (addr)
      CtrlAddr: return 32'hFFFF_000F;
      TriggerAddr: return 32'h007F_0F7F;
      CoincAddr: return 32'h03FF_073F;
      ThrottleAddr, CensusAddr: return 32'h00FF_FFFF;
      IrqEnableAddr: return 32'h0000_00FF;
      MaskSelectAddr: return 32'h0000_07FF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic logic [ApbDataW-1:0] reset_value(logic [ApbAddrW-1:0] addr);
    case (addr)
      CtrlAddr: return CtrlReset;
      TriggerAddr: return TriggerReset;
      CoincAddr: return CoincReset;
      ThrottleAddr: return ThrottleReset;
      CensusAddr: return CensusReset;
      IrqEnableAddr: return IrqEnableReset;
      MaskSelectAddr: return MaskSelectReset;
      default: return ColMaskReset;
    endcase
  endfunction

  // Value after a write: the strobes merge the bytes, then reserved bits drop and fields clamp.
  function automatic logic [ApbDataW-1:0] after_write(
      logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] old, logic [ApbDataW-1:0] data,
      logic [3:0] strobe);
    logic [ApbDataW-1:0] bytes = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    logic [ApbDataW-1:0] value = ((old & ~bytes) | (data & bytes)) & writable_bits(addr);
    if (addr == TriggerAddr) begin
      trigger_reg_t trigger = value;
      trigger.latency = 7'(clamp_field(int'(trigger.latency), LatencyLow, LatencyHigh));
      trigger.window = 4'(clamp_field(int'(trigger.window), WindowLow, WindowHigh));
      trigger.late_limit = 7'(clamp_field(int'(trigger.late_limit), LateLimitLow, LateLimitHigh));
      value = trigger;
    end else if (addr == CoincAddr) begin
      coinc_reg_t coinc = value;
      coinc.stretch = 6'(clamp_field(int'(coinc.stretch), StretchLow, StretchHigh));
      coinc.layers = 3'(clamp_field(int'(coinc.layers), LayersLow, LayersHigh));
      coinc.dead_time = 10'(clamp_field(int'(coinc.dead_time), DeadTimeLow, 1023));
      value = coinc;
    end
    return value;
  endfunction

  // Takes a configuration value the chip now holds into the record and the model.
  function automatic void model_config(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] value);
    if (!(addr inside {ConfigAddr})) return;
    chip_config = config_merge(chip_config, addr, value);
    model.configure(config_merge(model.configuration, addr, value));
    if (addr == CtrlAddr) model.master = chip_config.master;
  endfunction

  // REGISTERS
  task automatic test_regs();
    localparam int Patterns = 8;
    logic [ApbDataW-1:0] value;
    logic [ApbDataW-1:0] expected[int];
    logic [ApbAddrW-1:0] rw_addr[$];
    logic [ApbAddrW-1:0] ro_addr[$];
    logic [ApbAddrW-1:0] unmapped[$];
    status_reg_t status;
    trigger_reg_t trigger = '0;
    longint release_cycle;
    longint start_cycle;
    longint at;
    longint stamp_abs;
    int unused_phase;
    int mask_waits[$];
    bit error;

    u_serdes.set_ready(100, 4);
    foreach (ConfigAddr[i]) rw_addr.push_back(ConfigAddr[i]);
    rw_addr.push_back(MaskSelectAddr);
    ro_addr = '{StatusAddr, LevelAddr, EccDoubleAddr, CensusLogAddr};
    for (int i = 0; i < ThrottledCount; i++) ro_addr.push_back(ThrottledAddr + 12'(4 * i));
    unmapped = '{
        12'h018,
        12'h03C,
        12'h060,
        12'h07C,
        12'h090,
        12'h09C,
        12'h0CC,
        12'h0FC,
        12'h138,
        12'h200,
        12'hFFC,
        12'h001,
        12'h002,
        12'h003,
        12'h005,
        12'h041,
        12'h0C5,
        12'h101
    };

    // PROGRAMMED, THEN RESET
    // Every configuration register is taken away from its reset value first, so the checks below
    // show that a reset restores it.
    program_config(base_config());
    reset_chip(10);

    // FIRST ACCESS AFTER RESET
    // The reset was released at this falling edge.
    release_cycle = current();
    trigger.latency = 7'd60;
    trigger.window = 4'd3;
    trigger.late_limit = 7'd40;
    host(1'b1, TriggerAddr, trigger, 4'hF, value);
    if (host_error || model.now - release_cycle > ResetSyncCycles + 1)
      fail("host", model.now, $sformatf(
           "first write after reset: pslverr %0d, answered %0d cycles after the release",
           host_error,
           model.now - release_cycle
           ));
    model_config(TriggerAddr, trigger);
    expect_reg(TriggerAddr, trigger, "first write after reset");

    // RESET VALUES
    apb_read(StatusAddr, status);
    if (status.init_done || status.busy || status.census_overflow)
      fail("host", model.now, $sformatf("STATUS reads %08x during the mask initialization", status
           ));
    expect_reg(IrqStatusAddr, IrqStatusReset, "reset value");
    foreach (rw_addr[i]) begin
      if (rw_addr[i] != TriggerAddr) expect_reg(rw_addr[i], reset_value(rw_addr[i]), "reset value");
      expected[rw_addr[i]] = rw_addr[i] == TriggerAddr ? trigger : reset_value(rw_addr[i]);
    end
    foreach (ro_addr[i]) if (ro_addr[i] != StatusAddr) expect_reg(ro_addr[i], '0, "reset value");
    for (int i = 0; i < NumCounters; i++)
      expect_reg(counter_addr(counter_e'(i)), CounterReset, "reset value");
    start_cycle = model.now;
    host(1'b0, MaskDataAddr, '0, 4'h0, value);
    if (host_error || value != 0 || host_waited == 0)
      fail("host", model.now, $sformatf(
           "MASK_DATA during the initialization: %08x, pslverr %0d, %0d wait states",
           value,
           host_error,
           host_waited
           ));
    $display("  MASK_DATA read during the initialization waited %0d cycles", host_waited);
    apb_read(StatusAddr, status);
    if (!status.init_done || status[31:16] != 0 || status[7:3] != 0)
      fail("host", model.now, $sformatf("STATUS reads %08x after the initialization", status));
    cycles(4);
    expect_reg(IrqStatusAddr, 32'h0000_0080, "init_done interrupt");

    // READ AND WRITE
    // Every writable register gets all ones, zero, and random values and strobes, pprot included.
    apb_write(CtrlAddr, CtrlReset);
    model_config(CtrlAddr, CtrlReset);
    foreach (rw_addr[i]) begin
      logic [ApbAddrW-1:0] addr = rw_addr[i];
      for (int p = 0; p < Patterns; p++) begin
        logic [ApbDataW-1:0] data = p == 0 ? '1 : p == 1 ? '0 : 32'(rng.next());
        logic [3:0] strobe = p < 3 ? 4'hF : p == 3 ? 4'h0 : 4'(rng.below(16));
        // The CTRL mode and census bits stay clear so that no coincidence logic or census runs.
        if (addr == CtrlAddr) data &= 32'hFFFF_FFFA;
        host(1'b1, addr, data, strobe, value, 1'b0, 3'(rng.below(8)));
        if (host_error || host_waited != 0)
          fail("host", model.now, $sformatf(
               "write of %03x: pslverr %0d, %0d wait states", addr, host_error, host_waited));
        expected[addr] = after_write(addr, expected[addr], data, strobe);
        model_config(addr, expected[addr]);
        expect_reg(addr, expected[addr], $sformatf("write %08x strobe %b", data, strobe));
        if (host_waited != 0)
          fail("host", model.now, $sformatf("read of %03x took %0d wait states", addr, host_waited
               ));
        if (addr == IrqEnableAddr) expect_irq("enable change");
      end
    end

    // CLAMPS AFTER A PARTIAL WRITE
    apb_write(TriggerAddr, TriggerReset);
    model_config(TriggerAddr, TriggerReset);
    host(1'b1, TriggerAddr, 32'h0000_0000, 4'b0001, value);
    expected[TriggerAddr] = TriggerReset & 32'hFFFF_FF00 | 32'd25;
    expect_reg(TriggerAddr, expected[TriggerAddr], "latency byte written as 0");
    host(1'b1, TriggerAddr, 32'h00FF_0000, 4'b0100, value);
    expected[TriggerAddr] = expected[TriggerAddr] & 32'hFF00_FFFF | 32'h0064_0000;
    expect_reg(TriggerAddr, expected[TriggerAddr], "late limit byte written as 0xFF");
    host(1'b1, CoincAddr, 32'h0000_0700, 4'b0010, value);
    expected[CoincAddr] = after_write(CoincAddr, expected[CoincAddr], 32'h0000_0700, 4'b0010);
    expect_reg(CoincAddr, expected[CoincAddr], "layers written as 7");
    if (expected[CoincAddr][10:8] != 3'd4)
      fail("test", model.now, "the layers clamp was not exercised");
    model_config(TriggerAddr, expected[TriggerAddr]);
    model_config(CoincAddr, expected[CoincAddr]);

    // READ-ONLY REGISTERS
    foreach (ro_addr[i]) begin
      logic [ApbDataW-1:0] first;
      apb_read(ro_addr[i], first);
      expect_error(1'b1, ro_addr[i], '1, 4'hF, "read-only register");
      expect_reg(ro_addr[i], first, "after a refused write");
    end

    // WRITE TO CLEAR
    host(1'b1, IrqStatusAddr, 32'h0000_007F, 4'hF, value);
    expect_reg(IrqStatusAddr, 32'h0000_0080, "IRQ_STATUS after writing 0 to init_done");
    host(1'b1, IrqStatusAddr, 32'h0000_0080, 4'b0010, value);
    expect_reg(IrqStatusAddr, 32'h0000_0080, "IRQ_STATUS after a write without its byte strobe");
    host(1'b1, IrqStatusAddr, 32'h0000_0080, 4'b0001, value);
    if (host_error) fail("host", model.now, "W1C write of IRQ_STATUS answered with pslverr");
    expect_reg(IrqStatusAddr, 32'h0000_0000, "IRQ_STATUS after writing 1 to init_done");

    // One hit per region in one cycle, so the stored-hit counter reads 8.
    wait_live();
    at = current() + 20;
    model.predict(at, stamp_abs, unused_phase);
    for (int r = 0; r < NumRegions; r++) send_region(r, stamp_abs - 1, at);
    until_cycle(at + 20);
    expect_reg(counter_addr(CntHitStored), 32'd8, "eight hits in one cycle");
    host(1'b1, counter_addr(CntHitStored), '1, 4'h0, value);
    if (host_error) fail("host", model.now, "counter write without strobes answered with pslverr");
    expect_reg(counter_addr(CntHitStored), 32'd8, "counter after a write without strobes");
    expect_error(1'b1, counter_addr(CntHitStored) + 12'h1, '1, 4'hF, "misaligned counter");
    expect_reg(counter_addr(CntHitStored), 32'd8, "counter after a misaligned write");
    host(1'b1, counter_addr(CntHitStored), 32'h0000_0000, 4'b1000, value);
    expect_reg(counter_addr(CntHitStored), 32'd0, "counter after a write of zero to byte 3");

    // UNMAPPED AND MISALIGNED ADDRESSES
    foreach (unmapped[i]) begin
      expect_error(1'b0, unmapped[i], '0, 4'h0, "unmapped");
      expect_error(1'b1, unmapped[i], '1, 4'hF, "unmapped");
    end
    foreach (rw_addr[i]) expect_reg(rw_addr[i], expected[rw_addr[i]], "after refused writes");

    // GOLDEN MASK ACCESS
    write_mask_word(2, 8'h15, 32'hA5A5_F00F);
    mask_waits.push_back(u_apb.last_waited);
    expect_reg(MaskDataAddr, 32'hA5A5_F00F, "golden mask word");
    mask_waits.push_back(host_waited);
    expect_error(1'b1, MaskDataAddr, 32'h1234_5678, 4'b0111, "partial MASK_DATA write");
    expect_error(1'b1, MaskDataAddr, 32'h1234_5678, 4'b0000, "MASK_DATA write without strobes");
    expect_reg(MaskDataAddr, 32'hA5A5_F00F, "golden mask word after refused writes");
    expect_reg(MaskSelectAddr, 32'h0000_0215, "MASK_SELECT");
    write_mask_word(2, 8'h15, 32'h0000_0000);
    mask_waits.push_back(u_apb.last_waited);
    expected[MaskSelectAddr] = 32'h0000_0215;
    $display("  MASK_DATA wait states: %p", mask_waits);

    // BACK-TO-BACK TRANSFERS
    // No idle cycle between the transfers, with a waited MASK_DATA pair in the middle.
    begin
      logic [ApbDataW-1:0] census_value = 32'h0005_0200;
      logic [ApbDataW-1:0] results[11];
      bit errors[11];
      host(1'b1, CensusAddr, census_value, 4'hF, results[0], 1'b1);
      errors[0] = host_error;
      host(1'b0, CensusAddr, '0, 4'h0, results[1], 1'b1);
      errors[1] = host_error;
      host(1'b1, MaskSelectAddr, 32'h0000_053A, 4'hF, results[2], 1'b1);
      errors[2] = host_error;
      host(1'b1, MaskDataAddr, 32'h0F0F_0001, 4'hF, results[3], 1'b1);
      errors[3] = host_error;
      u_matrix.set_golden_word(5 * RegionCols + 8'h3A / 8, 8'h3A % 8, 32'h0F0F_0001);
      for (int i = 0; i < 32; i++)
      model.set_golden(5 * RegionCols + 8'h3A / 8, 32 * (8'h3A % 8) + i, 1'(32'h0F0F_0001 >> i));
      host(1'b0, MaskDataAddr, '0, 4'h0, results[4], 1'b1);
      errors[4] = host_error;
      host(1'b0, ColMaskAddr + 12'hC, '0, 4'h0, results[5], 1'b1);
      errors[5] = host_error;
      host(1'b1, ColMaskAddr + 12'hC, 32'h1234_5678, 4'hF, results[6], 1'b1);
      errors[6] = host_error;
      model_config(ColMaskAddr + 12'hC, 32'h1234_5678);
      host(1'b0, ColMaskAddr + 12'hC, '0, 4'h0, results[7], 1'b1);
      errors[7] = host_error;
      host(1'b1, StatusAddr, '1, 4'hF, results[8], 1'b1);
      errors[8] = host_error;
      host(1'b0, 12'h0FC, '0, 4'h0, results[9], 1'b1);
      errors[9] = host_error;
      host(1'b0, TriggerAddr, '0, 4'h0, results[10], 1'b0);
      errors[10] = host_error;
      if (errors[0] || errors[1] || errors[2] || errors[3] || errors[4] || errors[5] ||
          errors[6] || errors[7] || !errors[8] || !errors[9] || errors[10])
        fail("host", model.now, $sformatf("back-to-back pslverr pattern %p", errors));
      if (results[1] != census_value || results[4] != 32'h0F0F_0001 ||
          results[5] != expected[ColMaskAddr+12'hC] || results[7] != 32'h1234_5678 ||
          results[9] != 0 || results[10] != expected[TriggerAddr])
        fail("host", model.now, $sformatf("back-to-back read data %p", results));
      expected[CensusAddr] = census_value;
      model_config(CensusAddr, census_value);
      expected[ColMaskAddr+12'hC] = 32'h1234_5678;
      expected[MaskSelectAddr] = 32'h0000_053A;
      write_mask_word(5, 8'h3A, 32'h0000_0000);
    end
    foreach (rw_addr[i]) expect_reg(rw_addr[i], expected[rw_addr[i]], "after back-to-back");

    // RESET DURING AN ACCESS
    // A write whose setup phase falls in reset, held until the reset ends, is answered and done.
    apb_write(ColMaskAddr, 32'hDEAD_BEEF);
    model_config(ColMaskAddr, 32'hDEAD_BEEF);
    trigger.latency = 7'd70;
    trigger.window = 4'd6;
    trigger.late_limit = 7'd30;
    fork
      begin
        reset_chip(12, 8);
        release_cycle = current();
      end
      begin
        cycles(4);
        host(1'b1, TriggerAddr, trigger, 4'hF, value);
        error = host_error;
      end
    join
    if (error || model.now - release_cycle > ResetSyncCycles + 3)
      fail("host", model.now, $sformatf(
           "write held across reset: pslverr %0d, answered %0d cycles after the release",
           error,
           model.now - release_cycle
           ));
    model_config(TriggerAddr, trigger);
    expect_reg(TriggerAddr, trigger, "write held across reset");
    expect_reg(ColMaskAddr, ColMaskReset, "COL_MASK0 after reset");

    // A read held across reset returns the reset value.
    apb_write(CoincAddr, 32'h0020_0210);
    model_config(CoincAddr, 32'h0020_0210);
    fork
      reset_chip(9, 6);
      begin
        cycles(3);
        host(1'b0, CoincAddr, '0, 4'h0, value);
        error = host_error;
      end
    join
    if (error || value != CoincReset)
      fail("host", model.now, $sformatf(
           "read held across reset gives %08x, pslverr %0d", value, error));

    // A MASK_DATA read waiting for the initialization, cut by a second reset.
    fork
      begin
        cycles(100);
        reset_chip(10);
        release_cycle = current();
      end
      begin
        host(1'b0, MaskDataAddr, '0, 4'h0, value);
        error = host_error;
      end
    join
    if (error || value != 0 || model.now - release_cycle < InitCycles)
      fail("host", model.now, $sformatf(
           "MASK_DATA read cut by reset: %08x, pslverr %0d, answered %0d cycles after the release",
           value,
           error,
           model.now - release_cycle
           ));
    $display("  MASK_DATA read cut by reset answered %0d cycles after the second release",
             model.now - release_cycle);
    wait_open();
    trigger = TriggerReset;
    apb_write(TriggerAddr, TriggerReset);
    model_config(TriggerAddr, TriggerReset);
    expect_reg(IrqStatusAddr, 32'h0000_0080, "IRQ_STATUS after the last reset");
    $display("  host: %0d wait states in %0d accesses", u_apb.waits, u_apb.accesses);
  endtask

  // COUNTERS OF HITS AND TRIGGERS
  // Chain strobes seen per region, to count column reloads while the sweep is off.
  longint captures_seen;

  always @(posedge clk) begin
    if (rst_n) captures_seen += $countones(cfg_capture);
  end

  task automatic test_counters_hits();
    logic [ApbDataW-1:0] baseline[NumCounters];
    logic [ApbDataW-1:0] value;
    longint expected[NumCounters];
    int leak_col[3] = '{39, 148, 223};
    int leak_row[3];
    longint captures_before;
    longint at;
    longint stamp_abs;
    longint edge_cycle;
    int unused_phase;
    tb_config_t setup = base_config(100, 8, 50);
    level_reg_t level;
    status_reg_t status;

    u_serdes.set_ready(100, 4);
    setup.sweep_enable = 1'b0;
    setup.layer_enable = '1;
    setup.irq_enable = 8'hFF;
    program_config(setup);
    wait_live();
    apb_write(IrqStatusAddr, 32'h0000_00FF);
    expect_reg(IrqStatusAddr, 32'h0, "IRQ_STATUS after clearing");

    // STORED HITS
    // Eight regions in one cycle, then 40 single hits.
    read_counters(baseline);
    at = current() + 20;
    model.predict(at, stamp_abs, unused_phase);
    for (int r = 0; r < NumRegions; r++) send_region(r, stamp_abs - 2, at);
    for (int i = 0; i < 40; i++) begin
      longint hit_at = at + 10 + 3 * i;
      model.predict(hit_at, stamp_abs, unused_phase);
      send_region(rng.below(NumRegions), stamp_abs - rng.below(20), hit_at);
    end
    until_cycle(at + 200);
    expected = '{default: 0};
    expected[CntHitStored] = 48;
    expect_counters("stored hits", baseline, expected);

    // LATE HITS
    // Ten hits older than the late limit and four beyond the horizon, at their list write.
    read_counters(baseline);
    at = current() + 20;
    for (int i = 0; i < 14; i++) begin
      longint hit_at = at + 4 * i;
      int age = i < 10 ? rng.range(60, 100) : rng.range(130, 200);
      model.predict(hit_at + CapLatency, stamp_abs, unused_phase);
      send_region(rng.below(NumRegions), stamp_abs - age, hit_at);
    end
    until_cycle(at + 100);
    expected = '{default: 0};
    expected[CntHitLate] = 14;
    expect_counters("late hits", baseline, expected);

    // MASKED HITS AND COLUMN RELOADS
    // The sweep is off, so every chain capture is a reload: one per host write and one per leak.
    read_counters(baseline);
    captures_before = captures_seen;
    foreach (leak_col[i]) begin
      leak_row[i] = rng.below(NumRows);
      mask_pixel(leak_col[i], leak_row[i], 1'b1);
      cycles(300);
    end
    for (int round = 0; round < 3; round++) begin
      at = current() + 20;
      model.predict(at, stamp_abs, unused_phase);
      foreach (leak_col[i]) void'(send(leak_col[i], leak_row[i], stamp_abs - 1, round, at));
      cycles(600);
    end
    foreach (leak_col[i]) begin
      mask_pixel(leak_col[i], leak_row[i], 1'b0);
      cycles(300);
    end
    expected = '{default: 0};
    expected[CntHitMasked] = 9;
    expected[CntColReload] = 15;
    expect_counters("masked hits", baseline, expected);
    if (captures_seen - captures_before != 15)
      fail("chain", model.now, $sformatf(
           "%0d column captures with the sweep off, 15 reloads expected",
           captures_seen - captures_before
           ));

    // BUFFER OVERFLOW
    // Region 2 has had no hit for far more than the horizon, so its buffer is empty.
    until_bin(model.abs_bin + Horizon + 4);
    read_counters(baseline);
    at = model.cycle_of(model.abs_bin + 1, 0);
    for (int i = 0; i < BufDepth + 20; i++) begin
      model.predict(at, stamp_abs, unused_phase);
      at = send(2 * RegionCols + i % RegionCols, i / RegionCols, stamp_abs, i % 64, at) + 2;
    end
    until_cycle(at + 20);
    expected = '{default: 0};
    expected[CntHitStored] = BufDepth;
    expected[CntHitOverflow] = 20;
    expect_counters("buffer overflow", baseline, expected);
    expect_reg(IrqStatusAddr, 32'h0000_0040, "hit_overflow interrupt");
    expect_irq("hit_overflow");
    apb_write(IrqStatusAddr, 32'h0000_0040);
    expect_reg(IrqStatusAddr, 32'h0, "hit_overflow cleared");
    expect_irq("hit_overflow cleared");

    // ACCEPTS, SKIPPED ACCEPTS AND THE QUEUE LEVEL
    // Twenty accepts in 120 cycles fill the 16 entries long before the first frame is sealed.
    read_counters(baseline);
    at = current() + 10;
    for (int i = 0; i < 20; i++) plan_accept(at + 6 * i);
    until_cycle(at + 6 * 19 + 12);
    expected = '{default: -1};
    expected[CntAccept] = 20;
    expected[CntSkipped] = 4;
    expected[CntVeto] = 0;
    expect_counters("accepts", baseline, expected);
    apb_read(LevelAddr, level);
    apb_read(StatusAddr, status);
    if (level.queue_entries != QueueDepth || !status.busy)
      fail("status", model.now, $sformatf(
           "with the queue full LEVEL reads %08x and STATUS %08x", level, status));
    apb_read(IrqStatusAddr, value);
    if (value[3:0] != 4'b1000 || !value[4])
      fail("irq", model.now, $sformatf("IRQ_STATUS %02x after skipped accepts", value));
    expect_irq("skipped and busy");
    while (busy) @(negedge clk);
    cycles(200);

    // VETOED COINCIDENCES
    u_layers.set_shape(2, 2, 0);
    chip_config.master = 1'b1;
    config_write(CtrlAddr);
    model.master = chip_config.master;
    set_coinc(4, 3, 300);
    expected_vetoes = 0;
    edge_cycle = coincidence_at(current() + 20, 1'b0);
    void'(coincidence_at(edge_cycle + 100, 1'b1));
    void'(coincidence_at(edge_cycle + 250, 1'b1));
    edge_cycle = coincidence_at(edge_cycle + 320, 1'b0);
    until_cycle(edge_cycle + BinCycles * model.latency + 40);
    check_vetoes("dead time");
    drain();

    // FRAMES
    apb_read(CntFrameAddr, value);
    expect_reg(CntAcceptAddr, value, "accepts against frames after the drain");
    expect_reg(LevelAddr, 32'h0, "LEVEL after the drain");
    apb_read(StatusAddr, status);
    if (status.busy) fail("status", model.now, "STATUS.busy set after the drain");

    // CLEAR RACING EVENTS
    // Hits in every cycle while the counter is cleared. Events of the clear cycle and the two before
    // it must be counted after the clear, so only a few hits around it are open.
    begin
      longint transfer_at[80];
      longint access_cycle;
      int low = 0;
      int high = 0;
      at = current() + 20;
      for (int i = 0; i < 80; i++) begin
        int col = (i % NumRegions) * RegionCols + rng.below(RegionCols);
        model.predict(at + i, stamp_abs, unused_phase);
        transfer_at[i] = send(col, rng.below(NumRows), stamp_abs - 1, rng.below(64), at + i);
      end
      until_cycle(at + 40);
      access_cycle = current() + 1;
      host(1'b1, CntHitStoredAddr, 32'h0000_0000, 4'b0010, value);
      until_cycle(at + 120);
      // A hit's event is taken at its list write or within a few cycles after it.
      foreach (transfer_at[i]) begin
        if (transfer_at[i] + CapLatency >= access_cycle) low++;
        if (transfer_at[i] + CapLatency >= access_cycle - 6) high++;
      end
      apb_read(CntHitStoredAddr, value);
      $display("  clear in the middle of 80 hits: %0d counted after it, %0d to %0d expected",
               value, low, high);
      if (value < low || value > high)
        fail("counters", model.now, $sformatf(
             "%0d hits counted after a clear in mid-stream, %0d to %0d expected", value, low, high
             ));
    end
  endtask

  // COUNTERS OF THE MASK
  // The bank RAMs are reached through the hierarchy only to plant ECC errors.
  task automatic ram_flip(int region, int addr, logic [MaskCodeW-1:0] flips);
`ifdef PLT_GATE
    $fatal(1, "ram_flip reaches the bank RAM model, which the netlist does not have");
`else
    case (region)
      0: u_dut.u_mask.g_region[0].u_bank.u_ram.mem_q[addr] ^= flips;
      1: u_dut.u_mask.g_region[1].u_bank.u_ram.mem_q[addr] ^= flips;
      2: u_dut.u_mask.g_region[2].u_bank.u_ram.mem_q[addr] ^= flips;
      3: u_dut.u_mask.g_region[3].u_bank.u_ram.mem_q[addr] ^= flips;
      4: u_dut.u_mask.g_region[4].u_bank.u_ram.mem_q[addr] ^= flips;
      5: u_dut.u_mask.g_region[5].u_bank.u_ram.mem_q[addr] ^= flips;
      6: u_dut.u_mask.g_region[6].u_bank.u_ram.mem_q[addr] ^= flips;
      default: u_dut.u_mask.g_region[7].u_bank.u_ram.mem_q[addr] ^= flips;
    endcase
`endif
  endtask

  function automatic logic [MaskCodeW-1:0] ram_peek(int region, int addr);
`ifdef PLT_GATE
    $fatal(1, "ram_peek reaches the bank RAM model, which the netlist does not have");
    return '0;
`else
    case (region)
      0: return MaskCodeW'(u_dut.u_mask.g_region[0].u_bank.u_ram.mem_q[addr]);
      1: return MaskCodeW'(u_dut.u_mask.g_region[1].u_bank.u_ram.mem_q[addr]);
      2: return MaskCodeW'(u_dut.u_mask.g_region[2].u_bank.u_ram.mem_q[addr]);
      3: return MaskCodeW'(u_dut.u_mask.g_region[3].u_bank.u_ram.mem_q[addr]);
      4: return MaskCodeW'(u_dut.u_mask.g_region[4].u_bank.u_ram.mem_q[addr]);
      5: return MaskCodeW'(u_dut.u_mask.g_region[5].u_bank.u_ram.mem_q[addr]);
      6: return MaskCodeW'(u_dut.u_mask.g_region[6].u_bank.u_ram.mem_q[addr]);
      default: return MaskCodeW'(u_dut.u_mask.g_region[7].u_bank.u_ram.mem_q[addr]);
    endcase
`endif
  endfunction

  // Polls a counter until it has risen by at least count, or the limit passes.
  task automatic wait_counter(counter_e which, logic [ApbDataW-1:0] base, int count, int limit);
    logic [ApbDataW-1:0] value;
    longint stop = current() + limit;
    do begin
      cycles(50);
      read_counter(which, value);
    end while (value - base < count && current() < stop);
  endtask

  task automatic test_counters_mask();
    localparam int Upsets = 12;
    localparam int SingleErrors = 10;
    int double_region[3] = '{1, 4, 7};
    logic [ApbDataW-1:0] last_double;
    logic [ApbDataW-1:0] baseline[NumCounters];
    logic [ApbDataW-1:0] value;
    longint expected[NumCounters];
    bit used[int];
    int word_region[SingleErrors];
    int word_addr[SingleErrors];
    logic [MaskCodeW-1:0] word_code[SingleErrors];
    longint stop;
    longint at;
    longint stamp_abs;
    int unused_phase;
    int col;
    int row;
    tb_config_t setup = base_config();

    u_serdes.set_ready(100, 4);
    setup.irq_enable = 8'h01;
    program_config(setup);
    wait_open();
    apb_write(IrqStatusAddr, 32'h0000_00FF);

    // LATCH UPSETS
    // One upset in each of twelve columns, so each column differs once.
    read_counters(baseline);
    while (used.size() < Upsets) begin
      col = rng.below(NumCols);
      if (used.exists(col)) continue;
      used[col] = 1'b1;
      u_matrix.upset(col, rng.below(NumRows));
    end
    stop = current() + 4000;
    while (u_matrix.upsets.size() > 0 && current() < stop) cycles(50);
    cycles(100);
    expected = '{default: 0};
    expected[CntLatchMismatch] = Upsets;
    expected[CntColReload] = -1;
    expect_counters("latch upsets", baseline, expected);
    read_counter(CntColReload, value);
    $display("  latch upsets: %0d repaired, worst %0d cycles, column reload counter rose by %0d",
             u_matrix.upsets_repaired, u_matrix.repair_worst, value - baseline[CntColReload]);

    // SINGLE-BIT ERRORS
    // No host access and no hit touches these words, so only the scrub can find them.
    read_counters(baseline);
    used.delete();
    for (int i = 0; i < SingleErrors; i++) begin
      do begin
        word_region[i] = i % NumRegions;
        word_addr[i]   = rng.below(256);
      end while (used.exists(
          word_region[i] * 256 + word_addr[i]
      ));
      used[word_region[i]*256+word_addr[i]] = 1'b1;
      word_code[i] = ram_peek(word_region[i], word_addr[i]);
      ram_flip(word_region[i], word_addr[i], MaskCodeW'(1) << rng.below(MaskCodeW));
    end
    wait_counter(CntEccCorrected, baseline[CntEccCorrected], SingleErrors, 8000);
    cycles(3000);
    expected = '{default: 0};
    expected[CntEccCorrected] = SingleErrors;
    expect_counters("single-bit errors", baseline, expected);
    for (int i = 0; i < SingleErrors; i++)
      if (ram_peek(word_region[i], word_addr[i]) != word_code[i])
        fail("ecc", model.now, $sformatf(
             "region %0d word %0d not written back after a single-bit error",
             word_region[i],
             word_addr[i]
             ));

    // CORRECTED WORD SEEN BY THE HOST AND BY A HIT
    // A masked pixel whose stored bit is flipped must still read and act as masked.
    col = 3 * RegionCols + 9;
    row = 77;
    write_mask_word(3, 9 * 8 + row / 32, 32'(1) << (row % 32));
    cycles(200);
    read_counters(baseline);
    ram_flip(3, 9 * 8 + row / 32, MaskCodeW'(1) << (row % 32));
    at = current() + 4;
    model.predict(at, stamp_abs, unused_phase);
    void'(send(col, row, stamp_abs, 5, at));
    read_mask_word(3, 9 * 8 + row / 32, value);
    if (value != 32'(1) << (row % 32))
      fail("ecc", model.now, $sformatf("MASK_DATA reads %08x over a single-bit error", value));
    cycles(3000);
    expected = '{default: 0};
    expected[CntHitMasked] = 1;
    expected[CntEccCorrected] = -1;
    expected[CntColReload] = -1;
    expect_counters("corrected word", baseline, expected);
    read_counter(CntEccCorrected, value);
    $display("  one single-bit error seen by a hit, the host and the scrub counted %0d times",
             value - baseline[CntEccCorrected]);
    if (value - baseline[CntEccCorrected] < 1 || value - baseline[CntEccCorrected] > 3)
      fail("ecc", model.now, $sformatf(
           "one single-bit error counted %0d times", value - baseline[CntEccCorrected]));
    write_mask_word(3, 9 * 8 + row / 32, 32'h0);

    // DOUBLE-BIT ERRORS
    // Each word is rewritten as masked, logged, reloaded into the latches and raises ecc_double.
    foreach (double_region[k]) begin
      int region = double_region[k];
      int addr = rng.below(256);
      int first = rng.below(MaskCodeW);
      int second = (first + 1 + rng.below(MaskCodeW - 1)) % MaskCodeW;
      ecc_double_reg_t location;
      logic [NumRows-1:0] rewritten;
      col = region * RegionCols + addr / 8;
      rewritten = u_matrix.golden_column(col);
      rewritten[32*(addr%8)+:32] = '1;
      u_matrix.allow_rewrite(col, rewritten);
      read_counters(baseline);
      ram_flip(region, addr, (MaskCodeW'(1) << first) | (MaskCodeW'(1) << second));
      model.irq_window(IrqEccDouble, model.now + 1, model.now + 1 + EccFindCycles, 1'b1);
      wait_counter(CntEccUncorrectable, baseline[CntEccUncorrectable], 1, 8000);
      // The counter shows the error found, so the source of ecc_double lies before this read.
      read_counter(CntEccUncorrectable, value);
      if (value != baseline[CntEccUncorrectable]) model.irq_seen_by(IrqEccDouble, model.now);
      for (int i = 0; i < 32; i++) model.set_golden(col, 32 * (addr % 8) + i, 1'b1);
      apb_read(EccDoubleAddr, location);
      if (location.region != 3'(region) || location.word != 8'(addr) || location.reserved != 0)
        fail("ecc", model.now, $sformatf(
             "ECC_DOUBLE reads %08x after a double error in region %0d word %0d",
             location,
             region,
             addr
             ));
      apb_read(IrqStatusAddr, value);
      if (value != 32'h1)
        fail("irq", model.now, $sformatf("IRQ_STATUS %02x after a double error", value));
      expect_irq("ecc_double");
      read_mask_word(region, addr, value);
      if (value != '1)
        fail("ecc", model.now, $sformatf(
             "word with a double error reads %08x, not all masked", value));
      stop = current() + 3200;
      while (u_matrix.rewrite_allowed.exists(col) && current() < stop) cycles(20);
      if (u_matrix.rewrite_allowed.exists(col))
        fail("ecc", model.now, $sformatf(
             "column %0d latches not reloaded within 8 us of a double error", col));
      cycles(200);
      expected = '{default: 0};
      expected[CntEccUncorrectable] = 1;
      expected[CntColReload] = -1;
      expected[CntLatchMismatch] = -1;
      expect_counters("double-bit error", baseline, expected);
      last_double = location;
      apb_write(IrqStatusAddr, 32'h1);
      expect_reg(IrqStatusAddr, 32'h0, "ecc_double cleared");
      expect_irq("ecc_double cleared");
      write_mask_word(region, addr, 32'h0);
      cycles(200);
    end
    expect_reg(EccDoubleAddr, last_double, "ECC_DOUBLE keeps the last double error");

    // The drain compares the uncorrectable counter with zero, so it is cleared first.
    host(1'b1, counter_addr(CntEccUncorrectable), 32'hFFFF_FFFF, 4'b0001, value);
    expect_reg(counter_addr(CntEccUncorrectable), 32'h0, "uncorrectable counter cleared");
    drain();
  endtask

  // TRIPLICATED CONFIGURATION
  localparam int CfgW = $bits(cfg_t);
  localparam int CfgFields = 17;

  logic [2:0][CfgW-1:0] tmr_upset;

  function automatic cfg_t field_bits(int index);
    cfg_t bits = '0;
    case (index)
      0: bits.mode = ModeMaster;
      1: bits.latency = '1;
      2: bits.window = '1;
      3: bits.late_limit = '1;
      4: bits.stretch = '1;
      5: bits.coinc_layers = '1;
      6: bits.layer_enable = '1;
      7: bits.dead_time = '1;
      8: bits.col_mask = '1;
      9: bits.throttle_enable = 1'b1;
      10: bits.throttle_interval = '1;
      11: bits.throttle_count = '1;
      12: bits.sweep_enable = 1'b1;
      13: bits.census_enable = 1'b1;
      14: bits.census_dwell = '1;
      15: bits.census_threshold = '1;
      default: bits.irq_enable = '1;
    endcase
    return bits;
  endfunction

  // Flips the given bits of each copy just after the next clock edge. The copy flops are forced and
  // released at once, so they keep the flipped value until the edge after reloads them. The copies
  // then disagree in the cycle after that edge, which is the tmr source the model times, unless the
  // caller leaves open whether the upset is counted.
  task automatic upset_config(logic [2:0][CfgW-1:0] pattern, bit counted = 1'b1);
`ifdef PLT_GATE
    $fatal(1, "upset_config forces RTL flops, the netlist test has its own upset");
`else
    @(posedge clk);
    #1;
    tmr_upset[0] = u_dut.u_ctl.u_cfg_tmr.copy0_q ^ pattern[0];
    tmr_upset[1] = u_dut.u_ctl.u_cfg_tmr.copy1_q ^ pattern[1];
    tmr_upset[2] = u_dut.u_ctl.u_cfg_tmr.copy2_q ^ pattern[2];
    force u_dut.u_ctl.u_cfg_tmr.copy0_q = tmr_upset[0];
    force u_dut.u_ctl.u_cfg_tmr.copy1_q = tmr_upset[1];
    force u_dut.u_ctl.u_cfg_tmr.copy2_q = tmr_upset[2];
    release u_dut.u_ctl.u_cfg_tmr.copy0_q;
    release u_dut.u_ctl.u_cfg_tmr.copy1_q;
    release u_dut.u_ctl.u_cfg_tmr.copy2_q;
    if (pattern[0] != pattern[1] || pattern[1] != pattern[2]) begin
      if (counted) model.irq_source(IrqTmr, model.now + 1);
      else model.irq_window(IrqTmr, model.now + 1, model.now + 1, 1'b0);
    end
    @(negedge clk);
`endif
  endtask

  task automatic upset_copy(int copy, cfg_t bits, bit counted = 1'b1);
    logic [2:0][CfgW-1:0] pattern = '0;
    pattern[copy] = bits;
    upset_config(pattern, counted);
  endtask

  task automatic test_counters_tmr();
    logic [ApbDataW-1:0] config_value[ConfigRegs];
    logic [ApbDataW-1:0] value;
    logic [ApbDataW-1:0] tmr_count;
    trigger_reg_t trigger;
    tb_config_t setup = config_merge(reset_config(), CtrlAddr, 32'h5A3C_000A);
    int step = 0;

    u_serdes.set_ready(100, 4);

    // A CONFIGURATION AWAY FROM RESET
    setup.throttle_interval = 1234;
    setup.throttle_count = 77;
    setup.census_dwell = 777;
    setup.census_threshold = 9;
    setup.latency = 60;
    setup.window = 5;
    setup.late_limit = 45;
    setup.stretch = 10;
    setup.layers = 3;
    setup.dead_time = 500;
    for (int i = 0; i < ColMaskCount; i++) setup.col_mask[32*i+:32] = 32'(rng.next());
    setup.irq_enable = 8'h20;
    program_config(setup);
    wait_open();
    apb_write(IrqStatusAddr, 32'h0000_00FF);
    read_config(config_value);
    read_counter(CntTmr, tmr_count);
    if (tmr_count != 0)
      fail("tmr", model.now, $sformatf("CNT_TMR reads %0d before any upset", tmr_count));

    // ONE COPY OF EACH FIELD
    for (int field = 0; field < CfgFields; field++)
      for (int copy = 0; copy < 3; copy++) begin
        upset_copy(copy, field_bits(field));
        cycles(4);
        expect_config($sformatf("field %0d upset in copy %0d", field, copy), config_value);
        tmr_count++;
        expect_reg(CntTmrAddr, tmr_count, $sformatf("CNT_TMR after field %0d copy %0d", field, copy
                   ));
        expect_reg(IrqStatusAddr, 32'h20, "tmr interrupt");
        expect_irq("tmr");
        apb_write(IrqStatusAddr, 32'h20);
        expect_irq("tmr cleared");
      end

    // A WHOLE COPY
    for (int copy = 0; copy < 3; copy++) begin
      upset_copy(copy, '1);
      cycles(4);
      expect_config($sformatf("copy %0d upset entirely", copy), config_value);
      tmr_count++;
      expect_reg(CntTmrAddr, tmr_count, $sformatf("CNT_TMR after all of copy %0d", copy));
    end

    // AN UPSET AROUND A WRITE
    // The write changes the latency byte alone. The upset hits the latency or the late limit of
    // one copy in the cycle before, of, or after the write edge.
    for (int offset = -1; offset <= 1; offset++)
      for (int copy = 0; copy < 3; copy++)
        for (int same = 0; same < 2; same++) begin
          logic [ApbDataW-1:0] unused;
          longint change;
          trigger = config_value[1];
          trigger.latency = 7'(30 + 4 * step);
          step++;
          fork
            host(1'b1, TriggerAddr, trigger, 4'b0001, unused);
            begin
              repeat (1 + offset) @(negedge clk);
              upset_copy(copy, field_bits(same ? 1 : 3), !(same && offset == 0));
            end
          join
          cycles(4);
          config_value[1] = trigger;
          model_config(TriggerAddr, trigger);
          expect_config($sformatf(
                        "upset of copy %0d, %s field, %0d cycles from the write",
                        copy,
                        same ? "written" : "other",
                        offset
                        ), config_value);
          read_counter(CntTmr, value);
          change = longint'(value) - longint'(tmr_count);
          tmr_count = value;
          if (change != 1 && !(same && offset == 0 && change == 0))
            fail("tmr", model.now, $sformatf(
                 "CNT_TMR rose by %0d for an upset of copy %0d %0d cycles from a write",
                 change,
                 copy,
                 offset
                 ));
          else if (change != 1)
            $display(
                "  upset of the written field in the write cycle, copy %0d: not counted", copy
            );
        end
    apb_write(IrqStatusAddr, 32'h20);

    // STICKY BIT AGAINST ITS CLEAR
    // The upset is forced at a falling edge offset cycles from the setup phase of the W1C write. A
    // source well before the clear is cleared, a source in the clear cycle or later keeps the bit.
    for (int offset = -6; offset <= 2; offset++) begin
      logic [ApbDataW-1:0] unused;
      if (offset < 0) begin
        upset_copy(0, field_bits(16));
        repeat (-offset - 1) @(negedge clk);
        host(1'b1, IrqStatusAddr, 32'h20, 4'hF, unused);
      end else begin
        fork
          host(1'b1, IrqStatusAddr, 32'h20, 4'hF, unused);
          begin
            repeat (offset) @(negedge clk);
            upset_copy(1, field_bits(16));
          end
        join
      end
      cycles(4);
      apb_read(IrqStatusAddr, value);
      $display("  tmr source %0d cycles from the setup phase of its clear: bit reads %0d", offset,
               value[5]);
      if (offset <= -5 && value[5])
        fail("irq", model.now, $sformatf(
             "tmr bit survives a clear %0d cycles after its source", -offset));
      if (offset >= 0 && !value[5])
        fail("irq", model.now, $sformatf(
             "tmr source %0d cycles after the setup phase of the clear was lost", offset));
      apb_write(IrqStatusAddr, 32'h20);
    end

    // TWO COPIES OF ONE BIT
    // The majority takes the upset value, all copies adopt it, and it counts as one cycle.
    read_counter(CntTmr, tmr_count);
    for (int pair = 0; pair < 3; pair++) begin
      logic [2:0][CfgW-1:0] pattern = '0;
      cfg_t bits = '0;
      bits.window[0] = 1'b1;
      pattern[pair] = bits;
      pattern[(pair+1)%3] = bits;
      upset_config(pattern);
      cycles(4);
      trigger = config_value[1];
      trigger.window[0] = ~trigger.window[0];
      expect_reg(TriggerAddr, trigger, $sformatf(
                 "window after an upset of copies %0d and %0d", pair, (pair + 1) % 3));
      tmr_count++;
      expect_reg(CntTmrAddr, tmr_count, "CNT_TMR after a double upset");
      apb_write(TriggerAddr, config_value[1]);
      model_config(TriggerAddr, config_value[1]);
    end
    expect_config("after rewriting", config_value);

    // The drain compares CNT_TMR with zero, so it is cleared first.
    apb_write(CntTmrAddr, 32'h0);
    expect_reg(CntTmrAddr, 32'h0, "CNT_TMR cleared");
    drain();
  endtask


  // INTERRUPT SOURCES ONE BY ONE
  // Each source drives irq_o with only its own enable set, so the model times irq_o from that source
  // alone. IRQ_STATUS and STATUS are polled while a bounded source may fire, which narrows its window.
  task automatic irq_enable_write(logic [7:0] enable);
    chip_config.irq_enable = enable;
    config_write(IrqEnableAddr);
  endtask

  function automatic void irq_accepts(int count);
    longint at = current() + 10;
    for (int i = 0; i < count; i++) plan_accept(at + 6 * i);
  endfunction

  task automatic test_irq_sources();
    tb_config_t setup = base_config();
    logic [ApbDataW-1:0] value;
    logic [ApbDataW-1:0] unused;
    status_reg_t status;
    longint start;
    u_serdes.set_ready(100, 4);
    setup.irq_enable = 8'h00;
    program_config(setup);
    wait_live();
    apb_write(IrqStatusAddr, 32'h0000_00FF);

    // SKIPPED ACCEPTS
    // Twenty accepts 6 cycles apart take the 16 queue entries, and the last four are skipped.
    irq_enable_write(8'h08);
    start = current();
    irq_accepts(20);
    while (current() < start + 6 * 20 + 40) apb_read(IrqStatusAddr, value);
    if (value[7:0] != 8'h18)
      fail("stimulus", model.now, $sformatf(
           "IRQ_STATUS %02x after 20 accepts, skipped and busy expected", value));
    apb_write(IrqStatusAddr, 32'h0000_0008);
    cycles(4);

    // BUSY
    // The busy bit was set when busy_o rose, so its enable raises irq_o. Its clear drops irq_o while
    // busy_o stays high, and the next rise of busy_o sets it again.
    irq_enable_write(8'h10);
    cycles(4);
    apb_write(IrqStatusAddr, 32'h0000_0010);
    cycles(4);
    if (!busy) fail("stimulus", model.now, "busy_o fell before the busy bit was cleared");
    while (busy) @(negedge clk);
    cycles(50);
    start = current();
    irq_accepts(14);
    while (!busy && current() < start + 2000) @(negedge clk);
    if (!busy) fail("stimulus", model.now, "busy_o did not rise with 14 accepts queued");

    // ENABLE WRITES
    // A write without the strobe of byte 0 leaves the enables alone.
    cycles(20);
    irq_enable_write(8'h00);
    cycles(6);
    irq_enable_write(8'h10);
    cycles(6);
    host(1'b1, IrqEnableAddr, 32'h0, 4'b1110, unused);
    cycles(6);
    apb_write(IrqStatusAddr, 32'h0000_0010);
    drain();

    // END OF THE MASK INITIALIZATION
    // init_done is enabled in the first access after a reset, and STATUS is polled until it shows
    // the end of the initialization.
    reset_chip(10);
    apb_write(IrqEnableAddr, 32'h0000_0080);
    do apb_read(StatusAddr, status); while (!status.init_done);
    cycles(8);
    apb_read(IrqStatusAddr, value);
    if (value[7:0] != 8'h80)
      fail("stimulus", model.now, $sformatf("IRQ_STATUS %02x after the initialization", value));
    program_config(setup);
    wait_live();
    drain();
    $display("  irq sources: %0d edges of irq_o timed exactly", model.irq_exact_edges);
    if (model.irq_exact_edges < 8)
      fail("test", model.now, $sformatf(
           "only %0d edges of irq_o timed exactly, 8 expected", model.irq_exact_edges));
  endtask

  // CENSUS
  // The testbench keeps every transfer of the watched columns and every accept, so that it can
  // count for itself the hits that the census must count.
  typedef struct {
    int col;
    int row;
    longint bin_abs;
    longint arrival_bin;  // bin count at the transfer
    longint cycle;
  } census_hit_t;

  typedef struct {
    int col;
    longint early;  // the column may have changed from this cycle
    longint late;  // and had changed by this one
    bit first;  // watched since the enable, so its start is unknown
  } census_bound_t;

  bit census_tracked[NumCols];
  census_hit_t census_hits[$];
  longint census_accept_bins[$];
  bit census_accept_last;
  census_bound_t census_bounds[$];
  int census_logged[$];  // col * 256 + row
  int census_watched;
  bit census_polling;
  bit census_poller_done;
  int census_poll_gap;
  bit census_overflow_seen;
  longint census_last_sample;  // last STATUS sample of any polling run
  string census_role[int];  // what the stimulus made of a pixel, for messages

  always @(posedge clk) begin
    if (model != null && rst_n && model.locked) begin
      for (int r = 0; r < NumRegions; r++) begin
        automatic int col = r * RegionCols + int'(hit[r].col);
        if (hit_valid[r] && hit_ready[r] && census_tracked[col]) begin
          automatic census_hit_t item;
          item.col = col;
          item.row = int'(hit[r].row);
          item.bin_abs = model.abs_bin -
              (((model.bin - int'(gray_decode(hit[r].bin_gray)) + 8) & 8'hFF) - 8);
          item.arrival_bin = model.abs_bin;
          item.cycle = model.now;
          census_hits.push_back(item);
        end
      end
      if (accept_in && !census_accept_last)
        census_accept_bins.push_back(model.abs_bin - (((model.bin - int'(gray_decode(bin_gray
                                     )) + 8) & 8'hFF) - 8));
      census_accept_last = accept_in;
    end
  end

  // Reads the watched column and empties the census log until census_polling drops.
  task automatic census_poll();
    status_reg_t status;
    census_log_reg_t entry;
    census_poller_done = 1'b0;
    while (census_polling) begin
      longint sample = current();
      apb_read(StatusAddr, status);
      census_overflow_seen |= status.census_overflow;
      if (int'(status.census_col) != census_watched) begin
        census_bound_t bound;
        bound.col   = int'(status.census_col);
        bound.early = census_last_sample;
        bound.late  = sample;
        bound.first = 1'b0;
        census_bounds.push_back(bound);
        census_watched = bound.col;
      end
      do begin
        apb_read(CensusLogAddr, entry);
        if (entry.valid) census_logged.push_back(int'(entry.col) * NumRows + int'(entry.row));
        if (entry[31:17] != 0) fail("census", model.now, $sformatf("CENSUS_LOG reads %08x", entry));
      end while (entry.valid);
      census_last_sample = sample;
      cycles(census_poll_gap);
    end
    census_poller_done = 1'b1;
  endtask

  task automatic census_stop();
    census_polling = 1'b0;
    while (!census_poller_done) @(negedge clk);
  endtask

  // Enables the census and tracks the columns it can reach in the given number of dwells.
  task automatic census_start(int dwells, int poll_gap);
    status_reg_t status;
    census_bound_t bound;
    longint enable_cycle = current();
    u_matrix.census_adopt = 1'b1;
    chip_config.census_enable = 1'b1;
    config_write(CtrlAddr);
    apb_read(StatusAddr, status);
    bound.col   = int'(status.census_col);
    bound.early = enable_cycle;
    bound.late  = current();
    bound.first = 1'b1;
    census_bounds.push_back(bound);
    census_watched = bound.col;
    census_last_sample = bound.late;
    for (int i = 0; i <= dwells; i++) census_tracked[(bound.col+i)%NumCols] = 1'b1;
    foreach (u_matrix.noisy[i])
      if (census_tracked[u_matrix.noisy[i].col])
        model.allow_census_mask(u_matrix.noisy[i].col, u_matrix.noisy[i].row);
    census_poll_gap = poll_gap;
    census_polling  = 1'b1;
    fork
      census_poll();
    join_none
  endtask

  function automatic bit census_covered(longint bin_abs);
    foreach (census_accept_bins[i]) begin
      longint end_abs = census_accept_bins[i] - model.latency;
      if (bin_abs <= end_abs && bin_abs > end_abs - model.window) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A hit is sure to enter the census queue only if fewer than 8 earlier hits of its column can still
  // be waiting, each until its own bin is 109 bins old. Covered hits wait as well. Two bins of margin
  // cover the check of one entry per cycle and the list-write delay.
  function automatic bit census_room(int index);
    localparam int QueueEntries = 8;
    localparam int CheckAge = 109;
    longint oldest = census_hits[index].arrival_bin - CheckAge - 2;
    int waiting = 0;
    for (int i = index - 1; i >= 0 && census_hits[i].arrival_bin >= oldest; i--)
      if (census_hits[i].col == census_hits[index].col && census_hits[i].bin_abs >= oldest) waiting++;
    return waiting < QueueEntries;
  endfunction

  // Judges every watched column. A pixel with more than the threshold of hits that were surely counted
  // must be masked, and a pixel whose countable hits cannot exceed the threshold must not be. Counting
  // waits L + W bins after a hit's bin, so the sure part of a dwell ends that long before the dwell.
  task automatic census_judge(int dwell, int threshold, ref bit must_mask[int],
                              ref bit must_not[int], output int masked_count);
    localparam longint Never = 64'h3FFF_FFFF_FFFF_FFFF;
    longint lag = BinCycles * (model.latency + model.window + 2) + 200;
    bit masked[int];
    bit logged[int];
    bit noisy[int];
    int noisy_judged = 0;
    int noisy_masked = 0;
    int noisy_open = 0;
    int open_count = 0;
    logic [ApbDataW-1:0] value;
    logic [NumRows-1:0] column;

    foreach (u_matrix.noisy[i]) noisy[u_matrix.noisy[i].col*NumRows+u_matrix.noisy[i].row] = 1'b1;

    // GOLDEN MASK, LOG AND LATCHES
    for (int col = 0; col < NumCols; col++) begin
      if (!census_tracked[col]) continue;
      census_column(col, column);
      for (int row = 0; row < NumRows; row++) if (column[row]) masked[col*NumRows+row] = 1'b1;
    end
    foreach (census_logged[i]) begin
      if (logged.exists(census_logged[i]))
        fail("census", model.now, $sformatf(
             "column %0d row %0d logged twice",
             census_logged[i] / NumRows,
             census_logged[i] % NumRows
             ));
      logged[census_logged[i]] = 1'b1;
      if (!masked.exists(census_logged[i]))
        fail("census", model.now, $sformatf(
             "column %0d row %0d logged but not masked in the golden mask",
             census_logged[i] / NumRows,
             census_logged[i] % NumRows
             ));
    end
    foreach (masked[key])
      if (!logged.exists(key))
        fail("census", model.now, $sformatf(
             "column %0d row %0d masked in the golden mask but not logged",
             key / NumRows,
             key % NumRows
             ));
    if (u_matrix.census_masked.size() != census_logged.size())
      fail("census", model.now, $sformatf(
           "%0d pixels masked in the latches, %0d logged",
           u_matrix.census_masked.size(),
           census_logged.size()
           ));
    foreach (u_matrix.census_masked[i])
      if (!logged.exists(u_matrix.census_masked[i]))
        fail("census", model.now, $sformatf(
             "latch of column %0d row %0d masked but not logged",
             u_matrix.census_masked[i] / NumRows,
             u_matrix.census_masked[i] % NumRows
             ));
    masked_count = census_logged.size();
    read_counter(CntCensusMask, value);
    if (value != census_logged.size() && !census_overflow_seen)
      fail("counters", model.now, $sformatf(
           "CNT_CENSUS_MASK reads %0d with %0d log entries", value, census_logged.size()));

    // EXPECTED DECISIONS
    foreach (census_bounds[k]) begin
      int col = census_bounds[k].col;
      bit closed = k + 1 < census_bounds.size();
      longint end_early = closed ? census_bounds[k+1].early : census_bounds[k].early + BinCycles * dwell;
      longint end_late = closed ? census_bounds[k+1].late : Never;
      // The first dwell may have started before the enable, and the last one may not have ended, so
      // neither can prove that a pixel must be masked.
      longint sure_from = census_bounds[k].first || !closed ? Never : census_bounds[k].late + 16;
      longint sure_to = end_early - lag;
      longint may_from = census_bounds[k].early - 16;
      int sure[int];
      int may[int];
      if (closed && !census_bounds[k].first) begin
        longint length = end_late - census_bounds[k].early;
        if (length < BinCycles * dwell - 16)
          fail("census", model.now, $sformatf(
               "column %0d watched for at most %0d cycles, dwell %0d bins", col, length, dwell));
      end
      foreach (census_hits[i]) begin
        census_hit_t h = census_hits[i];
        if (h.col != col || census_covered(h.bin_abs)) continue;
        if (h.cycle >= may_from && h.cycle <= end_late + 16) may[h.row]++;
        if (h.cycle >= sure_from && h.cycle <= sure_to && census_room(i)) sure[h.row]++;
      end
      for (int row = 0; row < NumRows; row++) begin
        int key = col * NumRows + row;
        int sure_hits = sure.exists(row) ? sure[row] : 0;
        int may_hits = may.exists(row) ? may[row] : 0;
        bit is_masked = masked.exists(key);
        string label = census_role.exists(
            key
        ) ? census_role[key] : noisy.exists(
            key
        ) ? "noisy" : "quiet";
        if (sure_hits > threshold) begin
          must_mask[key] = 1'b1;
          if (!is_masked)
            fail("census", model.now, $sformatf(
                 "column %0d row %0d (%s) not masked after %0d counted hits",
                 col,
                 row,
                 label,
                 sure_hits
                 ));
        end else if (may_hits <= threshold) begin
          must_not[key] = 1'b1;
          if (is_masked)
            fail("census", model.now, $sformatf(
                 "column %0d row %0d (%s) masked with at most %0d countable hits",
                 col,
                 row,
                 label,
                 may_hits
                 ));
        end else begin
          open_count++;
          if (noisy.exists(key)) noisy_open++;
        end
        if (noisy.exists(key) && closed) begin
          noisy_judged++;
          noisy_masked += is_masked;
        end
      end
    end
    $display("  census: %0d dwells seen, %0d pixels masked, %0d must be, %0d must not be, %0d open",
             census_bounds.size(), masked_count, must_mask.size(), must_not.size(), open_count);
    $display("  census: %0d of %0d noisy pixels of fully watched columns masked, %0d open",
             noisy_masked, noisy_judged, noisy_open);
  endtask

  // CENSUS UNDER TARGET-1 TRAFFIC
  // On top of the target-1 mix, each dwell gets three narrow 100-hit clusters on one spot of the
  // watched column inside trigger windows, which must not count, and one outside.
  task automatic census_traffic(longint length, int dwell);
    localparam real Correlated = 0.25;
    localparam real TriggerRate = 2.0e4;
    localparam real ClusterRate = 5.0e3;
    real trigger_per_cycle = TriggerRate * (1.0 - Correlated) / CyclesPerSecond;
    real cluster_per_cycle = ClusterRate / CyclesPerSecond;
    real correlated_share = Correlated * TriggerRate / ClusterRate;
    longint stop = current() + length;
    longint dwell_cycles = BinCycles * dwell;
    longint dwell_start = current();
    int watched = census_watched;
    int spot_row = rng.range(16, NumRows - 17);
    int aimed_inside = 0;
    int aimed_outside = 0;
    while (current() < stop || clusters_short()) begin
      longint into;
      longint cluster_abs;
      int cluster_phase;
      @(negedge clk);
      if (census_watched != watched) begin
        watched = census_watched;
        dwell_start = current();
        spot_row = rng.range(16, NumRows - 17);
      end
      into = current() - dwell_start;
      model.predict(current(), cluster_abs, cluster_phase);

      // TARGET-1 MIX
      if (rng.chance(trigger_per_cycle)) plan_accept(current() + 1);
      if (rng.chance(cluster_per_cycle)) begin
        u_matrix.cluster(300, rng.below(NumCols), rng.below(NumRows));
        model.note_cluster(cluster_abs);
        if (rng.chance(correlated_share)) begin
          longint accept_abs = cluster_abs + rng.below(model.window) + model.latency;
          plan_accept_in_bin(accept_abs, rng.below(BinCycles));
          clusters_aimed++;
        end
      end

      // CLUSTERS ON THE WATCHED COLUMN
      if (into == dwell_cycles / 10 || into == dwell_cycles / 5 || into == 3 * dwell_cycles / 10)
      begin
        longint accept_abs = cluster_abs + rng.below(model.window) + model.latency;
        u_matrix.cluster(100, watched, spot_row, 1.5, 6.0);
        plan_accept_in_bin(accept_abs, rng.below(BinCycles));
        aimed_inside++;
      end
      if (into == 3 * dwell_cycles / 5) begin
        u_matrix.cluster(100, watched, (spot_row + NumRows / 2) % NumRows, 1.5, 6.0);
        aimed_outside++;
      end
    end
    if (current() > stop) cluster_extension = current() - stop;
    $display("  census: %0d clusters on the watched column inside windows, %0d outside",
             aimed_inside, aimed_outside);
  endtask

  task automatic test_census_top(longint length);
    localparam int Dwell = 5000;
    localparam int Threshold = 2;
    tb_config_t setup = base_config(50, 4, 50);
    status_reg_t status;
    bit must_mask[int];
    bit must_not[int];
    int masked_count;
    // tracked columns reach as far as a run short of clusters can go on
    int dwells = int'((cycle_limit - DrainReserve) / (BinCycles * Dwell)) + 2;

    clusters_wanted = clusters_needed(length, 5.0e3);
    u_matrix.set_traffic(20.0e6, 40, 0.0, 0.0);
    u_matrix.add_noisy_pixels(NumCols * NumRows / 100, 1.0e5);
    u_serdes.set_ready(90, 8);
    setup.census_dwell = Dwell;
    setup.census_threshold = Threshold;
    setup.irq_enable = 8'h06;
    program_config(setup);
    wait_live();
    census_start(dwells, 200);
    census_traffic(length, Dwell);
    census_stop();
    drain();
    check_clusters();
    if (u_matrix.readout_slow != 0)
      fail("stimulus", model.now, $sformatf(
           "%0d hits took longer than 1 us to leave the matrix", u_matrix.readout_slow));
    census_polling  = 1'b1;
    census_poll_gap = 1;
    fork
      census_poll();
    join_none
    cycles(20);
    census_stop();
    census_judge(Dwell, Threshold, must_mask, must_not, masked_count);
    apb_read(StatusAddr, status);
    if (census_overflow_seen || status.census_overflow)
      fail("census", model.now, "the census log overflowed although it was read every 200 cycles");
    if (masked_count == 0) fail("test", model.now, "the census masked nothing");
    if (model.target_fraction() < 0.999)
      fail("target", model.now, $sformatf(
           "%.4f%% of in-window hits in frames, target 99.9%%", 100.0 * model.target_fraction()));
  endtask

  // CENSUS WITH SKEWED HITS
  // Per watched column: pixels 0 and 1 get six hits inside trigger windows, each delivered 41 to 50
  // bins late right behind a fresh hit of the same column. Pixels 2 and 3 get two hits inside and two
  // outside, 4 to 6 two outside, and 7 to 9 three outside, so only 7 to 9 may be masked.
  typedef struct {
    int row;
    longint stamp_abs;
    longint arrive_abs;
    int phase;
  } skew_hit_t;

  task automatic plan_skew_column(int col, longint base_abs, ref int planned_masked[$]);
    skew_hit_t hits[$];
    skew_hit_t outside[$];
    int rows[$];
    bit taken[int];
    longint window_end[4];
    int blockers = 0;

    while (rows.size() < 10) begin
      int row = rng.below(NumRows);
      if (taken.exists(row)) continue;
      taken[row] = 1'b1;
      rows.push_back(row);
    end
    foreach (window_end[j]) window_end[j] = base_abs + 120 + 200 * j;

    // outside hits: two for pixels 2 to 6, three for pixels 7 to 9
    for (int p = 2; p < 10; p++) begin
      skew_hit_t item;
      item.row = rows[p];
      repeat (p < 7 ? 2 : 3) outside.push_back(item);
    end
    outside.shuffle();

    // pixels 0 and 1: six in-window hits each, each behind a fresh outside hit
    for (int j = 0; j < 3; j++)
      for (int k = 0; k < 4; k++) begin
        skew_hit_t item;
        skew_hit_t blocker = outside[blockers++];
        item.row = rows[k/2];
        item.stamp_abs = window_end[j] - k;
        item.arrive_abs = window_end[j] + 41 + 2 * k;
        item.phase = 1;
        hits.push_back(item);
        blocker.stamp_abs = item.arrive_abs;
        blocker.arrive_abs = item.arrive_abs;
        blocker.phase = 0;
        hits.push_back(blocker);
      end

    // pixels 2 and 3: two in-window hits each, in the last window, which has no blockers
    for (int d = 0; d < 2; d++)
      for (int j = 0; j < 2; j++) begin
        skew_hit_t item;
        item.row = rows[2+d];
        item.stamp_abs = window_end[3] - 2 * j - d;
        item.arrive_abs = item.stamp_abs + rng.range(0, 48);
        item.phase = 3;
        hits.push_back(item);
      end

    // The rest of the outside hits, away from every window. The census checks a hit 109 bins after
    // its bin and holds 8 waiting hits, so these go before the first blocker and no hit is dropped.
    for (int i = blockers; i < outside.size(); i++) begin
      skew_hit_t item = outside[i];
      item.stamp_abs = base_abs + 10 + 4 * (i - blockers);
      item.arrive_abs = item.stamp_abs + rng.range(0, 8);
      item.phase = 5;
      hits.push_back(item);
    end

    hits.sort() with (item.arrive_abs * BinCycles + item.phase);
    foreach (hits[i]) begin
      longint at = model.cycle_of(hits[i].arrive_abs, hits[i].phase);
      void'(send(col, hits[i].row, hits[i].stamp_abs, rng.below(64), at, 1'b0));
    end
    foreach (window_end[j]) plan_accept_in_bin(window_end[j] + model.latency, 2);
    for (int p = 0; p < 10; p++)
      census_role[col*NumRows+rows[p]] = p < 2 ? "inside windows" : p < 4 ? "inside and outside" :
          p < 7 ? "quiet outside" : "noisy outside";
    for (int p = 7; p < 10; p++) begin
      planned_masked.push_back(col * NumRows + rows[p]);
      model.allow_census_mask(col, rows[p]);
    end
  endtask

  task automatic test_census_skew();
    localparam int Dwell = 1000;
    localparam int Threshold = 2;
    localparam int Columns = 4;
    tb_config_t setup = base_config(100, 8, 50);
    status_reg_t status;
    logic [ApbDataW-1:0] value;
    int planned_masked[$];
    bit must_mask[int];
    bit must_not[int];
    int masked_count;
    longint stop;

    u_serdes.set_ready(100, 4);
    setup.census_dwell = Dwell;
    setup.census_threshold = Threshold;
    setup.irq_enable = 8'h02;
    program_config(setup);
    wait_open();
    apb_write(IrqStatusAddr, 32'h0000_00FF);
    wait_live();
    census_start(Columns + 2, 32);

    // One column per dwell, planned as soon as its dwell is seen to start.
    for (int k = 1; k <= Columns + 1; k++) begin
      stop = current() + 4 * BinCycles * Dwell;
      while (census_bounds.size() <= k && current() < stop) @(negedge clk);
      if (census_bounds.size() <= k) begin
        fail("census", model.now, "the census column did not advance");
        break;
      end
      if (k <= Columns) plan_skew_column(census_bounds[k].col, model.abs_bin, planned_masked);
    end
    cycles(400);
    census_stop();
    census_judge(Dwell, Threshold, must_mask, must_not, masked_count);
    foreach (planned_masked[i])
      if (!must_mask.exists(planned_masked[i]))
        fail("stimulus", model.now, $sformatf(
             "column %0d row %0d was planned to be masked but is not judged so",
             planned_masked[i] / NumRows,
             planned_masked[i] % NumRows
             ));
    if (must_mask.size() != planned_masked.size())
      fail("stimulus", model.now, $sformatf(
           "%0d pixels must be masked, %0d planned", must_mask.size(), planned_masked.size()));

    // CENSUS LOG INTERRUPT
    apb_read(IrqStatusAddr, value);
    if (masked_count > 0 && !value[1])
      fail("irq", model.now, $sformatf("IRQ_STATUS %02x after census log entries", value));
    apb_write(IrqStatusAddr, 32'h0000_0002);
    expect_reg(IrqStatusAddr, 32'h0, "census_log cleared with the log empty");
    apb_read(StatusAddr, status);
    if (status.census_overflow || census_overflow_seen)
      fail("census", model.now, "census log overflow");
    if (status.census_drops != 0)
      fail("census", model.now, $sformatf(
           "%0d census hits dropped, the stimulus never has more than 8 waiting", status.census_drops));
    drain();
  endtask
