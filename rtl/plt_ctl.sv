// Host registers on APB4, triplicated configuration, event counters and interrupt.
`include "plt_assert.svh"

module plt_ctl
  import plt_pkg::*;
  import plt_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    // CONFIGURATION, EVENTS AND STATUS
    output cfg_t         cfg_o,
    input  count_event_t events_i,
    input  status_t      status_i,

    // GOLDEN MASK AND CENSUS LOG
    output mask_host_req_t                 mask_req_o,
    input  logic                           mask_ack_i,
    input  logic           [MaskDataW-1:0] mask_rdata_i,
    input  census_log_t                    census_log_i,
    output logic                           census_log_pop_o,

    output logic irq_o
);

  localparam int unsigned CfgW = $bits(cfg_t);
  localparam int unsigned StrbW = ApbDataW / 8;
  localparam int unsigned IrqW = 8;
  localparam int unsigned BankW = 32;  // bits per col_mask or throttled register

  // RESET IMAGES
  localparam ctrl_reg_t CtrlResetImage = '{
      layer_enable: CfgReset.layer_enable,
      reserved: '0,
      throttle_enable: CfgReset.throttle_enable,
      census_enable: CfgReset.census_enable,
      sweep_enable: CfgReset.sweep_enable,
      mode: CfgReset.mode
  };
  localparam trigger_reg_t TriggerResetImage = '{
      reserved2: '0,
      late_limit: CfgReset.late_limit,
      reserved1: '0,
      window: CfgReset.window,
      reserved0: '0,
      latency: CfgReset.latency
  };
  localparam coinc_reg_t CoincResetImage = '{
      reserved2: '0,
      dead_time: CfgReset.dead_time,
      reserved1: '0,
      layers: CfgReset.coinc_layers,
      reserved0: '0,
      stretch: CfgReset.stretch
  };
  localparam throttle_reg_t ThrottleResetImage = '{
      reserved: '0,
      count: CfgReset.throttle_count,
      interval: CfgReset.throttle_interval
  };
  localparam census_reg_t CensusResetImage = '{
      reserved: '0,
      threshold: CfgReset.census_threshold,
      dwell: CfgReset.census_dwell
  };

  localparam logic [ApbAddrW-1:0] CounterAddr[NumCounters] = '{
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

  // APB STATE
  apb_state_e state_q, state_d;
  logic [ApbAddrW-1:0] addr_q;
  logic write_q;
  logic [ApbDataW-1:0] wdata_q;
  logic [StrbW-1:0] strb_q;
  logic [ApbDataW-1:0] rdata_q;
  logic error_q;
  logic pop_q;  // the captured census log entry was valid
  mask_host_req_t mask_req_q;
  logic capture;
  logic complete;
  logic commit;

  // DECODE
  logic [ApbDataW-1:0] read_value;
  logic mapped;
  logic read_only;
  logic is_mask_data;
  logic is_census_log;
  logic access_error;
  logic mask_access;
  logic [NumCounters-1:0] counter_select;

  // CONFIGURATION
  cfg_t cfg;
  logic [2:0][CfgW-1:0] cfg_vote;
  logic [2:0][CfgW-1:0] cfg_new;
  logic cfg_load;
  logic tmr_error;
  cfg_t [2:0] vote_cfg;
  cfg_t [2:0] written;
  ctrl_reg_t ctrl_read;
  trigger_reg_t trigger_read;
  coinc_reg_t coinc_read;
  throttle_reg_t throttle_read;
  census_reg_t census_read;
  irq_reg_t irq_enable_read;
  ctrl_reg_t [2:0] ctrl_old, ctrl_new;
  trigger_reg_t [2:0] trigger_old, trigger_new;
  coinc_reg_t [2:0] coinc_old, coinc_new;
  throttle_reg_t [2:0] throttle_old, throttle_new;
  census_reg_t [2:0] census_old, census_new;
  irq_reg_t [2:0] irq_enable_old, irq_enable_new;
  typedef logic [ColMaskCount-1:0][BankW-1:0] col_mask_banks_t;
  typedef logic [ThrottledCount-1:0][BankW-1:0] throttled_banks_t;
  col_mask_banks_t col_mask_banks;
  col_mask_banks_t [2:0] col_mask_old, col_mask_new;
  throttled_banks_t throttled_banks;

  // COUNTERS
  logic [NumCounters-1:0] counter_clear;
  logic [NumCounters-1:0][CounterW-1:0] count;

  // STATUS AND INTERRUPT
  status_reg_t status_read;
  level_reg_t level_read;
  ecc_double_reg_t ecc_double_q;
  census_log_reg_t census_log_read;
  mask_select_reg_t mask_select_q, mask_select_new;
  irq_reg_t source_d, source_q;
  irq_reg_t source_set;
  irq_reg_t sticky_q;
  irq_reg_t sticky_clear;
  logic busy_prev_q;
  logic overflow_prev_q;
  logic init_done_prev_q;
  logic irq_q;

  logic unused_prot;
  logic unused_reserved;
  assign unused_prot = ^pprot_i;

  function automatic logic [ApbDataW-1:0] merge(logic [ApbDataW-1:0] old, logic [ApbDataW-1:0] data,
                                                logic [StrbW-1:0] strb);
    logic [ApbDataW-1:0] result;
    result = old;
    for (int unsigned i = 0; i < StrbW; i++) begin
      if (strb[i]) begin
        result[8*i+:8] = data[8*i+:8];
      end
    end
    return result;
  endfunction

  function automatic int unsigned clamp(int unsigned value, int unsigned low, int unsigned high);
    if (value < low) begin
      return low;
    end
    if (value > high) begin
      return high;
    end
    return value;
  endfunction

  // REGISTER IMAGES
  // One image per copy, from that copy's own vote. Reads use copy 0, whose vote drives cfg_o.
  always_comb begin
    for (int unsigned k = 0; k < 3; k++) begin
      vote_cfg[k] = cfg_t'(cfg_vote[k]);

      ctrl_old[k] = '0;
      ctrl_old[k].layer_enable = vote_cfg[k].layer_enable;
      ctrl_old[k].throttle_enable = vote_cfg[k].throttle_enable;
      ctrl_old[k].census_enable = vote_cfg[k].census_enable;
      ctrl_old[k].sweep_enable = vote_cfg[k].sweep_enable;
      ctrl_old[k].mode = vote_cfg[k].mode;

      trigger_old[k] = '0;
      trigger_old[k].late_limit = vote_cfg[k].late_limit;
      trigger_old[k].window = vote_cfg[k].window;
      trigger_old[k].latency = vote_cfg[k].latency;

      coinc_old[k] = '0;
      coinc_old[k].dead_time = vote_cfg[k].dead_time;
      coinc_old[k].layers = vote_cfg[k].coinc_layers;
      coinc_old[k].stretch = vote_cfg[k].stretch;

      throttle_old[k] = '0;
      throttle_old[k].count = vote_cfg[k].throttle_count;
      throttle_old[k].interval = vote_cfg[k].throttle_interval;

      census_old[k] = '0;
      census_old[k].threshold = vote_cfg[k].census_threshold;
      census_old[k].dwell = vote_cfg[k].census_dwell;

      irq_enable_old[k] = '0;
      irq_enable_old[k][IrqW-1:0] = vote_cfg[k].irq_enable;

      col_mask_old[k] = col_mask_banks_t'(vote_cfg[k].col_mask);
    end
  end

  assign col_mask_banks  = col_mask_old[0];
  assign throttled_banks = throttled_banks_t'(status_i.throttled);

  always_comb begin
    ctrl_read = ctrl_old[0];
    trigger_read = trigger_old[0];
    coinc_read = coinc_old[0];
    throttle_read = throttle_old[0];
    census_read = census_old[0];
    irq_enable_read = irq_enable_old[0];

    status_read = '0;
    status_read.census_col = status_i.census_col;
    status_read.census_drops = status_i.census_drops;
    status_read.census_overflow = status_i.census_log_overflow;
    status_read.init_done = status_i.init_done;
    status_read.busy = status_i.busy;

    level_read = '0;
    level_read.queue_entries = status_i.queue_level;
    level_read.derand_words = status_i.derand_level;

    census_log_read = '0;
    if (census_log_i.valid) begin
      census_log_read.valid = 1'b1;
      census_log_read.col   = census_log_i.col;
      census_log_read.row   = census_log_i.row;
    end
  end

  // READ DECODE
  always_comb begin
    read_value = '0;
    mapped = 1'b1;
    read_only = 1'b0;
    is_mask_data = 1'b0;
    is_census_log = 1'b0;

    for (int unsigned k = 0; k < NumCounters; k++) begin
      counter_select[k] = (paddr_i == CounterAddr[k]);
    end

    case (paddr_i)
      CtrlAddr: read_value = ctrl_read;
      TriggerAddr: read_value = trigger_read;
      CoincAddr: read_value = coinc_read;
      ThrottleAddr: read_value = throttle_read;
      CensusAddr: read_value = census_read;
      IrqEnableAddr: read_value = irq_enable_read;
      IrqStatusAddr: read_value = sticky_q;
      MaskSelectAddr: read_value = mask_select_q;
      MaskDataAddr: is_mask_data = 1'b1;
      StatusAddr: begin
        read_value = status_read;
        read_only  = 1'b1;
      end
      LevelAddr: begin
        read_value = level_read;
        read_only  = 1'b1;
      end
      EccDoubleAddr: begin
        read_value = ecc_double_q;
        read_only  = 1'b1;
      end
      CensusLogAddr: begin
        read_value = census_log_read;
        read_only = 1'b1;
        is_census_log = 1'b1;
      end
      default: begin
        if ((paddr_i[ApbAddrW-1:5] == ColMaskAddr[ApbAddrW-1:5]) && (paddr_i[1:0] == 2'b00)) begin
          read_value = col_mask_banks[paddr_i[4:2]];
        end else if ((paddr_i[ApbAddrW-1:5] == ThrottledAddr[ApbAddrW-1:5])
                     && (paddr_i[1:0] == 2'b00)) begin
          read_value = throttled_banks[paddr_i[4:2]];
          read_only  = 1'b1;
        end else if (|counter_select) begin
          for (int unsigned k = 0; k < NumCounters; k++) begin
            read_value |= counter_select[k] ? count[k] : '0;
          end
        end else begin
          mapped = 1'b0;
        end
      end
    endcase

    // A partial write of a mask word would need a read-modify-write outside the bank arbiter, so it
    // is refused instead of racing a census write to the same word.
    access_error = !mapped || (pwrite_i && read_only) || (pwrite_i && is_mask_data && (pstrb_i != '1));
    mask_access = is_mask_data && !access_error;
  end

  // TRANSFER SEQUENCE
  assign capture  = (state_q == ApbIdle) && psel_i;
  assign complete = (state_q == ApbRespond) && psel_i && penable_i;
  assign commit   = complete && write_q && !error_q;

  always_comb begin
    state_d = state_q;
    case (state_q)
      ApbIdle: begin
        if (psel_i) begin
          state_d = mask_access ? ApbMask : ApbRespond;
        end
      end
      ApbMask: begin
        if (mask_ack_i) begin
          state_d = ApbRespond;
        end
      end
      ApbRespond: begin
        if (!psel_i || penable_i) begin
          state_d = ApbIdle;
        end
      end
      default: state_d = ApbIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ApbIdle;
      addr_q <= '0;
      write_q <= 1'b0;
      wdata_q <= '0;
      strb_q <= '0;
      rdata_q <= '0;
      error_q <= 1'b0;
      pop_q <= 1'b0;
      mask_req_q <= '0;
    end else begin
      state_q <= state_d;

      if (capture) begin
        addr_q  <= paddr_i;
        write_q <= pwrite_i;
        wdata_q <= pwdata_i;
        strb_q  <= pstrb_i;
        rdata_q <= (pwrite_i || access_error) ? '0 : read_value;
        error_q <= access_error;
        pop_q   <= is_census_log && !pwrite_i && census_log_i.valid;
      end

      if (capture && mask_access) begin
        mask_req_q.valid  <= 1'b1;
        mask_req_q.write  <= pwrite_i;
        mask_req_q.region <= mask_select_q.region;
        mask_req_q.addr   <= mask_select_q.word;
        mask_req_q.wdata  <= pwdata_i;
      end else if (mask_ack_i) begin
        mask_req_q.valid <= 1'b0;
        rdata_q <= mask_req_q.write ? '0 : mask_rdata_i;
      end
    end
  end

  assign prdata_o = rdata_q;
  assign pready_o = (state_q == ApbRespond);
  assign pslverr_o = pready_o && error_q;
  assign mask_req_o = mask_req_q;
  assign census_log_pop_o = complete && pop_q;

  // CONFIGURATION WRITE
  // Each copy loads a write result built from its own vote, so a fault in one voter in the write
  // cycle reaches one copy only. The clamp acts on the field after the strobes have merged it.
  always_comb begin
    cfg_load = 1'b0;
    if (commit) begin
      case (addr_q)
        CtrlAddr, TriggerAddr, CoincAddr, ThrottleAddr, CensusAddr, IrqEnableAddr: begin
          cfg_load = 1'b1;
        end
        default: begin
          cfg_load = (addr_q[ApbAddrW-1:5] == ColMaskAddr[ApbAddrW-1:5]) && (addr_q[1:0] == 2'b00);
        end
      endcase
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < 3; k++) begin
      ctrl_new[k] = ctrl_reg_t'(merge(ctrl_old[k], wdata_q, strb_q));
      trigger_new[k] = trigger_reg_t'(merge(trigger_old[k], wdata_q, strb_q));
      coinc_new[k] = coinc_reg_t'(merge(coinc_old[k], wdata_q, strb_q));
      throttle_new[k] = throttle_reg_t'(merge(throttle_old[k], wdata_q, strb_q));
      census_new[k] = census_reg_t'(merge(census_old[k], wdata_q, strb_q));
      irq_enable_new[k] = irq_reg_t'(merge(irq_enable_old[k], wdata_q, strb_q));
      col_mask_new[k] = col_mask_old[k];
      col_mask_new[k][addr_q[4:2]] = merge(col_mask_old[k][addr_q[4:2]], wdata_q, strb_q);

      written[k] = vote_cfg[k];
      case (addr_q)
        CtrlAddr: begin
          written[k].layer_enable = ctrl_new[k].layer_enable;
          written[k].throttle_enable = ctrl_new[k].throttle_enable;
          written[k].census_enable = ctrl_new[k].census_enable;
          written[k].sweep_enable = ctrl_new[k].sweep_enable;
          written[k].mode = trig_mode_e'(ctrl_new[k].mode);
        end
        TriggerAddr: begin
          written[k].latency =
              LatencyW'(clamp(32'(trigger_new[k].latency), LatencyLow, LatencyHigh));
          written[k].window = WindowW'(clamp(32'(trigger_new[k].window), WindowLow, WindowHigh));
          written[k].late_limit =
              LateLimitW'(clamp(32'(trigger_new[k].late_limit), LateLimitLow, LateLimitHigh));
        end
        CoincAddr: begin
          written[k].dead_time =
              DeadTimeW'(clamp(32'(coinc_new[k].dead_time), DeadTimeLow, 2 ** DeadTimeW - 1));
          written[k].coinc_layers = 3'(clamp(32'(coinc_new[k].layers), LayersLow, LayersHigh));
          written[k].stretch = StretchW'(clamp(32'(coinc_new[k].stretch), StretchLow, StretchHigh));
        end
        ThrottleAddr: begin
          written[k].throttle_count = throttle_new[k].count;
          written[k].throttle_interval = throttle_new[k].interval;
        end
        CensusAddr: begin
          written[k].census_threshold = census_new[k].threshold;
          written[k].census_dwell = census_new[k].dwell;
        end
        IrqEnableAddr: begin
          written[k].irq_enable = irq_enable_new[k][IrqW-1:0];
        end
        default: begin
          written[k].col_mask = {col_mask_new[k]};
        end
      endcase
      cfg_new[k] = written[k];
    end
  end

  always_comb begin
    unused_reserved = 1'b0;
    for (int unsigned k = 0; k < 3; k++) begin
      unused_reserved ^= ^{ctrl_new[k].reserved, trigger_new[k].reserved2,
                           trigger_new[k].reserved1, trigger_new[k].reserved0,
                           coinc_new[k].reserved2, coinc_new[k].reserved1, coinc_new[k].reserved0,
                           throttle_new[k].reserved, census_new[k].reserved,
                           irq_enable_new[k].reserved};
    end
  end

  plt_tmr_reg #(
      .Width     (CfgW),
      .ResetValue(CfgReset)
  ) u_cfg_tmr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (cfg_load),
      .data_i (cfg_new),
      .q_o    (cfg),
      .vote_o (cfg_vote),
      .error_o(tmr_error)
  );

  assign cfg_o = cfg;

  // COUNTERS
  // A write with no byte strobe leaves the counter alone.
  always_comb begin
    for (int unsigned k = 0; k < NumCounters; k++) begin
      counter_clear[k] = commit && (addr_q == CounterAddr[k]) && (|strb_q);
    end
  end

  plt_counters u_counters (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .events_i   (events_i),
      .tmr_error_i(tmr_error),
      .clear_i    (counter_clear),
      .count_o    (count)
  );

  // MASK SELECT AND ECC ADDRESS
  always_comb begin
    mask_select_new = mask_select_reg_t'(merge(mask_select_q, wdata_q, strb_q));
    mask_select_new.reserved = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_select_q <= mask_select_reg_t'(MaskSelectReset);
      ecc_double_q  <= '0;
    end else begin
      if (commit && (addr_q == MaskSelectAddr)) begin
        mask_select_q <= mask_select_new;
      end
      if (status_i.ecc_double) begin
        {ecc_double_q.region, ecc_double_q.word} <= status_i.ecc_double_addr;
      end
    end
  end

  // INTERRUPT SOURCES
  always_comb begin
    source_d = '0;
    source_d.ecc_double = status_i.ecc_double;
    source_d.census_log = census_log_i.valid;
    source_d.census_overflow = status_i.census_log_overflow && !overflow_prev_q;
    source_d.skipped = events_i.skipped;
    source_d.busy = status_i.busy && !busy_prev_q;
    source_d.init_done = status_i.init_done && !init_done_prev_q;
  end

  // The disagreement of the copies is registered in plt_tmr_reg already, so tmr_error joins the
  // other sources at the source_q stage and sets its bit two cycles after the disagreement.
  // The hit_overflow event comes from the registered append status of plt_buf and joins at the
  // same stage, which sets its bit two cycles after the list write that dropped the hit.
  always_comb begin
    source_set = source_q;
    source_set.tmr = tmr_error;
    source_set.hit_overflow = |events_i.hit_overflow;
  end

  always_comb begin
    sticky_clear = '0;
    if (commit && (addr_q == IrqStatusAddr)) begin
      sticky_clear = irq_reg_t'(merge('0, wdata_q, strb_q));
    end
  end

  // STICKY BITS
  // A source that fires in the cycle of its clear keeps the bit set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_q <= '0;
      sticky_q <= irq_reg_t'(IrqStatusReset);
      busy_prev_q <= 1'b0;
      overflow_prev_q <= 1'b0;
      init_done_prev_q <= 1'b0;
      irq_q <= 1'b0;
    end else begin
      source_q <= source_d;
      sticky_q <= (sticky_q & ~sticky_clear) | source_set;
      busy_prev_q <= status_i.busy;
      overflow_prev_q <= status_i.census_log_overflow;
      init_done_prev_q <= status_i.init_done;
      irq_q <= |(sticky_q & irq_enable_read);
    end
  end

  assign irq_o = irq_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [ApbAddrW+ApbDataW+StrbW:0] apb_request;
  logic trigger_in_range;
  logic coinc_in_range;

  assign apb_request = {paddr_i, pwrite_i, pwdata_i, pstrb_i};
  assign trigger_in_range = (32'(written[0].latency) inside {[LatencyLow : LatencyHigh]})
      && (32'(written[0].window) inside {[WindowLow : WindowHigh]})
      && (32'(written[0].late_limit) inside {[LateLimitLow : LateLimitHigh]});
  assign coinc_in_range = (32'(written[0].dead_time) >= DeadTimeLow)
      && (32'(written[0].coinc_layers) inside {[LayersLow : LayersHigh]})
      && (32'(written[0].stretch) inside {[StretchLow : StretchHigh]});
`endif

  `PLT_ASSERT(apb_enable_with_select, penable_i |-> psel_i)
  `PLT_ASSERT(apb_access_follows_setup, psel_i && !penable_i |=> psel_i && penable_i)
  `PLT_ASSERT(apb_setup_held, psel_i && !penable_i |=> $stable(apb_request))
  `PLT_ASSERT(apb_access_held, psel_i && penable_i && !pready_o |=> psel_i && $stable(apb_request))
  `PLT_ASSERT(apb_enable_drops, psel_i && penable_i && pready_o |=> !penable_i)
  `PLT_ASSERT(pready_in_access, pready_o |-> psel_i && penable_i)
  `PLT_ASSERT(pslverr_with_pready, pslverr_o |-> pready_o)
  `PLT_ASSERT(pready_low_in_reset, !rst_ni |-> !pready_o, clk_i, 1'b1)
  `PLT_ASSERT(one_cycle_response, pready_o |=> !pready_o)
  `PLT_ASSERT(mask_req_held, mask_req_o.valid && !mask_ack_i |=> $stable(mask_req_o))
  `PLT_ASSERT(mask_ack_requested, mask_ack_i |-> mask_req_o.valid)
  `PLT_ASSERT(mask_req_blocks_ready, mask_req_o.valid |-> !pready_o)
  `PLT_ASSERT(log_pop_valid, census_log_pop_o |-> census_log_i.valid)
  `PLT_ASSERT(trigger_clamped, commit && (addr_q == TriggerAddr) |-> trigger_in_range)
  `PLT_ASSERT(coinc_clamped, commit && (addr_q == CoincAddr) |-> coinc_in_range)
  `PLT_ASSERT_KNOWN(pready_known, pready_o)
  `PLT_ASSERT_KNOWN(prdata_known, pready_o ? prdata_o : '0)
  `PLT_ASSERT_KNOWN(irq_known, irq_o)
  `PLT_ASSERT_KNOWN(mask_req_known, mask_req_o.valid)

  // STATIC CHECKS
  `PLT_ASSERT_STATIC(bank_sizes,
                     (ColMaskCount * BankW == NumCols) && (ThrottledCount * BankW == NumCols))
  `PLT_ASSERT_STATIC(bank_alignment, (ColMaskAddr[4:0] == '0) && (ThrottledAddr[4:0] == '0))
  `PLT_ASSERT_STATIC(latency_limits, (LatencyLow == LatencyMin) && (LatencyHigh == LatencyMax))
  `PLT_ASSERT_STATIC(other_limits, (WindowHigh == WindowMax) && (DeadTimeLow == DeadTimeMin))
  `PLT_ASSERT_STATIC(ctrl_reset, CtrlResetImage == ctrl_reg_t'(CtrlReset))
  `PLT_ASSERT_STATIC(trigger_reset, TriggerResetImage == trigger_reg_t'(TriggerReset))
  `PLT_ASSERT_STATIC(coinc_reset, CoincResetImage == coinc_reg_t'(CoincReset))
  `PLT_ASSERT_STATIC(throttle_reset, ThrottleResetImage == throttle_reg_t'(ThrottleReset))
  `PLT_ASSERT_STATIC(census_reset, CensusResetImage == census_reg_t'(CensusReset))
  `PLT_ASSERT_STATIC(irq_enable_reset, IrqEnableReset == 32'(CfgReset.irq_enable))
  `PLT_ASSERT_STATIC(col_mask_reset, CfgReset.col_mask == {ColMaskCount{ColMaskReset}})
  `PLT_ASSERT_STATIC(strobe_width, StrbW == 4)

endmodule
