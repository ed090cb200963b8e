module tb_ctl;
  import plt_pkg::*;
  import plt_reg_pkg::*;

  localparam int unsigned Seed = 32'h00C7_1A55;
  localparam longint MaxCycles = 400_000;
  localparam int unsigned MaxWaits = 64;
  localparam int unsigned CfgW = $bits(cfg_t);
  localparam int unsigned IrqBits = 8;
  localparam logic [IrqBits-1:0] HitOverflowMask = 8'h40;  // IRQ_STATUS bit 6
  localparam longint CountMax = 64'h0000_0000_FFFF_FFFF;
  localparam longint HistoryCycles = 32;
  localparam int unsigned LogDepth = 16;

  typedef enum int {
    KindCfg,
    KindColMask,
    KindStatus,
    KindLevel,
    KindEccDouble,
    KindIrqStatus,
    KindThrottled,
    KindMaskSelect,
    KindMaskData,
    KindCensusLog,
    KindCounter,
    KindUnmapped
  } reg_kind_e;

  typedef struct {
    reg_kind_e   kind;
    int unsigned index;
  } reg_decode_t;

  typedef struct {
    int unsigned id;
    logic [ApbAddrW-1:0] addr;
    logic write;
    logic [ApbDataW-1:0] data;
    logic [3:0] strb;
    int unsigned gap;
  } apb_req_t;

  typedef struct {
    logic [ApbDataW-1:0] rdata;
    logic error;
    int unsigned waits;
    longint done_cycle;
    logic aborted;
  } apb_rsp_t;

  typedef struct {
    longint cycle;
    cfg_t   value;
  } cfg_change_t;

  localparam logic [ApbAddrW-1:0] CounterAddrs[NumCounters] = '{
      CntHitStoredAddr,
      CntHitOverflowAddr,
      CntHitLateAddr,
      CntHitMaskedAddr,
      CntColReloadAddr,
      CntLatchMismatchAddr,
      CntEccCorrectedAddr,
      CntEccUncorrectableAddr,
      CntCensusMaskAddr,
      CntAcceptAddr,
      CntVetoAddr,
      CntSkippedAddr,
      CntFrameAddr,
      CntTmrAddr
  };

  localparam logic [ApbAddrW-1:0] CfgAddrs[6] = '{
      CtrlAddr,
      TriggerAddr,
      CoincAddr,
      ThrottleAddr,
      CensusAddr,
      IrqEnableAddr
  };

  // DUT SIGNALS
  logic clk_i;
  logic rst_ni;
  logic [ApbAddrW-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbDataW-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  cfg_t cfg;
  count_event_t events;
  status_t status;
  mask_host_req_t mask_req;
  logic mask_ack;
  logic [MaskDataW-1:0] mask_rdata;
  census_log_t census_log;
  logic census_log_pop;
  logic irq;

  plt_ctl dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .paddr_i         (paddr),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (pprot),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .cfg_o           (cfg),
      .events_i        (events),
      .status_i        (status),
      .mask_req_o      (mask_req),
      .mask_ack_i      (mask_ack),
      .mask_rdata_i    (mask_rdata),
      .census_log_i    (census_log),
      .census_log_pop_o(census_log_pop),
      .irq_o           (irq)
  );

  // CLOCK, CYCLE COUNT AND WATCHDOG
  longint cycle = 0;
  int unsigned errors = 0;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = !clk_i;
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
    if (errors > 200) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // REGISTER MAP OF THE MODEL
  function automatic reg_decode_t decode(logic [ApbAddrW-1:0] addr);
    reg_decode_t result;
    result.kind  = KindUnmapped;
    result.index = 0;
    if (addr[1:0] != 2'b00) begin
      return result;
    end
    for (int unsigned i = 0; i < 6; i++) begin
      if (addr == CfgAddrs[i]) result.kind = KindCfg;
    end
    for (int unsigned i = 0; i < NumCounters; i++) begin
      if (addr == CounterAddrs[i]) begin
        result.kind  = KindCounter;
        result.index = i;
      end
    end
    if (32'(addr) >= 32'(ColMaskAddr) && 32'(addr) < 32'(ColMaskAddr) + 4 * ColMaskCount) begin
      result.kind  = KindColMask;
      result.index = (32'(addr) - 32'(ColMaskAddr)) / 4;
    end
    if (32'(addr) >= 32'(ThrottledAddr) && 32'(addr) < 32'(ThrottledAddr) + 4 * ThrottledCount) begin
      result.kind  = KindThrottled;
      result.index = (32'(addr) - 32'(ThrottledAddr)) / 4;
    end
    case (addr)
      StatusAddr: result.kind = KindStatus;
      LevelAddr: result.kind = KindLevel;
      EccDoubleAddr: result.kind = KindEccDouble;
      IrqStatusAddr: result.kind = KindIrqStatus;
      MaskSelectAddr: result.kind = KindMaskSelect;
      MaskDataAddr: result.kind = KindMaskData;
      CensusLogAddr: result.kind = KindCensusLog;
      default: ;
    endcase
    return result;
  endfunction

  function automatic logic [31:0] byte_merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] result = old;
    for (int unsigned i = 0; i < 4; i++) begin
      if (strb[i]) result[8*i+:8] = data[8*i+:8];
    end
    return result;
  endfunction

  function automatic int unsigned limit(int unsigned value, int unsigned low, int unsigned high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic logic [31:0] cfg_image(logic [ApbAddrW-1:0] addr, cfg_t value);
    logic [31:0] word = '0;
    case (addr)
      CtrlAddr: begin
        word[31:16] = value.layer_enable;
        word[3] = value.throttle_enable;
        word[2] = value.census_enable;
        word[1] = value.sweep_enable;
        word[0] = value.mode;
      end
      TriggerAddr: begin
        word[22:16] = value.late_limit;
        word[11:8]  = value.window;
        word[6:0]   = value.latency;
      end
      CoincAddr: begin
        word[25:16] = value.dead_time;
        word[10:8]  = value.coinc_layers;
        word[5:0]   = value.stretch;
      end
      ThrottleAddr: begin
        word[23:16] = value.throttle_count;
        word[15:0]  = value.throttle_interval;
      end
      CensusAddr: begin
        word[23:16] = value.census_threshold;
        word[15:0]  = value.census_dwell;
      end
      IrqEnableAddr: word[7:0] = value.irq_enable;
      default: ;
    endcase
    return word;
  endfunction

  // Clamp limits are written out as numbers here, independent of the register package.
  function automatic cfg_t cfg_written(logic [ApbAddrW-1:0] addr, cfg_t value, logic [31:0] word);
    case (addr)
      CtrlAddr: begin
        value.layer_enable = word[31:16];
        value.throttle_enable = word[3];
        value.census_enable = word[2];
        value.sweep_enable = word[1];
        value.mode = trig_mode_e'(word[0]);
      end
      TriggerAddr: begin
        value.late_limit = 7'(limit(word[22:16], 25, 100));
        value.window = 4'(limit(word[11:8], 1, 8));
        value.latency = 7'(limit(word[6:0], 25, 100));
      end
      CoincAddr: begin
        value.dead_time = 10'(limit(word[25:16], 8, 1023));
        value.coinc_layers = 3'(limit(word[10:8], 2, 4));
        value.stretch = 6'(limit(word[5:0], 1, 32));
      end
      ThrottleAddr: begin
        value.throttle_count = word[23:16];
        value.throttle_interval = word[15:0];
      end
      CensusAddr: begin
        value.census_threshold = word[23:16];
        value.census_dwell = word[15:0];
      end
      IrqEnableAddr: value.irq_enable = word[7:0];
      default: ;
    endcase
    return value;
  endfunction

  function automatic longint ones(logic [NumRegions-1:0] bits);
    return longint'($countones(bits));
  endfunction

  function automatic cfg_t majority(cfg_t a, cfg_t b, cfg_t c);
    return (a & b) | (a & c) | (b & c);
  endfunction

  // MODEL STATE
  cfg_t m_cfg;  // after every completed write
  cfg_t cfg_visible;  // what cfg_o must show in the current cycle
  cfg_change_t cfg_changes[$];
  logic [10:0] m_select;
  longint count_base[NumCounters];
  longint count_from[NumCounters];  // cumulative events already excluded
  longint cum[NumCounters];
  census_log_t log_queue[$];
  logic [31:0] mask_memory[2048];

  status_t status_at[longint];
  census_log_t log_at[longint];
  logic [10:0] ecc_at[longint];
  logic [IrqBits-1:0] source_at[longint];
  logic [IrqBits-1:0] sticky_at[longint];
  logic [IrqBits-1:0] clear_at[longint];
  logic [IrqBits-1:0] enable_at[longint];
  longint cum_at[longint][NumCounters];
  cfg_t cfg_at[longint];
  logic [2:0][CfgW-1:0] upset_at[longint];
  logic [2:0][CfgW-1:0] glitch_at[longint];  // voter outputs, one cycle

  // HOST AND MONITOR STATE
  apb_req_t req_queue[$];
  apb_rsp_t responses[int unsigned];
  int unsigned next_id = 0;
  apb_req_t host_current;
  bit host_busy = 0;
  bit host_done = 0;
  bit hold_through_reset = 0;
  int unsigned host_waits = 0;
  longint capture_cycle = 0;
  bit capture_after_reset = 0;
  bit was_reset = 1;

  mask_host_req_t mask_seen[$];
  mask_host_req_t responder_request;
  bit responder_busy = 0;
  int unsigned responder_count = 0;
  int forced_delay = -1;
  int unsigned mask_delay = 0;
  logic [31:0] mask_read_value;

  int unsigned event_density = 0;
  count_event_t event_extra = '0;
  bit status_random = 0;
  int unsigned census_push_rate = 0;
  logic [2:0][CfgW-1:0] upset_copies;
  logic [2:0][CfgW-1:0] glitch_lines;  // inputs of the glitched voter

  int unsigned stat_transfers = 0;
  int unsigned stat_errors_expected = 0;
  int unsigned stat_mask = 0;
  int unsigned stat_pops = 0;
  int unsigned stat_upsets = 0;
  int unsigned stat_waited = 0;

  function automatic void model_reset();
    m_cfg = CfgReset;
    cfg_visible = CfgReset;
    cfg_changes.delete();
    m_select = '0;
    for (int unsigned k = 0; k < NumCounters; k++) begin
      count_base[k] = 0;
      count_from[k] = 0;
      cum[k] = 0;
    end
    log_queue.delete();
    status_at.delete();
    log_at.delete();
    ecc_at.delete();
    source_at.delete();
    sticky_at.delete();
    clear_at.delete();
    enable_at.delete();
    cum_at.delete();
    cfg_at.delete();
    glitch_at.delete();
    mask_seen.delete();
  endfunction

  function automatic longint cum_before(longint t, int unsigned k);
    if (cum_at.exists(t)) return cum_at[t][k];
    return 0;
  endfunction

  function automatic longint expected_count(longint s, int unsigned k);
    longint total = count_base[k] + cum_before(s - 3, k) - count_from[k];
    return (total > CountMax) ? CountMax : total;
  endfunction

  // APB HOST
  task automatic bus_idle();
    psel = 1'b0;
    penable = 1'b0;
    paddr = ApbAddrW'($urandom);
    pwrite = 1'($urandom);
    pwdata = $urandom;
    pstrb = 4'($urandom);
    pprot = 3'($urandom);
  endtask

  always @(negedge clk_i) begin
    if (!rst_ni && !hold_through_reset) begin
      if (host_busy) begin
        responses[host_current.id] = '{
            rdata: '0,
            error: 1'b0,
            waits: 0,
            done_cycle: cycle,
            aborted: 1'b1
        };
        host_busy = 0;
        host_done = 0;
      end
      bus_idle();
    end else if (rst_ni) begin
      if (host_done) begin
        host_busy = 0;
        host_done = 0;
      end
      if (host_busy) begin
        penable = 1'b1;
      end else if (req_queue.size() != 0 && req_queue[0].gap != 0) begin
        req_queue[0].gap--;
        bus_idle();
      end else if (req_queue.size() != 0) begin
        host_current = req_queue.pop_front();
        host_busy = 1;
        host_waits = 0;
        psel = 1'b1;
        penable = 1'b0;
        paddr = host_current.addr;
        pwrite = host_current.write;
        pwdata = host_current.data;
        pstrb = host_current.write ? host_current.strb : 4'b0000;
        pprot = 3'($urandom);
      end else begin
        bus_idle();
      end
    end
  end

  task automatic apb_submit(input logic [ApbAddrW-1:0] addr, input logic write,
                            input logic [31:0] data, input logic [3:0] strb, input int unsigned gap,
                            output int unsigned id);
    apb_req_t request;
    id = next_id++;
    request = '{id: id, addr: addr, write: write, data: data, strb: strb, gap: gap};
    req_queue.push_back(request);
  endtask

  task automatic apb_wait(input int unsigned id, output apb_rsp_t response);
    while (!responses.exists(id)) @(negedge clk_i);
    response = responses[id];
  endtask

  task automatic apb_write(input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input int unsigned gap = 0);
    int unsigned id;
    apb_rsp_t response;
    apb_submit(addr, 1'b1, data, strb, gap, id);
    apb_wait(id, response);
  endtask

  task automatic apb_read(input logic [ApbAddrW-1:0] addr, output logic [31:0] data,
                          input int unsigned gap = 0);
    int unsigned id;
    apb_rsp_t response;
    apb_submit(addr, 1'b0, '0, 4'h0, gap, id);
    apb_wait(id, response);
    data = response.rdata;
  endtask

  task automatic idle_cycles(int unsigned count);
    repeat (count) @(negedge clk_i);
  endtask

  // GOLDEN MASK RESPONDER
  always @(negedge clk_i) begin
    mask_ack   = 1'b0;
    mask_rdata = $urandom;
    if (!rst_ni) begin
      responder_busy = 0;
    end else if (mask_req.valid) begin
      if (!responder_busy) begin
        responder_busy = 1;
        responder_request = mask_req;
        mask_seen.push_back(mask_req);
        responder_count = (forced_delay >= 0) ? forced_delay : $urandom_range(0, 6);
        mask_delay = responder_count;
      end else if (mask_req !== responder_request) begin
        fail("mask request changed before its ack");
      end
      if (responder_count == 0) begin
        mask_ack = 1'b1;
        if (mask_req.write) begin
          mask_memory[{mask_req.region, mask_req.addr}] = mask_req.wdata;
        end else begin
          mask_rdata = mask_memory[{mask_req.region, mask_req.addr}];
          mask_read_value = mask_rdata;
        end
        responder_busy = 0;
      end else begin
        responder_count--;
      end
    end
  end

  // EVENT, STATUS AND CENSUS LOG SOURCES
  // Driven 1 ns after the falling edge, so that a test can set a source at the edge itself.
  always @(negedge clk_i) begin
    #1;
    events = event_extra;
    if (event_density != 0) begin
      for (int unsigned i = 0; i < $bits(count_event_t); i++) begin
        events[i] = events[i] | ($urandom_range(0, 99) < event_density);
      end
    end

    if (status_random) begin
      if ($urandom_range(0, 7) == 0) begin
        status.busy = 1'($urandom);
        status.queue_level = QueueLevelW'($urandom);
        status.derand_level = DerandLevelW'($urandom);
        status.throttled = {8{$urandom}};
        status.init_done = 1'($urandom);
        status.census_col = 8'($urandom);
        status.census_log_overflow = 1'($urandom);
        status.census_drops = 8'($urandom);
      end
      status.ecc_double = ($urandom_range(0, 30) == 0);
      status.ecc_double_addr = 11'($urandom);
    end

    if (census_push_rate != 0 && $urandom_range(
            0, 99
        ) < census_push_rate && log_queue.size() < LogDepth) begin
      log_queue.push_back('{valid: 1'b1, col: 8'($urandom), row: 8'($urandom)});
    end
    if (log_queue.size() != 0) begin
      census_log = log_queue[0];
    end else begin
      census_log = '{valid: 1'b0, col: 8'($urandom), row: 8'($urandom)};
    end
  end

  // TRANSFER CHECK
  // Predicts the response of the transfer that completes in cycle t, checks it and updates the model.
  function automatic bit complete_transfer(longint t);
    apb_req_t request = host_current;
    reg_decode_t target = decode(request.addr);
    longint s = capture_cycle;
    logic [31:0] expected_data = '0;
    logic expected_error = 1'b0;
    int unsigned expected_waits = capture_after_reset ? 1 : 0;
    bit expected_pop = 0;
    bit expect_mask = 0;

    case (target.kind)
      KindCfg: begin
        if (request.write) begin
          m_cfg = cfg_written(
              request.addr,
              m_cfg,
              byte_merge(
                  cfg_image(request.addr, m_cfg), request.data, request.strb)
          );
          cfg_changes.push_back('{cycle: t + 1, value: m_cfg});
        end else begin
          expected_data = cfg_image(request.addr, m_cfg);
        end
      end
      KindColMask: begin
        if (request.write) begin
          m_cfg.col_mask[target.index*32+:32] =
              byte_merge(m_cfg.col_mask[target.index*32+:32], request.data, request.strb);
          cfg_changes.push_back('{cycle: t + 1, value: m_cfg});
        end else begin
          expected_data = m_cfg.col_mask[target.index*32+:32];
        end
      end
      KindStatus, KindLevel, KindEccDouble, KindThrottled: begin
        if (request.write) begin
          expected_error = 1'b1;
        end else if (target.kind == KindStatus) begin
          expected_data[23:16] = status_at[s].census_drops;
          expected_data[15:8] = status_at[s].census_col;
          expected_data[2] = status_at[s].census_log_overflow;
          expected_data[1] = status_at[s].init_done;
          expected_data[0] = status_at[s].busy;
        end else if (target.kind == KindLevel) begin
          expected_data[20:16] = status_at[s].queue_level;
          expected_data[11:0]  = status_at[s].derand_level;
        end else if (target.kind == KindEccDouble) begin
          expected_data[10:0] = ecc_at[s];
        end else begin
          expected_data = status_at[s].throttled[target.index*32+:32];
        end
      end
      KindIrqStatus: begin
        if (request.write) begin
          clear_at[t] = 8'(byte_merge('0, request.data, request.strb));
        end else begin
          expected_data[7:0] = sticky_at[s];
        end
      end
      KindMaskSelect: begin
        if (request.write) begin
          m_select = 11'(byte_merge(32'(m_select), request.data, request.strb));
        end else begin
          expected_data[10:0] = m_select;
        end
      end
      KindMaskData: begin
        if (request.write && request.strb != 4'hF) begin
          expected_error = 1'b1;
        end else begin
          expect_mask = 1;
          expected_waits = mask_delay + 1;
          if (!request.write) expected_data = mask_read_value;
        end
      end
      KindCensusLog: begin
        if (request.write) begin
          expected_error = 1'b1;
        end else if (log_at[s].valid) begin
          expected_data = {15'b0, 1'b1, log_at[s].col, log_at[s].row};
          expected_pop  = 1;
        end
      end
      KindCounter: begin
        if (request.write) begin
          if (request.strb != 4'h0) begin
            count_base[target.index] = 0;
            count_from[target.index] = cum_before(t - 3, target.index);
          end
        end else begin
          expected_data = 32'(expected_count(s, target.index));
        end
      end
      default: expected_error = 1'b1;
    endcase

    if (expect_mask) begin
      if (mask_seen.size() != 1) begin
        fail($sformatf("%0d mask requests for one MASK_DATA access", mask_seen.size()));
      end else begin
        mask_host_req_t seen = mask_seen.pop_front();
        if (seen.write !== request.write || {seen.region, seen.addr} !== m_select
            || (request.write && seen.wdata !== request.data)) begin
          fail($sformatf(
               "mask request %p does not match select %h data %h", seen, m_select, request.data));
        end
      end
      stat_mask++;
    end else if (mask_seen.size() != 0) begin
      fail($sformatf("unexpected mask request for address %h", request.addr));
      mask_seen.delete();
    end

    if (pslverr !== expected_error) begin
      fail($sformatf(
           "%s %h: pslverr %b, expected %b",
           request.write ? "write" : "read",
           request.addr,
           pslverr,
           expected_error
           ));
    end
    if (prdata !== expected_data && !request.write) begin
      fail($sformatf("read %h: %h, expected %h", request.addr, prdata, expected_data));
    end
    if (host_waits != expected_waits) begin
      fail($sformatf(
           "%s %h: %0d wait states, expected %0d",
           request.write ? "write" : "read",
           request.addr,
           host_waits,
           expected_waits
           ));
    end

    responses[request.id] = '{
        rdata: prdata,
        error: pslverr,
        waits: host_waits,
        done_cycle: t,
        aborted: 1'b0
    };
    stat_transfers++;
    if (expected_error) stat_errors_expected++;
    if (host_waits != 0) stat_waited++;
    if (expected_pop) begin
      void'(log_queue.pop_front());
      stat_pops++;
    end
    return expected_pop;
  endfunction

  // PER-CYCLE MODEL AND CHECKS
  // Runs 1 ns before each rising edge, when every input of the cycle is settled.
  always @(negedge clk_i) begin
    #4;
    monitor_cycle(cycle);
  end

  task automatic monitor_cycle(longint t);
    bit expected_pop = 0;
    logic [IrqBits-1:0] source;
    logic expected_irq;
    cfg_t copy[3];
    cfg_t glitch_now;
    cfg_t true_vote;

    if (!rst_ni) begin
      if (pready !== 1'b0) fail("pready high in reset");
      if (mask_req.valid !== 1'b0) fail("mask request in reset");
      if (census_log_pop !== 1'b0) fail("census log pop in reset");
      model_reset();
      was_reset = 1;
      return;
    end

    // TRANSFER
    if (psel && (!penable || was_reset)) begin
      capture_cycle = t;
      capture_after_reset = penable;
    end
    was_reset = 0;

    while (cfg_changes.size() != 0 && cfg_changes[0].cycle <= t) begin
      cfg_visible = cfg_changes.pop_front().value;
    end
    if (upset_at.exists(t - 1)) begin
      cfg_t flip = majority(upset_at[t-1][0], upset_at[t-1][1], upset_at[t-1][2]);
      cfg_visible = cfg_visible ^ flip;
      m_cfg = m_cfg ^ flip;
    end

    status_at[t] = status;
    log_at[t] = census_log;

    if (psel && penable && pready) begin
      expected_pop = complete_transfer(t);
      host_done = 1;
    end else if (psel && penable) begin
      host_waits++;
      if (host_waits > MaxWaits) $fatal(1, "transfer to %h never completes", paddr);
    end

    // COUNTERS
    cum[CntHitStored] += ones(events.hit_stored);
    cum[CntHitOverflow] += ones(events.hit_overflow);
    cum[CntHitLate] += ones(events.hit_late);
    cum[CntHitMasked] += ones(events.hit_masked);
    cum[CntColReload] += ones(events.col_reload);
    cum[CntLatchMismatch] += ones(events.latch_mismatch);
    cum[CntEccCorrected] += ones(events.ecc_corrected);
    cum[CntEccUncorrectable] += ones(events.ecc_uncorrectable);
    cum[CntCensusMask] += events.census_mask;
    cum[CntAccept] += events.accept;
    cum[CntVeto] += events.veto;
    cum[CntSkipped] += events.skipped;
    cum[CntFrame] += events.frame;
    // An upset or voter glitch in cycle t - 1 makes the copies disagree in cycle t
    if (upset_at.exists(t - 1) || glitch_at.exists(t - 1)) cum[CntTmr] += 1;
    foreach (cum[k]) cum_at[t][k] = cum[k];

    // DOUBLE-ERROR ADDRESS
    if (status_at.exists(t - 1) && status_at[t-1].ecc_double) begin
      ecc_at[t] = status_at[t-1].ecc_double_addr;
    end else begin
      ecc_at[t] = ecc_at.exists(t - 1) ? ecc_at[t-1] : '0;
    end

    // INTERRUPT
    source = '0;
    source[0] = status.ecc_double;
    source[1] = census_log.valid;
    source[2] = status.census_log_overflow &&
        !(status_at.exists(t - 1) && status_at[t-1].census_log_overflow);
    source[3] = events.skipped;
    source[4] = status.busy && !(status_at.exists(t - 1) && status_at[t-1].busy);
    source[5] = upset_at.exists(t - 1) || glitch_at.exists(t - 1);
    source[6] = |events.hit_overflow;
    source[7] = status.init_done && !(status_at.exists(t - 1) && status_at[t-1].init_done);
    source_at[t] = source;

    sticky_at[t] = '0;
    if (sticky_at.exists(t - 1)) begin
      sticky_at[t] = sticky_at[t-1] & ~(clear_at.exists(t - 1) ? clear_at[t-1] : '0);
    end
    if (source_at.exists(t - 2)) sticky_at[t] |= source_at[t-2] & ~HitOverflowMask;
    // hit_overflow arrives as the registered append status, one cycle after the drop
    if (source_at.exists(t - 1)) sticky_at[t] |= source_at[t-1] & HitOverflowMask;
    // A glitch of voter 0 shows on cfg_o and on the interrupt enable for its cycle only.
    glitch_now = glitch_at.exists(t) ? cfg_t'(glitch_at[t][0]) : '0;
    enable_at[t] = cfg_visible.irq_enable ^ glitch_now.irq_enable;
    expected_irq = sticky_at.exists(t - 1) && |(sticky_at[t-1] & enable_at[t-1]);

    // OUTPUT CHECKS
    true_vote = cfg ^ glitch_now;
    if (true_vote !== cfg_visible) begin
      fail($sformatf("cfg_o %h, expected %h", cfg, cfg_visible));
      cfg_visible = cfg;
    end
    if (census_log_pop !== expected_pop) fail($sformatf("census_log_pop %b", census_log_pop));
    if (irq !== expected_irq) fail($sformatf("irq_o %b, expected %b", irq, expected_irq));

    copy[0] = dut.u_cfg_tmr.copy0_q;
    copy[1] = ~dut.u_cfg_tmr.copy1_q;
    copy[2] = dut.u_cfg_tmr.copy2_q;
    for (int unsigned k = 0; k < 3; k++) begin
      cfg_t expected_copy = true_vote;
      if (upset_at.exists(t - 1)) expected_copy = cfg_at[t-1] ^ upset_at[t-1][k];
      if (glitch_at.exists(t - 1)) expected_copy = true_vote ^ glitch_at[t-1][k];
      if (copy[k] !== expected_copy) begin
        fail($sformatf("TMR copy %0d %h, expected %h", k, copy[k], expected_copy));
      end
    end
    cfg_at[t] = true_vote;

    // HISTORY
    status_at.delete(t - HistoryCycles);
    log_at.delete(t - HistoryCycles);
    ecc_at.delete(t - HistoryCycles);
    source_at.delete(t - HistoryCycles);
    sticky_at.delete(t - HistoryCycles);
    clear_at.delete(t - HistoryCycles);
    enable_at.delete(t - HistoryCycles);
    cum_at.delete(t - HistoryCycles);
    cfg_at.delete(t - HistoryCycles);
    glitch_at.delete(t - HistoryCycles);
  endtask

  // TESTS
  task automatic test_first_cycle_after_reset();
    int unsigned id;
    apb_rsp_t response;
    longint released;

    rst_ni = 1'b0;
    idle_cycles(4);
    apb_submit(TriggerAddr, 1'b0, '0, '0, 0, id);
    @(posedge clk_i);
    #2 rst_ni = 1'b1;
    released = cycle;
    apb_wait(id, response);
    if (response.done_cycle != released + 1 || response.waits != 0) begin
      fail($sformatf(
           "first access after reset done in cycle %0d with %0d waits (reset ended %0d)",
           response.done_cycle,
           response.waits,
           released
           ));
    end
    if (response.rdata !== TriggerReset) fail("first read after reset");
  endtask

  task automatic test_reset_values();
    logic [31:0] value;
    if (cfg !== CfgReset) fail("cfg_o differs from CfgReset after reset");

    apb_read(CtrlAddr, value);
    if (value !== CtrlReset) fail($sformatf("CTRL reset %h", value));
    apb_read(TriggerAddr, value);
    if (value !== TriggerReset) fail($sformatf("TRIGGER reset %h", value));
    apb_read(CoincAddr, value);
    if (value !== CoincReset) fail($sformatf("COINC reset %h", value));
    apb_read(ThrottleAddr, value);
    if (value !== ThrottleReset) fail($sformatf("THROTTLE reset %h", value));
    apb_read(CensusAddr, value);
    if (value !== CensusReset) fail($sformatf("CENSUS reset %h", value));
    apb_read(IrqEnableAddr, value);
    if (value !== IrqEnableReset) fail($sformatf("IRQ_ENABLE reset %h", value));
    apb_read(IrqStatusAddr, value);
    if (value !== IrqStatusReset) fail($sformatf("IRQ_STATUS reset %h", value));
    apb_read(MaskSelectAddr, value);
    if (value !== MaskSelectReset) fail($sformatf("MASK_SELECT reset %h", value));
    for (int unsigned i = 0; i < ColMaskCount; i++) begin
      apb_read(ColMaskAddr + 12'(4 * i), value);
      if (value !== ColMaskReset) fail($sformatf("COL_MASK%0d reset %h", i, value));
    end
    for (int unsigned k = 0; k < NumCounters; k++) begin
      apb_read(CounterAddrs[k], value);
      if (value !== CounterReset) fail($sformatf("counter %0d reset %h", k, value));
    end
    apb_read(EccDoubleAddr, value);
    if (value !== '0) fail($sformatf("ECC_DOUBLE reset %h", value));
  endtask

  // Every word address once, read and written, and some misaligned ones.
  task automatic test_address_sweep();
    logic [31:0] value;
    for (int unsigned a = 0; a < 4096; a += 4) begin
      apb_read(12'(a), value);
    end
    for (int unsigned a = 0; a < 4096; a += 4) begin
      reg_decode_t target = decode(12'(a));
      if (target.kind inside {KindUnmapped, KindStatus, KindLevel, KindEccDouble, KindThrottled,
                       KindCensusLog}) begin
        apb_write(12'(a), $urandom, 4'($urandom), $urandom_range(0, 1));
      end
    end
    for (int unsigned i = 0; i < 64; i++) begin
      logic [ApbAddrW-1:0] addr = 12'($urandom_range(0, 12'h13F)) | 12'($urandom_range(1, 3));
      if ($urandom_range(0, 1) == 1) apb_write(addr, $urandom);
      else apb_read(addr, value);
    end
  endtask

  task automatic test_writable_registers();
    logic [31:0] value;
    logic [ApbAddrW-1:0] writable[$];
    writable = '{
        CtrlAddr,
        TriggerAddr,
        CoincAddr,
        ThrottleAddr,
        CensusAddr,
        IrqEnableAddr,
        MaskSelectAddr
    };
    for (int unsigned i = 0; i < ColMaskCount; i++) writable.push_back(ColMaskAddr + 12'(4 * i));

    foreach (writable[i]) begin
      apb_write(writable[i], $urandom);
      apb_read(writable[i], value);
    end
    for (int unsigned n = 0; n < 400; n++) begin
      logic [ApbAddrW-1:0] addr = writable[$urandom_range(0, writable.size()-1)];
      apb_write(addr, $urandom, 4'($urandom), $urandom_range(0, 2));
      apb_read(addr, value, $urandom_range(0, 1));
    end
  endtask

  task automatic test_clamping();
    logic [31:0] value;
    int unsigned latency_values[] = '{0, 1, 24, 25, 26, 60, 99, 100, 101, 127};
    int unsigned window_values[] = '{0, 1, 2, 7, 8, 9, 15};
    int unsigned stretch_values[] = '{0, 1, 2, 31, 32, 33, 63};
    int unsigned layer_values[] = '{0, 1, 2, 3, 4, 5, 7};
    int unsigned dead_values[] = '{0, 1, 7, 8, 9, 500, 1023};

    foreach (latency_values[i]) begin
      int unsigned w = window_values[i%window_values.size()];
      int unsigned late = latency_values[(i+3)%latency_values.size()];
      apb_write(TriggerAddr, (32'(late) << 16) | (32'(w) << 8) | 32'(latency_values[i]));
      apb_read(TriggerAddr, value);
    end
    foreach (dead_values[i]) begin
      int unsigned layers = layer_values[i];
      int unsigned stretch = stretch_values[i];
      apb_write(CoincAddr, (32'(dead_values[i]) << 16) | (32'(layers) << 8) | 32'(stretch));
      apb_read(CoincAddr, value);
    end

    // Only the upper byte of dead_time is written, so the clamp sees the merged value.
    apb_write(CoincAddr, 32'h0000_0000, 4'b0100);
    apb_read(CoincAddr, value);
    apb_write(TriggerAddr, 32'h00FF_FFFF, 4'b0001);
    apb_read(TriggerAddr, value);
    if (cfg.latency != 7'd100 || value[6:0] != 7'd100) fail("latency clamp to 100");
  endtask

  task automatic test_mask_access();
    logic [31:0] value;
    for (int unsigned n = 0; n < 60; n++) begin
      apb_write(MaskSelectAddr, $urandom);
      case ($urandom_range(
          0, 3
      ))
        0: apb_write(MaskDataAddr, $urandom);
        1: apb_read(MaskDataAddr, value);
        2: apb_write(MaskDataAddr, $urandom, 4'($urandom_range(0, 14)));
        default: begin
          apb_write(MaskDataAddr, $urandom, 4'hF, $urandom_range(0, 3));
          apb_read(MaskDataAddr, value);
        end
      endcase
    end

    forced_delay = 12;
    apb_read(MaskDataAddr, value);
    forced_delay = 0;
    apb_write(MaskDataAddr, 32'hA5A5_0F0F);
    apb_read(MaskDataAddr, value);
    if (value !== 32'hA5A5_0F0F) fail("mask word read back");
    forced_delay = -1;
  endtask

  task automatic test_census_log();
    logic [31:0] value;
    int unsigned ids[$];
    int unsigned id;
    apb_rsp_t response;

    @(negedge clk_i);
    for (int unsigned i = 0; i < 5; i++) begin
      log_queue.push_back('{valid: 1'b1, col: 8'(17 * i + 3), row: 8'(200 - i)});
    end
    for (int unsigned i = 0; i < 7; i++) begin
      apb_submit(CensusLogAddr, 1'b0, '0, '0, 0, id);
      ids.push_back(id);
    end
    foreach (ids[i]) begin
      apb_wait(ids[i], response);
      if (i < 5 && response.rdata !== {15'b0, 1'b1, 8'(17 * i + 3), 8'(200 - i)}) begin
        fail($sformatf("census log entry %0d read %h", i, response.rdata));
      end
      if (i >= 5 && response.rdata !== '0) fail("empty census log reads nonzero");
    end
    apb_write(CensusLogAddr, 32'h1_0000);
  endtask

  task automatic test_status();
    logic [31:0] value;
    @(negedge clk_i);
    status = '0;
    status.busy = 1'b1;
    status.queue_level = 5'd13;
    status.derand_level = 12'd1600;
    status.throttled = {
      32'h8000_0001, 32'h0, 32'h1234_5678, 32'h0, 32'hFFFF_FFFF, 32'h0, 32'h0, 32'h0000_0100
    };
    status.init_done = 1'b1;
    status.census_col = 8'd201;
    status.census_log_overflow = 1'b1;
    apb_read(StatusAddr, value);
    if (value !== 32'h0000_C907) fail($sformatf("STATUS %h", value));
    apb_read(LevelAddr, value);
    if (value !== 32'h000D_0640) fail($sformatf("LEVEL %h", value));
    for (int unsigned i = 0; i < ThrottledCount; i++) begin
      apb_read(ThrottledAddr + 12'(4 * i), value);
    end

    @(negedge clk_i);
    status.ecc_double = 1'b1;
    status.ecc_double_addr = 11'h5A3;
    @(negedge clk_i);
    status.ecc_double = 1'b0;
    status.ecc_double_addr = 11'h0;
    apb_read(EccDoubleAddr, value);
    if (value !== 32'h0000_05A3) fail($sformatf("ECC_DOUBLE %h", value));
  endtask

  task automatic test_interrupts();
    logic [31:0] value;
    apb_write(IrqStatusAddr, 32'hFF);
    apb_write(IrqEnableAddr, 32'hFF);
    idle_cycles(4);
    apb_write(IrqStatusAddr, 32'hFF);
    apb_read(IrqStatusAddr, value);

    for (int unsigned bit_index = 0; bit_index < IrqBits; bit_index++) begin
      @(negedge clk_i);
      case (bit_index)
        0: status.ecc_double = 1'b1;
        1: log_queue.push_back('{valid: 1'b1, col: 8'd9, row: 8'd99});
        2: status.census_log_overflow = 1'b0;
        3: event_extra.skipped = 1'b1;
        4: status.busy = 1'b0;
        6: event_extra.hit_overflow = 8'h10;
        7: status.init_done = 1'b0;
        default: ;
      endcase
      @(negedge clk_i);
      status.ecc_double = 1'b0;
      event_extra = '0;
      status.census_log_overflow = 1'b1;
      status.busy = 1'b1;
      status.init_done = 1'b1;
      if (bit_index == 5) inject_upset({CfgW'(0), CfgW'(1) << 40, CfgW'(0)});
      idle_cycles(4);
      apb_read(IrqStatusAddr, value);
      if (value[bit_index] !== 1'b1) fail($sformatf("irq bit %0d", bit_index));
      apb_write(IrqStatusAddr, 32'(1) << bit_index, 4'b0001);
      apb_read(IrqStatusAddr, value);
      apb_read(CensusLogAddr, value);
      apb_write(IrqStatusAddr, 32'hFF, 4'b0000);
      apb_write(IrqStatusAddr, 32'hFF);
      apb_write(IrqEnableAddr, 32'(8'($urandom)));
      idle_cycles(2);
      apb_write(IrqEnableAddr, 32'hFF);
    end

    // The census log source is a level, so the bit comes back while the log holds an entry.
    @(negedge clk_i);
    log_queue.push_back('{valid: 1'b1, col: 8'd1, row: 8'd2});
    idle_cycles(4);
    apb_write(IrqStatusAddr, 32'h2);
    idle_cycles(2);
    apb_read(IrqStatusAddr, value);
    if (value[1] !== 1'b1 || irq !== 1'b1) fail("census log interrupt does not persist");
    apb_read(CensusLogAddr, value);
    idle_cycles(2);
    apb_write(IrqStatusAddr, 32'hFF);
    apb_write(IrqEnableAddr, 32'h00);
    idle_cycles(2);
    if (irq !== 1'b0) fail("irq_o stays high after clear");
  endtask

  task automatic read_all_counters();
    logic [31:0] value;
    for (int unsigned k = 0; k < NumCounters; k++) begin
      apb_read(CounterAddrs[k], value, $urandom_range(0, 1));
    end
  endtask

  task automatic test_counters();
    logic [NumCounters-1:0][CounterW-1:0] preload;
    logic [31:0] value;

    event_density = 30;
    repeat (20) begin
      idle_cycles($urandom_range(10, 100));
      read_all_counters();
      apb_write(CounterAddrs[$urandom_range(0, NumCounters-1)], $urandom, 4'($urandom));
      event_density = $urandom_range(1, 90);
    end
    event_density = 0;
    idle_cycles(5);
    read_all_counters();

    // A write without byte strobes must not clear.
    event_density = 50;
    idle_cycles(20);
    event_density = 0;
    for (int unsigned k = 0; k < NumCounters; k++) apb_write(CounterAddrs[k], 32'h0, 4'b0000);
    read_all_counters();
    for (int unsigned k = 0; k < NumCounters - 1; k++) begin
      apb_read(CounterAddrs[k], value);
      if (value == 32'h0) fail($sformatf("counter %0d cleared without strobes", k));
    end

    // SATURATION
    @(negedge clk_i);
    for (int unsigned k = 0; k < NumCounters; k++) preload[k] = 32'hFFFF_FFF0 - 32'(k);
    force dut.u_counters.count_q = preload;
    for (int unsigned k = 0; k < NumCounters; k++) begin
      count_base[k] = 64'(preload[k]);
      count_from[k] = cum_before(cycle - 3, k);
    end
    #1 release dut.u_counters.count_q;
    event_density = 100;
    idle_cycles(30);
    event_density = 0;
    idle_cycles(5);
    for (int unsigned k = 0; k < NumCounters - 1; k++) begin
      apb_read(CounterAddrs[k], value);
      if (value !== 32'hFFFF_FFFF) fail($sformatf("counter %0d not saturated: %h", k, value));
    end
    event_density = 100;
    idle_cycles(6);
    event_density = 0;
    idle_cycles(5);
    read_all_counters();
    for (int unsigned k = 0; k < NumCounters; k++) apb_write(CounterAddrs[k], 32'h0);
    read_all_counters();
  endtask

  task automatic test_random_traffic();
    logic [ApbAddrW-1:0] addr;
    int unsigned id;
    int unsigned ids[$];
    apb_rsp_t response;

    event_density = 10;
    status_random = 1;
    census_push_rate = 5;
    for (int unsigned n = 0; n < 3000; n++) begin
      case ($urandom_range(
          0, 9
      ))
        0: addr = CfgAddrs[$urandom_range(0, 5)];
        1: addr = ColMaskAddr + 12'(4 * $urandom_range(0, 7));
        2: addr = CounterAddrs[$urandom_range(0, NumCounters-1)];
        3: addr = ThrottledAddr + 12'(4 * $urandom_range(0, 7));
        4: addr = ($urandom_range(0, 1) == 1) ? CensusLogAddr : IrqStatusAddr;
        5: addr = ($urandom_range(0, 1) == 1) ? MaskDataAddr : MaskSelectAddr;
        6: addr = ($urandom_range(0, 1) == 1) ? StatusAddr : LevelAddr;
        7: addr = EccDoubleAddr;
        8: addr = 12'($urandom);
        default: addr = IrqEnableAddr;
      endcase
      if ($urandom_range(0, 2) != 0) begin
        apb_submit(addr, 1'b0, '0, '0, $urandom_range(0, 3) == 0 ? $urandom_range(1, 4) : 0, id);
      end else begin
        apb_submit(addr, 1'b1, $urandom, $urandom_range(0, 3) == 0 ? 4'($urandom) : 4'hF,
                   $urandom_range(0, 3) == 0 ? $urandom_range(1, 4) : 0, id);
      end
      ids.push_back(id);
      if (ids.size() >= 8) begin
        apb_wait(ids.pop_front(), response);
      end
    end
    while (ids.size() != 0) apb_wait(ids.pop_front(), response);
    event_density = 0;
    status_random = 0;
    census_push_rate = 0;
    idle_cycles(5);
  endtask

  // The copy flops are flipped just after the rising edge and released at once, so each keeps the
  // flipped value until the next edge reloads it, as a stored upset would.
  task automatic inject_upset(logic [2:0][CfgW-1:0] pattern);
    @(negedge clk_i);
    upset_at[cycle] = pattern;
    stat_upsets++;
    @(posedge clk_i);
    #1;
    upset_copies[0] = dut.u_cfg_tmr.copy0_q ^ pattern[0];
    upset_copies[1] = dut.u_cfg_tmr.copy1_q ^ pattern[1];
    upset_copies[2] = dut.u_cfg_tmr.copy2_q ^ pattern[2];
    force dut.u_cfg_tmr.copy0_q = upset_copies[0];
    force dut.u_cfg_tmr.copy1_q = upset_copies[1];
    force dut.u_cfg_tmr.copy2_q = upset_copies[2];
    release dut.u_cfg_tmr.copy0_q;
    release dut.u_cfg_tmr.copy1_q;
    release dut.u_cfg_tmr.copy2_q;
    @(negedge clk_i);
  endtask

  task automatic test_tmr();
    int unsigned upsets_before = stat_upsets;
    int unsigned widths[17];
    int unsigned lsb;
    logic [31:0] value;
    cfg_t previous;
    cfg_t probe;

    // One random bit of every field in every copy, given MSB field first.
    widths = '{
        $bits(probe.mode),
        $bits(probe.latency),
        $bits(probe.window),
        $bits(probe.late_limit),
        $bits(probe.stretch),
        $bits(probe.coinc_layers),
        $bits(probe.layer_enable),
        $bits(probe.dead_time),
        $bits(probe.col_mask),
        $bits(probe.throttle_enable),
        $bits(probe.throttle_interval),
        $bits(probe.throttle_count),
        $bits(probe.sweep_enable),
        $bits(probe.census_enable),
        $bits(probe.census_dwell),
        $bits(probe.census_threshold),
        $bits(probe.irq_enable)
    };
    lsb = CfgW;
    foreach (widths[f]) begin
      lsb -= widths[f];
      for (int unsigned k = 0; k < 3; k++) begin
        logic [2:0][CfgW-1:0] pattern = '0;
        pattern[k] = CfgW'(1) << (lsb + $urandom_range(0, widths[f] - 1));
        inject_upset(pattern);
        idle_cycles($urandom_range(1, 3));
      end
    end
    if (lsb != 0) fail("field table does not cover cfg_t");

    // Many bits of one copy, then different bits in all three copies, in one cycle each.
    for (int unsigned k = 0; k < 3; k++) begin
      logic [2:0][CfgW-1:0] pattern = '0;
      for (int unsigned i = 0; i < CfgW; i += 32) pattern[k][i+:32] = $urandom;
      inject_upset(pattern);
      idle_cycles(2);
    end
    begin
      logic [2:0][CfgW-1:0] pattern = '0;
      pattern[0][3]   = 1'b1;
      pattern[1][100] = 1'b1;
      pattern[2][368] = 1'b1;
      inject_upset(pattern);
    end
    idle_cycles(6);
    apb_read(CntTmrAddr, value);
    $display("TMR: %0d single-copy upsets corrected, counter reads %0d",
             stat_upsets - upsets_before, value);
    apb_read(IrqStatusAddr, value);
    if (value[5] !== 1'b1) fail("TMR interrupt bit not set");

    // With one bit upset in two copies the vote adopts the upset value, and the model follows it.
    idle_cycles(2);
    previous = cfg;
    begin
      logic [2:0][CfgW-1:0] pattern = '0;
      pattern[0] = CfgW'(1) << (CfgW - 1 - 1 - 2);
      pattern[1] = pattern[0];
      inject_upset(pattern);
    end
    idle_cycles(4);
    $display("TMR: double upset of latency bit 4 moved latency from %0d to %0d (counted once)",
             previous.latency, cfg.latency);
    if (cfg.latency == previous.latency) fail("double upset did not change the vote");
    apb_read(TriggerAddr, value);
    apb_read(CntTmrAddr, value);
    apb_write(TriggerAddr, TriggerReset);
    apb_read(TriggerAddr, value);
  endtask

  // TMR EVENT TIMING
  // An upset applied at the end of cycle u makes the copies disagree in cycle u + 1. A read of
  // CNT_TMR and one of IRQ_STATUS follow the upset by 0 to 7 idle cycles. The disagreement must
  // show in IRQ_STATUS.tmr from the cycle two after it, and in a counter read whose setup phase is
  // three or more cycles after it, with irq_o following the bit one cycle later.
  task automatic test_tmr_timing();
    bit count_early = 0;
    bit count_late = 0;
    bit status_early = 0;
    bit status_late = 0;

    apb_write(IrqEnableAddr, 32'h20);
    for (int unsigned gap = 0; gap < 8; gap++) begin
      int unsigned count_id;
      int unsigned status_id;
      apb_rsp_t count_response;
      apb_rsp_t status_response;
      logic [31:0] count_before;
      logic [31:0] count_expected;
      longint upset_cycle;
      longint disagree;
      longint count_setup;
      longint status_setup;

      apb_write(IrqStatusAddr, 32'h20);
      apb_read(CntTmrAddr, count_before);
      idle_cycles(3);
      apb_submit(CntTmrAddr, 1'b0, '0, 4'h0, gap, count_id);
      apb_submit(IrqStatusAddr, 1'b0, '0, 4'h0, 0, status_id);
      inject_upset({CfgW'(0), CfgW'(1) << (40 + gap), CfgW'(0)});
      void'(upset_at.last(upset_cycle));
      disagree = upset_cycle + 1;
      apb_wait(count_id, count_response);
      apb_wait(status_id, status_response);
      count_setup = count_response.done_cycle - 1 - longint'(count_response.waits);
      status_setup = status_response.done_cycle - 1 - longint'(status_response.waits);

      count_expected = count_before + 32'(count_setup >= disagree + 3);
      if (count_response.rdata !== count_expected) begin
        fail($sformatf("CNT_TMR read %0d cycles after the disagreement is %0d, expected %0d",
                       count_setup - disagree, count_response.rdata, count_expected));
      end
      if (status_response.rdata[5] !== (status_setup >= disagree + 2)) begin
        fail($sformatf("IRQ_STATUS.tmr read %0d cycles after the disagreement is %b",
                       status_setup - disagree, status_response.rdata[5]));
      end
      if (count_setup >= disagree + 3) count_late = 1;
      else count_early = 1;
      if (status_setup >= disagree + 2) status_late = 1;
      else status_early = 1;
      idle_cycles(4);
    end
    if (!(count_early && count_late && status_early && status_late)) begin
      fail("TMR timing reads did not fall on both sides of the event");
    end
    apb_write(IrqStatusAddr, 32'h20);
    apb_write(IrqEnableAddr, 32'h00);
    $display("TMR: IRQ_STATUS.tmr and CNT_TMR reads placed around the disagreement");
  endtask

  // A voter output is glitched in the cycle of a partial write, on bits that the write leaves
  // alone. Only that voter's copy may take the glitch, the next vote must repair it and count it,
  // and every register must read back as written. The glitch is forced on the three input lines of
  // the voter, all set to the glitched vote, rather than on its output, so that the voter's own
  // majority check still holds.
  task automatic glitch_during_write(int unsigned voter, logic [ApbAddrW-1:0] addr,
                                     logic [31:0] data, logic [3:0] strb, cfg_t pattern);
    int unsigned id;
    apb_rsp_t response;
    logic [2:0][CfgW-1:0] glitch;
    logic [31:0] count_start;
    logic [31:0] count_end;
    logic [31:0] value;
    cfg_t copy[3];
    int unsigned corrupted;

    idle_cycles(4);
    apb_read(CntTmrAddr, count_start);
    glitch = '0;
    glitch[voter] = pattern;
    apb_submit(addr, 1'b1, data, strb, 0, id);
    @(negedge clk_i);
    #1;
    while (!(psel && penable && pwrite && (paddr == addr))) begin
      @(negedge clk_i);
      #1;
    end
    glitch_lines = {3{dut.u_cfg_tmr.vote_o[voter] ^ pattern}};
    case (voter)
      0: force dut.u_cfg_tmr.u_vote0.value_i = glitch_lines;
      1: force dut.u_cfg_tmr.u_vote1.value_i = glitch_lines;
      default: force dut.u_cfg_tmr.u_vote2.value_i = glitch_lines;
    endcase
    glitch_at[cycle] = glitch;
    @(negedge clk_i);
    case (voter)
      0: release dut.u_cfg_tmr.u_vote0.value_i;
      1: release dut.u_cfg_tmr.u_vote1.value_i;
      default: release dut.u_cfg_tmr.u_vote2.value_i;
    endcase
    #1;
    copy[0]   = dut.u_cfg_tmr.copy0_q;
    copy[1]   = ~dut.u_cfg_tmr.copy1_q;
    copy[2]   = dut.u_cfg_tmr.copy2_q;
    corrupted = 0;
    for (int unsigned k = 0; k < 3; k++) begin
      if (copy[k] !== m_cfg) corrupted++;
    end
    if (corrupted > 1) begin
      fail($sformatf("voter %0d glitch in a write to %h reached %0d copies", voter, addr, corrupted
           ));
    end
    apb_wait(id, response);
    idle_cycles(4);

    foreach (CfgAddrs[i]) apb_read(CfgAddrs[i], value);
    for (int unsigned i = 0; i < ColMaskCount; i++) apb_read(ColMaskAddr + 12'(4 * i), value);
    if (cfg !== m_cfg) fail($sformatf("voter %0d glitch left cfg_o %h", voter, cfg));
    apb_read(CntTmrAddr, count_end);
    if (count_end != count_start + 1) begin
      fail($sformatf("voter %0d glitch counted %0d times", voter, count_end - count_start));
    end
  endtask

  // The written registers start from known values, so that no glitched field leaves its range
  // and is clamped back by the write.
  task automatic test_voter_glitch();
    cfg_t pattern;
    for (int unsigned voter = 0; voter < 3; voter++) begin
      apb_write(TriggerAddr, 32'h0032_0432);
      apb_write(CoincAddr, 32'h0100_0208);

      // Latency byte only, glitch on window, late limit and fields of other registers
      pattern = '0;
      pattern.window = 4'b0010;
      pattern.late_limit = 7'b000_0100;
      pattern.col_mask[100] = 1'b1;
      pattern.irq_enable[3] = 1'b1;
      glitch_during_write(voter, TriggerAddr, 32'h00FF_FF3C, 4'b0001, pattern);

      // Low byte of dead_time, glitch on its high bits and on the other COINC fields
      pattern = '0;
      pattern.dead_time = 10'b10_0000_0000;
      pattern.stretch = 6'b00_0100;
      pattern.coinc_layers = 3'b001;
      glitch_during_write(voter, CoincAddr, 32'hFF40_FFFF, 4'b0100, pattern);

      // Mode and enables, glitch on the layer enables
      pattern = '0;
      pattern.layer_enable = 16'h0810;
      pattern.census_dwell = 16'h0100;
      glitch_during_write(voter, CtrlAddr, 32'h0000_0003, 4'b0001, pattern);

      // Middle bytes of one column mask bank, glitch on its outer bytes and on the next bank
      pattern = '0;
      pattern.col_mask[3*32+2] = 1'b1;
      pattern.col_mask[3*32+29] = 1'b1;
      pattern.col_mask[4*32+7] = 1'b1;
      glitch_during_write(voter, ColMaskAddr + 12'(4 * 3), 32'h00A5_5A00, 4'b0110, pattern);
    end
    $display("TMR: voter glitches in partial writes reached one copy each and were counted");
  endtask

  task automatic test_reset_mid_access();
    int unsigned id;
    apb_rsp_t response;
    logic [31:0] value;

    // A write cut by reset in its access phase leaves the reset value.
    apb_write(CtrlAddr, 32'h1234_000F);
    apb_submit(TriggerAddr, 1'b1, 32'h0040_0840, 4'hF, 0, id);
    wait (host_busy && penable);
    #2 rst_ni = 1'b0;
    apb_wait(id, response);
    if (!response.aborted) fail("transfer survived reset");
    repeat (3) @(posedge clk_i);
    #2 rst_ni = 1'b1;
    apb_read(TriggerAddr, value);
    if (value !== TriggerReset) fail($sformatf("TRIGGER after reset in mid-access %h", value));
    apb_read(CtrlAddr, value);
    if (value !== CtrlReset) fail($sformatf("CTRL after reset %h", value));

    // Reset while a mask access waits for its ack.
    apb_write(MaskSelectAddr, 32'h3C5);
    forced_delay = 20;
    apb_submit(MaskDataAddr, 1'b0, '0, '0, 0, id);
    wait (mask_req.valid);
    idle_cycles(3);
    #2 rst_ni = 1'b0;
    #1 if (mask_req.valid !== 1'b0 || pready !== 1'b0) fail("mask request survives reset");
    apb_wait(id, response);
    repeat (2) @(posedge clk_i);
    #2 rst_ni = 1'b1;
    forced_delay = -1;
    apb_write(MaskSelectAddr, 32'h3C5);
    apb_read(MaskDataAddr, value);

    // An access phase held through reset is answered one cycle after reset ends.
    hold_through_reset = 1;
    apb_submit(CoincAddr, 1'b0, '0, '0, 0, id);
    wait (host_busy && penable);
    #2 rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    #2 rst_ni = 1'b1;
    apb_wait(id, response);
    hold_through_reset = 0;
    if (response.rdata !== CoincReset) fail("held access after reset");
  endtask

  task automatic test_header();
    string source;
    int status_code;
    if (!$value$plusargs("src=%s", source)) begin
      fail("no +src= given, cannot run the header check");
      return;
    end
    status_code = $system(
        $sformatf(
            "python3 %s/check_header.py %s/../../../rtl/plt_reg_pkg.sv %s/../../../sw/plt_regs.h",
            source,
            source,
            source
        )
    );
    if (status_code != 0) fail("C header differs from plt_reg_pkg");
    status_code = $system(
        $sformatf(
            "python3 %s/check_header.py %s/../../../rtl/plt_reg_pkg.sv %s/../../../sw/plt_regs.h --self-test",
            source,
            source,
            source
        )
    );
    if (status_code != 0) fail("header check self-test failed");
  endtask

  initial begin
    void'($urandom(Seed));
    foreach (mask_memory[i]) mask_memory[i] = $urandom;
    rst_ni = 1'b0;
    status = '0;
    census_log = '0;
    mask_ack = 1'b0;
    mask_rdata = '0;
    bus_idle();
    model_reset();

    test_first_cycle_after_reset();
    test_reset_values();
    test_address_sweep();
    test_writable_registers();
    test_clamping();
    test_mask_access();
    test_census_log();
    test_status();
    test_interrupts();
    test_counters();
    test_random_traffic();
    test_tmr();
    test_tmr_timing();
    test_voter_glitch();
    test_reset_mid_access();
    test_header();
    idle_cycles(5);

    $display(
        "transfers %0d (%0d error responses, %0d waited, %0d mask), census pops %0d, upsets %0d",
        stat_transfers, stat_errors_expected, stat_waited, stat_mask, stat_pops, stat_upsets);
    if (errors != 0) $fatal(1, "FAIL tb_ctl: %0d errors", errors);
    $display("PASS tb_ctl: %0d transfers checked in %0d cycles", stat_transfers, cycle);
    $finish;
  end

endmodule
