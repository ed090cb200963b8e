// Reference model and scoreboard of the top-level testbench.
package tb_top_pkg;
  import plt_pkg::*;

  // LIMITS
  localparam int ErrorsShown = 40;
  localparam int BlockWords = 1 + BlockDataWords + BlockParityWords;
  localparam int InitCycles = 256;  // golden mask initialization after reset release
  localparam int ResetSyncCycles = 2;  // reset release synchronizer
  localparam int BusyLag = 8;  // accept synchronizer plus registered busy
  localparam int ConfigSettle = 8;  // cycles a register write may take to reach the datapath
  localparam int FastOrDelay = 4;  // from the cycle a column line is sampled to fast_or_o
  localparam int LinePulseMin = 2;  // cycles high and then low on layer_or_i and col_or_i
  localparam int ThrottleMargin = 6;  // cycles either side of an interval boundary left open
  localparam int IrqBits = 8;
  localparam int IrqSetDelay = 2;  // from the cycle a source is seen to its IRQ_STATUS bit
  localparam int ListWriteDelay = 4;  // from a transfer to the list write that decides its fate
  // A write whose access phase is 5 cycles after an accept's sample must not reach the accept, and
  // it is in force one cycle later, so the accept is registered at most 5 cycles after its sample.
  localparam int AcceptRegisterLag = 5;
  localparam int EccFindCycles = 3200;  // the sweep reads every golden word within 8 us
  localparam int LayerEdgeHistory = 1024;  // cycles of layer edges kept, past 8L at L = 100

  // SIGNED SIZES
  // Bin and cycle counts are signed, so the package sizes are copied as int to keep comparisons signed.
  localparam int HorizonAge = int'(Horizon);
  localparam int HoldAge = int'(HoldAgeLimit);
  localparam int BufferSize = int'(BufDepth);
  localparam int BinLength = int'(BinCycles);
  localparam int WindowLimit = int'(WindowMax);
  localparam int HoldEntries = int'(HoldDepth);
  localparam int QueueSize = int'(QueueDepth);
  localparam int SkipRecords = int'(SkipDepth);
  localparam int QueueBusy = int'(QueueBusyLevel);
  localparam int DerandBusy = int'(DerandBusyLevel);
  localparam int WriteDelay = int'(CapLatency);
  localparam int SlotCycles = int'(WordCycles);
  localparam int DataWords = int'(BlockDataWords);
  localparam int PulseCycles = int'(AcceptPulseCycles);
  localparam int RowCount = int'(NumRows);
  localparam int RegionWidth = int'(RegionCols);

  // ERRORS
  int unsigned error_count;

  function automatic void fail(string source, longint cycle, string message);
    error_count++;
    if (error_count <= ErrorsShown) $display("ERROR %s, cycle %0d: %s", source, cycle, message);
    else if (error_count == ErrorsShown + 1) $display("ERROR further errors are only counted");
  endfunction

  // RANDOM NUMBERS
  class tb_random;
    local longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'hD1B5_4A32_D192_ED03;
      if (state == 0) state = 1;
      repeat (4) void'(next());
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int below(int limit);
      if (limit <= 1) return 0;
      return int'((next() >> 16) % longint'(limit));
    endfunction

    function int range(int low, int high);
      return low + below(high - low + 1);
    endfunction

    function real uniform();
      return real'(next() >> 11) / 9007199254740992.0;
    endfunction

    function bit chance(real probability);
      return uniform() < probability;
    endfunction

    function real gaussian();
      real u1, u2;
      u1 = uniform();
      if (u1 < 1.0e-12) u1 = 1.0e-12;
      u2 = uniform();
      return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
    endfunction

    // Knuth's method, for the small means used per cycle
    function int poisson(real mean);
      real limit, product;
      int count;
      if (mean <= 0.0) return 0;
      limit   = $exp(-mean);
      product = uniform();
      count   = 0;
      while (product > limit) begin
        product *= uniform();
        count++;
      end
      return count;
    endfunction
  endclass

  // PORT SAMPLE
  typedef struct {
    bit reset;
    bit [NumRegions-1:0] valid;
    bit [NumRegions-1:0] ready;
    port_hit_t hit[NumRegions];
    bit [BinW-1:0] bin_gray;
    bit accept_in;
    bit accept_out;
    bit sync;
    bit busy;
    bit fast_or;
    bit [NumCols-1:0] col_or;
    bit [NumLayers-1:0] layer_or;
    bit link_valid;
    bit link_ready;
    bit [WordW-1:0] link_data;
    bit psel;
    bit penable;
    bit pwrite;
    bit [ApbAddrW-1:0] paddr;
    bit [ApbDataW-1:0] pwdata;
    bit [3:0] pstrb;
    bit [ApbDataW-1:0] prdata;
    bit pready;
    bit irq;
  } sample_t;

  // Bit positions of IRQ_STATUS and IRQ_ENABLE
  typedef enum int {
    IrqEccDouble,
    IrqCensusLog,
    IrqCensusOverflow,
    IrqSkipped,
    IrqBusy,
    IrqTmr,
    IrqHitOverflow,
    IrqInitDone
  } irq_source_e;

  // A source whose cycle the model knows only within bounds. It is seen in one cycle from low to
  // high, or in none if it is not certain.
  typedef struct {
    irq_source_e source;
    longint low;
    longint high;  // -1 while no bound is known
    bit certain;
    longint cleared;  // latest cycle from which a W1C clear of its bit took effect
  } irq_window_t;

  typedef enum int {
    AnswerNo,
    AnswerMaybe,
    AnswerYes
  } answer_e;

  typedef enum int {
    FateCandidate,
    FateLate,
    FateBeyond,
    FateOverflow,
    FateMasked
  } fate_e;

  typedef enum int {
    Queued,
    Skipped,
    QueueUnknown
  } queue_e;

  typedef enum int {
    FrameIdle,
    FrameHeader1,
    FrameBody
  } frame_state_e;

  // MODEL RECORDS
  typedef class tb_event;

  class tb_hit;
    int unsigned id;
    int region;
    int col;  // global column
    int row;
    int tot;
    int stamp;  // binary bin stamp
    longint transfer_cycle;
    longint bin_abs;
    int age;  // in the list-write cycle
    int unsigned order;  // transfer order in its region
    fate_e fate;
    bit must;  // stored for certain, only truncation may remove it
    bit maybe_late;  // a late flag also explains its absence
    bit maybe_masked;  // a golden mask write raced its lookup
    longint write_abs;  // bin count in the list-write cycle
    bit age_open;  // above the lower of the late limits in force
    bit store_open;  // stored for certain unless its bin was read
    bit flag_open;  // may have set the late flag of its bin
    tb_event readers[$];  // events closed at the list write that cover its bin
  endclass

  class tb_bin;
    longint abs_bin;
    bit late_certain;
    bit late_possible;
    bit trunc_certain;
    bit trunc_possible;
    bit late_forced;  // late flag left open by an accept near a sync
    int candidates;
    int stored_low[NumRegions];
    int stored_high[NumRegions];
    tb_hit hits[$];
  endclass

  class tb_event;
    int unsigned number;
    longint accept_cycle;
    longint accept_abs;
    int latency;
    int window;
    int late_limit;
    longint end_abs;
    int end_bin;
    queue_e queued;
    bit unknown_allowed;
    bit [WindowLimit-1:0] lost_certain;
    bit [WindowLimit-1:0] lost_possible;
    bit [WindowLimit-1:0] sync_late;
    bit sync_trunc;

    function bit covers(longint abs_bin);
      return queued != Skipped && abs_bin <= end_abs && abs_bin > end_abs - window;
    endfunction
  endclass

  typedef struct {
    longint cycle;
    int latency;
    bit optional;  // busy may have vetoed the coincidence
  } master_accept_t;

  class tb_frame;
    header0_t head0;
    header1_t head1;
    trailer_t trailer;
    hit_word_t hits[$];
    longint first_cycle;
  endclass

  // CONFIGURATION RECORD
  // Every writable field of the triplicated configuration, as the host programs it.
  typedef struct {
    bit master;
    bit sweep_enable;
    bit census_enable;
    bit throttle_enable;
    bit [NumLayers-1:0] layer_enable;
    int latency;
    int window;
    int late_limit;
    int stretch;
    int layers;
    int dead_time;
    int throttle_interval;
    int throttle_count;
    int census_dwell;
    int census_threshold;
    bit [7:0] irq_enable;
    bit [NumCols-1:0] col_mask;
  } tb_config_t;

  localparam int ConfigRegs = 6 + plt_reg_pkg::ColMaskCount;
  localparam logic [11:0] ConfigAddr[ConfigRegs] = '{
      plt_reg_pkg::CtrlAddr,
      plt_reg_pkg::TriggerAddr,
      plt_reg_pkg::CoincAddr,
      plt_reg_pkg::ThrottleAddr,
      plt_reg_pkg::CensusAddr,
      plt_reg_pkg::IrqEnableAddr,
      plt_reg_pkg::ColMaskAddr,
      plt_reg_pkg::ColMaskAddr + 12'h4,
      plt_reg_pkg::ColMaskAddr + 12'h8,
      plt_reg_pkg::ColMaskAddr + 12'hC,
      plt_reg_pkg::ColMaskAddr + 12'h10,
      plt_reg_pkg::ColMaskAddr + 12'h14,
      plt_reg_pkg::ColMaskAddr + 12'h18,
      plt_reg_pkg::ColMaskAddr + 12'h1C
  };

  // Register word of one configuration register.
  function automatic logic [31:0] config_word(tb_config_t value, logic [11:0] addr);
    plt_reg_pkg::ctrl_reg_t ctrl = '0;
    plt_reg_pkg::trigger_reg_t trigger = '0;
    plt_reg_pkg::coinc_reg_t coinc = '0;
    plt_reg_pkg::throttle_reg_t throttle = '0;
    plt_reg_pkg::census_reg_t census = '0;
    case (addr)
      plt_reg_pkg::CtrlAddr: begin
        ctrl.layer_enable = value.layer_enable;
        ctrl.throttle_enable = value.throttle_enable;
        ctrl.census_enable = value.census_enable;
        ctrl.sweep_enable = value.sweep_enable;
        ctrl.mode = value.master;
        return ctrl;
      end
      plt_reg_pkg::TriggerAddr: begin
        trigger.latency = 7'(value.latency);
        trigger.window = 4'(value.window);
        trigger.late_limit = 7'(value.late_limit);
        return trigger;
      end
      plt_reg_pkg::CoincAddr: begin
        coinc.stretch = 6'(value.stretch);
        coinc.layers = 3'(value.layers);
        coinc.dead_time = 10'(value.dead_time);
        return coinc;
      end
      plt_reg_pkg::ThrottleAddr: begin
        throttle.interval = 16'(value.throttle_interval);
        throttle.count = 8'(value.throttle_count);
        return throttle;
      end
      plt_reg_pkg::CensusAddr: begin
        census.dwell = 16'(value.census_dwell);
        census.threshold = 8'(value.census_threshold);
        return census;
      end
      plt_reg_pkg::IrqEnableAddr: return 32'(value.irq_enable);
      default: begin
        int index = (int'(addr) - int'(plt_reg_pkg::ColMaskAddr)) / 4;
        return value.col_mask[32*index+:32];
      end
    endcase
  endfunction

  // The record with one register replaced by a word the chip holds.
  function automatic tb_config_t config_merge(tb_config_t value, logic [11:0] addr,
                                              logic [31:0] word);
    plt_reg_pkg::ctrl_reg_t ctrl = word;
    plt_reg_pkg::trigger_reg_t trigger = word;
    plt_reg_pkg::coinc_reg_t coinc = word;
    plt_reg_pkg::throttle_reg_t throttle = word;
    plt_reg_pkg::census_reg_t census = word;
    case (addr)
      plt_reg_pkg::CtrlAddr: begin
        value.layer_enable = ctrl.layer_enable;
        value.throttle_enable = ctrl.throttle_enable;
        value.census_enable = ctrl.census_enable;
        value.sweep_enable = ctrl.sweep_enable;
        value.master = ctrl.mode;
      end
      plt_reg_pkg::TriggerAddr: begin
        value.latency = int'(trigger.latency);
        value.window = int'(trigger.window);
        value.late_limit = int'(trigger.late_limit);
      end
      plt_reg_pkg::CoincAddr: begin
        value.stretch = int'(coinc.stretch);
        value.layers = int'(coinc.layers);
        value.dead_time = int'(coinc.dead_time);
      end
      plt_reg_pkg::ThrottleAddr: begin
        value.throttle_interval = int'(throttle.interval);
        value.throttle_count = int'(throttle.count);
      end
      plt_reg_pkg::CensusAddr: begin
        value.census_dwell = int'(census.dwell);
        value.census_threshold = int'(census.threshold);
      end
      plt_reg_pkg::IrqEnableAddr: value.irq_enable = word[7:0];
      default: begin
        int index = (int'(addr) - int'(plt_reg_pkg::ColMaskAddr)) / 4;
        value.col_mask[32*index+:32] = word;
      end
    endcase
    return value;
  endfunction

  // Reset values of the register map.
  function automatic tb_config_t reset_config();
    tb_config_t value;
    value = config_merge(value, plt_reg_pkg::CtrlAddr, plt_reg_pkg::CtrlReset);
    value = config_merge(value, plt_reg_pkg::TriggerAddr, plt_reg_pkg::TriggerReset);
    value = config_merge(value, plt_reg_pkg::CoincAddr, plt_reg_pkg::CoincReset);
    value = config_merge(value, plt_reg_pkg::ThrottleAddr, plt_reg_pkg::ThrottleReset);
    value = config_merge(value, plt_reg_pkg::CensusAddr, plt_reg_pkg::CensusReset);
    value = config_merge(value, plt_reg_pkg::IrqEnableAddr, plt_reg_pkg::IrqEnableReset);
    value.col_mask = {plt_reg_pkg::ColMaskCount{plt_reg_pkg::ColMaskReset}};
    return value;
  endfunction

  // REFERENCE MODEL AND SCOREBOARD
  localparam int DeliveryLimit = 50;  // bins within which the matrix delivers a hit
  localparam int ClusterEvidence = 100;  // hits that mark a bin as holding a 300-hit cluster

  class tb_model;
    // configuration as programmed
    tb_config_t configuration;
    int latency;
    int window;
    int late_limit;
    int late_limit_before;
    longint config_cycle = -1000;
    bit master;
    bit trace;
    int chip_id;

    // time base
    longint now = -1;
    bit in_reset = 1'b1;
    longint reset_release;
    bit locked;
    bit have_bin;
    int bin;
    int phase;
    longint abs_bin;
    longint abs_history[4];
    longint sync_due = -1;
    bit sync_last;
    bit tick;
    bit sync_now;
    longint last_sync_cycle = -1000;
    longint epoch_abs;
    bit base_known;
    longint base_low;
    longint base_high;
    int quarantine;  // the larger of the late limit and the delivery limit, at a sync or port opening

    // region ports
    bit ports_open;
    bit [NumRegions-1:0] transfer_last;
    int unsigned order[NumRegions];
    tb_hit in_flight[$];
    int unsigned next_hit_id;
    bit [NumRegions-1:0] valid_last;
    port_hit_t hit_last[NumRegions];

    // golden mask writes, keyed by col * 256 + row
    bit golden_value[int];
    bit golden_before[int];
    longint golden_cycle[int];
    longint golden_open[int];  // first write of the band that is still open
    bit golden_mixed[int];  // the value changed within that band

    // buffer bounds
    int occupancy_low[NumRegions];
    int occupancy_high[NumRegions];
    tb_bin bin_table[longint];
    bit held[longint];
    int held_peak;
    longint releasing[$];

    // events
    tb_event pending[$];
    int unsigned event_count;
    master_accept_t master_expected[$];
    longint master_matched;
    longint master_dropped;  // optional accepts that did not come
    bit accept_in_last;
    bit accept_out_last;
    int accept_out_run;
    longint last_accept_cycle = -1000;

    // rising edges of enabled layer lines, by cycle, for the completing edge of each master accept
    bit [NumLayers-1:0] layer_last;
    bit [NumLayers-1:0] layer_enable_before;
    longint layer_enable_cycle = -1000;
    bit layer_edge_at[longint];

    // link
    longint link_words;
    bit link_valid_last;
    bit link_ready_last;
    logic [WordW-1:0] link_data_last;
    bit word_phase_known;
    int word_phase;
    frame_state_e frame_state;
    tb_frame frame;
    header1_t held_window;  // youngest event with a known window
    bit held_window_known;

    // interrupts
    bit [IrqBits-1:0] irq_sure;  // IRQ_STATUS bits set for certain
    bit [IrqBits-1:0] irq_maybe;  // bits that may be set
    bit [IrqBits-1:0] irq_enable;  // IRQ_ENABLE in force
    bit [IrqBits-1:0] irq_enable_next;
    bit irq_enable_written;
    bit [IrqBits-1:0] irq_clear;  // W1C bits of the access phase in this cycle
    bit [IrqBits-1:0] irq_due[longint];  // bits set for certain, by cycle
    irq_window_t irq_windows[$];
    bit irq_must;  // irq_o expected in the next cycle
    bit irq_may;
    bit irq_reset_first;
    bit census_ran;  // the census was enabled since the last reset
    longint census_log_from;
    bit busy_last;
    longint host_setup = -1;
    longint irq_cycles;
    longint irq_open_cycles;
    longint irq_rises;
    longint irq_falls;
    longint irq_exact_edges;
    longint irq_exact_sources[IrqBits];
    longint irq_bounded_sources[IrqBits];
    longint irq_status_reads;
    bit irq_last;
    bit irq_exact_last = 1'b1;

    // busy
    bit bounds_dirty;
    int queue_low;
    int queue_high;
    int derand_bound;
    int busy_high_run;
    int busy_low_run;

    // fast-OR
    bit [NumCols-1:0] or_history[FastOrDelay+2];  // column lines as sampled, newest first
    bit fast_or_last;
    bit fast_or_before;
    longint fast_or_rises;
    longint fast_or_held;  // rises held high with no open line behind them
    longint or_checked_from;
    longint or_excluded_cycles;  // only removed columns active, fast-OR low
    bit [NumCols-1:0] col_masked;
    bit [NumCols-1:0] mask_changes[$];
    longint mask_change_cycles[$];

    // hot-column throttle
    bit throttle_on;
    int throttle_interval;
    int throttle_count;
    bit throttle_phase_known;
    longint throttle_phase;  // a cycle at an interval boundary
    bit throttle_counting;
    bit [NumCols-1:0] edges_since_enable;
    bit [NumCols-1:0] throttled_sure;  // for the current interval
    bit [NumCols-1:0] throttled_maybe;
    bit [NumCols-1:0] throttled_sure_now;  // including the boundary zones
    bit [NumCols-1:0] throttled_maybe_now;
    int edges_inner[NumCols];  // certainly in the current interval
    int edges_begin[NumCols];  // in the zone that opened it
    int edges_zone[NumCols];  // in the zone now open

    // statistics
    longint transfers;
    longint fate_count[5];
    longint must_count;
    longint accepts;
    longint frames;
    longint skipped_frames;
    longint unknown_frames;
    longint cut_events;
    longint frame_hits;
    longint pads;
    longint blocks;
    longint busy_cycles;
    longint in_window;
    longint in_window_present;
    longint missing_truncated;
    longint missing_late;
    longint missing_skipped;
    longint truncated_bins;
    longint late_bins;
    longint lost_bins;
    longint window_bins;
    longint resets;
    longint syncs;

    // clusters of the stimulus, by the absolute bin of their stamp
    int cluster_drawn[longint];
    bit cluster_framed[longint];
    longint clusters;
    longint clusters_in_window;
    longint cluster_bin_hits;

    // counts since the last reset, for the chip's counters
    longint counted[5];
    longint counted_must;
    longint counted_maybe_masked;
    longint counted_transfers;
    longint counted_accepts;
    longint counted_frames;
    longint counted_skipped;

    function new(int chip);
      chip_id = chip;
      take_reset_config();
    endfunction

    // CONFIGURATION
    function void take_reset_config();
      configuration = reset_config();
      latency = configuration.latency;
      window = configuration.window;
      late_limit = configuration.late_limit;
      late_limit_before = late_limit;
      col_masked = configuration.col_mask;
      throttle_on = configuration.throttle_enable;
      throttle_interval = configuration.throttle_interval;
      throttle_count = configuration.throttle_count;
    endfunction

    // Takes what the host has just written. The mode in force is left to the caller, because a mode
    // change waits for the coincidences in flight.
    function void configure(tb_config_t value);
      if (value.latency != configuration.latency || value.window != configuration.window ||
          value.late_limit != configuration.late_limit)
        set_trigger(value.latency, value.window, value.late_limit);
      if (value.layer_enable != configuration.layer_enable) begin
        layer_enable_before = configuration.layer_enable;
        layer_enable_cycle  = now;
      end
      for (int i = 0; i < plt_reg_pkg::ColMaskCount; i++)
      if (value.col_mask[32*i+:32] != configuration.col_mask[32*i+:32])
        set_col_mask(i, value.col_mask[32*i+:32]);
      set_throttle(value.throttle_enable, value.throttle_interval, value.throttle_count);
      configuration = value;
    endfunction

    function void set_trigger(int new_latency, int new_window, int new_late_limit);
      late_limit_before = late_limit;
      latency = new_latency;
      window = new_window;
      late_limit = new_late_limit;
      config_cycle = now;
    endfunction

    function void set_col_mask(int index, logic [31:0] value);
      bit [NumCols-1:0] changed = '0;
      for (int i = 0; i < 32; i++) begin
        changed[32*index+i] = col_masked[32*index+i] != value[i];
        col_masked[32*index+i] = value[i];
      end
      mask_changes.push_back(changed);
      mask_change_cycles.push_back(now);
    endfunction

    function void set_throttle(bit enable, int interval, int count);
      if (enable && !throttle_on) begin
        edges_since_enable = '0;
        throttle_phase_known = 1'b0;
        throttle_counting = 1'b0;
        throttled_sure = '0;
        throttled_maybe = '0;
      end
      throttle_on = enable;
      throttle_interval = interval;
      throttle_count = count;
    endfunction

    // Called with the first cycle at which the status registers showed a new interval.
    function void set_throttle_phase(longint boundary);
      throttle_phase = boundary;
      throttle_phase_known = 1'b1;
    endfunction

    // Writes that follow each other within the settle time form one band, and a lookup anywhere in
    // it may see any of their values.
    function void set_golden(int col, int row, bit value);
      int key = col * RowCount + row;
      bit old = golden_value.exists(key) ? golden_value[key] : 1'b0;
      if (golden_cycle.exists(key) && now <= golden_cycle[key] + 2 * ConfigSettle) begin
        golden_mixed[key] |= value != old;
      end else begin
        golden_before[key] = old;
        golden_open[key]   = now;
        golden_mixed[key]  = value != old;
      end
      golden_value[key] = value;
      golden_cycle[key] = now;
    endfunction

    // PREDICTION FOR STIMULUS
    // Gives the absolute bin and the phase of a future cycle, assuming no sync before it.
    function void predict(longint cycle, output longint future_abs, output int future_phase);
      longint steps = cycle - now + phase;
      future_abs   = abs_bin + steps / BinLength;
      future_phase = int'(steps % BinLength);
    endfunction

    function longint cycle_of(longint target_abs, int target_phase);
      return now + (target_abs - abs_bin) * BinLength + (target_phase - phase);
    endfunction

    function bit idle();
      return pending.size() == 0 && frame_state == FrameIdle && in_flight.size() == 0 && master_expected.size() == 0 &&
          link_words % BlockWords == 0;
    endfunction

    // BIN RECORDS
    function tb_bin get_bin(longint abs_bin_index);
      if (!bin_table.exists(abs_bin_index)) begin
        bin_table[abs_bin_index] = new;
        bin_table[abs_bin_index].abs_bin = abs_bin_index;
      end
      return bin_table[abs_bin_index];
    endfunction

    function answer_e live(longint bin_index, longint age);
      if (age > HorizonAge - 1 || age < 0 || !base_known) return AnswerNo;
      if (bin_index >= base_high + quarantine) return AnswerYes;
      if (bin_index < base_low + quarantine) return AnswerNo;
      return AnswerMaybe;
    endfunction

    function bit covered(longint bin_index);
      foreach (pending[i]) if (pending[i].covers(bin_index)) return 1'b1;
      return 1'b0;
    endfunction

    function void note_cluster(longint bin_index);
      cluster_drawn[bin_index] = cluster_drawn.exists(bin_index) ? cluster_drawn[bin_index] + 1 : 1;
      clusters++;
    endfunction

    function void mark_truncation(longint bin_index);
      tb_bin b = get_bin(bin_index);
      b.trunc_possible = 1'b1;
    endfunction

    // Entries of a list freed at a tick may serve an append only from the next cycle, so the upper
    // bound drops one cycle after the lower bound.
    function void release_bin(longint bin_index);
      releasing.push_back(bin_index);
    endfunction

    function void release_now();
      while (releasing.size() > 0) begin
        longint bin_index = releasing.pop_front();
        if (!bin_table.exists(bin_index)) continue;
        for (int r = 0; r < NumRegions; r++) begin
          occupancy_high[r] -= bin_table[bin_index].stored_high[r];
          bin_table[bin_index].stored_high[r] = 0;
        end
      end
    endfunction

    // CYCLE
    function void cycle(sample_t s);
      now++;
      if (s.reset) begin
        if (!in_reset) do_reset();
        in_reset = 1'b1;
        irq_reset(s);
        // Flops take their reset values only at the first clock edge in reset.
        if (now < 2) return;
        if (s.ready != 0) fail("ports", now, "hit_ready_o high in reset");
        if (s.link_valid) fail("link", now, "link_valid_o high in reset");
        return;
      end
      if (in_reset) begin
        in_reset = 1'b0;
        reset_release = now;
        or_checked_from = now + 16;
        irq_window(IrqInitDone, now + InitCycles, -1, 1'b1);
      end

      release_now();
      timebase(s);
      if (tick) do_tick();
      if (sync_now) do_sync();
      ports(s);
      list_writes();
      triggers(s);
      link(s);
      busy(s);
      fast_or(s);
      interrupts(s);
    endfunction

    // RESET
    function void do_reset();
      resets++;
      irq_reset_first = 1'b1;
      foreach (pending[i]) cut_events++;
      foreach (counted[i]) counted[i] = 0;
      counted_must = 0;
      counted_maybe_masked = 0;
      counted_transfers = 0;
      counted_accepts = 0;
      counted_frames = 0;
      counted_skipped = 0;
      pending.delete();
      frame = null;
      frame_state = FrameIdle;
      in_flight.delete();
      bin_table.delete();
      held.delete();
      releasing.delete();
      golden_value.delete();
      golden_before.delete();
      golden_cycle.delete();
      golden_open.delete();
      golden_mixed.delete();
      for (int r = 0; r < NumRegions; r++) begin
        occupancy_low[r]  = 0;
        occupancy_high[r] = 0;
      end
      locked = 1'b0;
      have_bin = 1'b0;
      ports_open = 1'b0;
      base_known = 1'b0;
      event_count = 0;
      sync_due = -1;
      link_words = 0;
      word_phase_known = 1'b0;
      link_valid_last = 1'b0;
      link_ready_last = 1'b0;
      transfer_last = '0;
      valid_last = '0;
      accept_in_last = 1'b0;
      accept_out_last = 1'b0;
      held_window_known = 1'b0;
      take_reset_config();
      master = configuration.master;
      master_expected.delete();
      layer_edge_at.delete();
      mask_changes.delete();
      mask_change_cycles.delete();
      throttle_phase_known = 1'b0;
      throttle_counting = 1'b0;
      throttled_sure = '0;
      throttled_maybe = '0;
      bounds_dirty = 1'b1;
    endfunction

    // TIME BASE
    function void timebase(sample_t s);
      int observed = int'(gray_decode(s.bin_gray));
      tick = 1'b0;
      sync_now = 1'b0;
      for (int i = 3; i > 0; i--) abs_history[i] = abs_history[i-1];

      if (!locked) begin
        if (have_bin && observed != bin) begin
          locked = 1'b1;
          phase = 0;
          tick = 1'b1;
          epoch_abs = abs_bin + 1;
        end
        bin = observed;
        have_bin = 1'b1;
      end else if (now == sync_due) begin
        if (observed != 0)
          fail("timebase", now, $sformatf("bin %0d three cycles after sync, expected 0", observed));
        bin = observed;
        phase = 0;
        sync_now = 1'b1;
      end else if (phase == BinLength - 1) begin
        if (observed != ((bin + 1) & 8'hFF))
          fail("timebase", now, $sformatf(
               "bin %0d after bin %0d, expected the next bin", observed, bin));
        bin   = observed;
        phase = 0;
        tick  = 1'b1;
      end else begin
        if (observed != bin) begin
          fail("timebase", now, $sformatf("bin changed to %0d after %0d cycles", observed, phase + 1
               ));
          bin   = observed;
          phase = 0;
        end else begin
          phase++;
        end
      end

      if (tick) abs_bin++;
      abs_history[0] = abs_bin;

      if (s.sync && !sync_last) begin
        sync_due = now + 3;
        last_sync_cycle = now;
      end
      sync_last = s.sync;
    endfunction

    function void do_tick();
      longint expiring = abs_bin - HorizonAge;
      longint keys[$];

      // expiry of the bin whose slot is recycled
      if (expiring >= epoch_abs) begin
        if (bin_table.exists(expiring))
          for (int r = 0; r < NumRegions; r++) begin
            occupancy_low[r] -= bin_table[expiring].stored_low[r];
            bin_table[expiring].stored_low[r] = 0;
          end
        if (covered(expiring)) begin
          if (held.size() >= HoldEntries) mark_truncation(expiring);
          held[expiring] = 1'b1;
          if (held.size() > held_peak) held_peak = held.size();
        end else begin
          release_bin(expiring);
        end
      end

      // held bins leave at the age limit or after their last reader
      foreach (held[key]) keys.push_back(key);
      foreach (keys[i]) begin
        if (abs_bin - keys[i] >= HoldAge) begin
          if (covered(keys[i])) mark_truncation(keys[i]);
          release_bin(keys[i]);
          held.delete(keys[i]);
        end else if (!covered(keys[i])) begin
          release_bin(keys[i]);
          held.delete(keys[i]);
        end
      end

      if (abs_bin % 64 == 0) prune();
      bounds_dirty = 1'b1;
    endfunction

    // Drops bin records that no pending event or buffer bound can still use.
    function void prune();
      longint oldest = abs_bin - 2 * HoldAge;
      longint keys[$];
      foreach (pending[i])
      if (pending[i].end_abs - WindowLimit < oldest) oldest = pending[i].end_abs - WindowLimit;
      foreach (bin_table[key]) if (key < oldest && !held.exists(key)) keys.push_back(key);
      foreach (keys[i]) bin_table.delete(keys[i]);
    endfunction

    function void do_sync();
      syncs++;
      foreach (pending[i]) begin
        if (pending[i].queued == Skipped) continue;
        pending[i].sync_trunc = 1'b1;
        for (int k = 0; k < pending[i].window; k++)
        if (abs_bin - (pending[i].end_abs - k) < HorizonAge) pending[i].sync_late[k] = 1'b1;
      end
      foreach (bin_table[key])
      for (int r = 0; r < NumRegions; r++) begin
        bin_table[key].stored_low[r]  = 0;
        bin_table[key].stored_high[r] = 0;
      end
      for (int r = 0; r < NumRegions; r++) begin
        occupancy_low[r]  = 0;
        occupancy_high[r] = 0;
      end
      held.delete();
      releasing.delete();
      event_count = 0;
      epoch_abs   = abs_bin;
      if (ports_open) begin
        base_low   = abs_bin;
        base_high  = abs_bin;
        quarantine = (late_limit > DeliveryLimit) ? late_limit : DeliveryLimit;
      end
      if (now - last_accept_cycle < 8 && !order_open)
        fail("stimulus", now, "an accept within 8 cycles of a sync has no defined order");
      bounds_dirty = 1'b1;
    endfunction

    // REGION PORTS
    function void ports(sample_t s);
      bit [NumRegions-1:0] transfer;
      if (!ports_open) begin
        if (s.ready == 0) return;
        ports_open = 1'b1;
        if (!locked) fail("ports", now, "ports opened before the bin counter ran");
        if (s.ready != '1)
          fail("ports", now, $sformatf("ports opened unevenly, ready %b", s.ready));
        if (now - reset_release < InitCycles)
          fail("ports", now, $sformatf(
               "ports opened %0d cycles after reset release", now - reset_release));
        // The count of bins starts in the cycle init_done rises, which is within a few cycles before
        // the first ready, so the base can be off by one bin.
        base_low   = abs_history[3] - 1;
        base_high  = abs_bin;
        quarantine = (late_limit > DeliveryLimit) ? late_limit : DeliveryLimit;
        base_known = 1'b1;
        irq_seen_by(IrqInitDone, now);
      end

      for (int r = 0; r < NumRegions; r++) begin
        if (s.ready[r] == transfer_last[r])
          fail("ports", now, $sformatf(
               "region %0d ready is %b, previous cycle transfer %b", r, s.ready[r], transfer_last[r]
               ));
        if (valid_last[r] && !transfer_last[r] && (!s.valid[r] || s.hit[r] != hit_last[r]))
          fail("stimulus", now, $sformatf("region %0d withdrew or changed a hit before transfer", r
               ));
        transfer[r] = s.valid[r] && s.ready[r];
        if (transfer[r]) begin
          tb_hit h = new;
          h.id = next_hit_id++;
          h.region = r;
          h.col = r * RegionWidth + int'(s.hit[r].col);
          h.row = int'(s.hit[r].row);
          h.tot = int'(s.hit[r].tot);
          h.stamp = int'(gray_decode(s.hit[r].bin_gray));
          h.transfer_cycle = now;
          h.order = order[r]++;
          in_flight.push_back(h);
          transfers++;
          counted_transfers++;
        end
        hit_last[r] = s.hit[r];
      end
      transfer_last = transfer;
      valid_last = s.valid;
    endfunction

    function void list_writes();
      while (in_flight.size() > 0 && in_flight[0].transfer_cycle + WriteDelay <= now) begin
        tb_hit h = in_flight.pop_front();
        if (h.transfer_cycle + WriteDelay < now) fail("model", now, "list write missed");
        classify(h);
      end
    endfunction

    function bit read_possible(longint bin_index, tb_hit h);
      bit possible = 1'b0;
      foreach (pending[i])
      if (pending[i].covers(bin_index) && abs_bin > pending[i].end_abs + pending[i].late_limit) begin
        possible = 1'b1;
        h.readers.push_back(pending[i]);
      end
      return possible;
    endfunction

    function bit read_by(tb_hit h);
      foreach (h.readers[i])
      if (h.readers[i].covers(h.bin_abs) &&
          h.write_abs > h.readers[i].end_abs + h.readers[i].late_limit)
        return 1'b1;
      return 1'b0;
    endfunction

    // An event whose late limit was left open until its frame showed the side of a trigger write
    // has it now. A hit that no closed event could have read is then judged again.
    function void rejudge(tb_event e);
      for (int k = 0; k < e.window; k++) begin
        tb_bin b;
        bit flag = 1'b0;
        if (!bin_table.exists(e.end_abs - k)) continue;
        b = bin_table[e.end_abs-k];
        foreach (b.hits[j]) begin
          tb_hit h = b.hits[j];
          if (h.fate == FateCandidate && h.maybe_late && !h.age_open && !read_by(h)) begin
            h.maybe_late = 1'b0;
            h.flag_open  = 1'b0;
            if (h.store_open) begin
              h.must = 1'b1;
              must_count++;
              counted_must++;
            end
          end
          flag |= h.flag_open;
        end
        if (!b.late_forced) b.late_possible = flag;
      end
    endfunction

    function void classify(tb_hit h);
      tb_bin b;
      answer_e alive;
      int key;
      int limit_high;
      int limit_low;
      bit maybe_late;

      h.age = (bin - h.stamp) & 8'hFF;
      h.bin_abs = abs_bin - h.age;
      b = get_bin(h.bin_abs);
      b.hits.push_back(h);

      // golden mask, judged in the lookup cycle
      key = h.col * RowCount + h.row;
      if (golden_value.exists(key)) begin
        longint lookup = h.transfer_cycle + 1;
        if (lookup > golden_cycle[key] + ConfigSettle) begin
          if (golden_value[key]) h.fate = FateMasked;
        end else if (lookup >= golden_open[key] - 2) begin
          if (golden_mixed[key]) begin
            h.maybe_masked = 1'b1;
            counted_maybe_masked++;
          end else if (golden_value[key]) h.fate = FateMasked;
        end else if (golden_before[key]) begin
          h.fate = FateMasked;
        end
        if (h.fate == FateMasked) begin
          fate_count[FateMasked]++;
          counted[FateMasked]++;
          return;
        end
      end

      census_may_mask(h, key);

      alive = live(h.bin_abs, h.age);
      if (alive == AnswerNo) begin
        h.fate = FateBeyond;
        fate_count[FateBeyond]++;
        counted[FateBeyond]++;
        return;
      end

      limit_high = late_limit;
      limit_low  = late_limit;
      if (now <= config_cycle + ConfigSettle) begin
        if (late_limit_before > limit_high) limit_high = late_limit_before;
        if (late_limit_before < limit_low) limit_low = late_limit_before;
      end
      if (h.age > limit_high) begin
        h.fate = FateLate;
        fate_count[FateLate]++;
        counted[FateLate]++;
        if (alive == AnswerYes) b.late_certain = 1'b1;
        else begin
          b.late_possible = 1'b1;
          h.flag_open = 1'b1;
        end
        return;
      end
      h.write_abs = abs_bin;
      h.age_open = h.age > limit_low;
      maybe_late = h.age_open || read_possible(h.bin_abs, h);
      h.flag_open = maybe_late;

      if (occupancy_low[h.region] >= BufferSize) begin
        if (trace) overflow_trace(h);
        h.fate = FateOverflow;
        fate_count[FateOverflow]++;
        counted[FateOverflow]++;
        if (alive == AnswerYes && !maybe_late && !h.maybe_masked)
          irq_source(IrqHitOverflow, h.transfer_cycle + ListWriteDelay);
        else irq_window(IrqHitOverflow, now, now, 1'b0);
        if (alive == AnswerYes && !maybe_late) b.trunc_certain = 1'b1;
        else b.trunc_possible = 1'b1;
        if (maybe_late) b.late_possible = 1'b1;
        return;
      end

      h.fate = FateCandidate;
      fate_count[FateCandidate]++;
      counted[FateCandidate]++;
      h.maybe_late = maybe_late;
      if (maybe_late) b.late_possible = 1'b1;
      if (occupancy_high[h.region] >= BufferSize) begin
        b.trunc_possible = 1'b1;
        irq_window(IrqHitOverflow, now, now, 1'b0);
      end
      h.store_open = alive == AnswerYes && !h.maybe_masked && occupancy_high[h.region] < BufferSize;
      h.must = h.store_open && !maybe_late;
      if (h.must) begin
        must_count++;
        counted_must++;
        occupancy_low[h.region]++;
        b.stored_low[h.region]++;
      end
      occupancy_high[h.region]++;
      b.stored_high[h.region]++;
      b.candidates++;
      bounds_dirty = 1'b1;
    endfunction

    // CENSUS
    // The census masks a pixel at a time the ports do not show, so every hit of a pixel it may mask
    // is allowed to be dropped as masked.
    bit census_open[int];  // keyed by col * 256 + row

    function void allow_census_mask(int col, int row);
      census_open[col*RowCount+row] = 1'b1;
    endfunction

    function void census_may_mask(tb_hit h, int key);
      if (!census_open.exists(key) || h.maybe_masked) return;
      h.maybe_masked = 1'b1;
      counted_maybe_masked++;
    endfunction

    function void overflow_trace(tb_hit h);
      int total = 0;
      string line = "";
      foreach (bin_table[key])
      if (bin_table[key].stored_low[h.region] != 0) begin
        total += bin_table[key].stored_low[h.region];
        line = {line, $sformatf(" %0d:%0d", abs_bin - key, bin_table[key].stored_low[h.region])};
      end
      $display("OVERFLOW cycle %0d region %0d col %0d row %0d age %0d, low %0d high %0d, ages:%s",
               now, h.region, h.col, h.row, h.age, occupancy_low[h.region],
               occupancy_high[h.region], line);
    endfunction

    // TRIGGERS
    function void triggers(sample_t s);
      layer_edges(s);
      if (!master) begin
        if (s.accept_out) fail("trigger", now, "accept_o high in slave mode");
        if (s.accept_in && !accept_in_last) on_accept(latency);
      end else begin
        if (s.accept_out && !accept_out_last) begin
          int index = -1;
          foreach (master_expected[i]) if (master_expected[i].cycle == now) index = i;
          if (index < 0) begin
            fail("trigger", now, "accept_o rose with no coincidence 8L cycles before");
            on_accept(latency);
          end else begin
            if (!layer_edge_at.exists(now - BinLength * master_expected[index].latency))
              fail("trigger", now, $sformatf(
                   "accept_o 8L after cycle %0d, which has no rising edge of an enabled layer line",
                   now - BinLength * master_expected[index].latency));
            on_accept(master_expected[index].latency);
            master_expected.delete(index);
            master_matched++;
          end
          accept_out_run = 0;
        end
        while (master_expected.size() > 0 && master_expected[0].cycle < now) begin
          if (master_expected[0].optional) master_dropped++;
          else
            fail("trigger", now, $sformatf(
                 "no accept_o in cycle %0d, 8L after a coincidence", master_expected[0].cycle));
          void'(master_expected.pop_front());
        end
        if (s.accept_out) accept_out_run++;
        if (!s.accept_out && accept_out_last && accept_out_run != PulseCycles)
          fail("trigger", now, $sformatf("accept_o high for %0d cycles", accept_out_run));
      end
      accept_in_last  = s.accept_in;
      accept_out_last = s.accept_out;
    endfunction

    // Only the rising edge of an enabled line can complete a coincidence. An edge within the settle
    // time of an enable write may take either enable.
    function void layer_edges(sample_t s);
      bit [NumLayers-1:0] enabled = configuration.layer_enable;
      if (now - layer_enable_cycle <= ConfigSettle) enabled |= layer_enable_before;
      if ((s.layer_or & ~layer_last & enabled) != 0) layer_edge_at[now] = 1'b1;
      if (layer_edge_at.exists(now - LayerEdgeHistory)) layer_edge_at.delete(now - LayerEdgeHistory);
      layer_last = s.layer_or;
    endfunction

    function void expect_master(longint at, int accept_latency, bit optional = 1'b0);
      master_accept_t item;
      int index = master_expected.size();
      item.cycle = at;
      item.latency = accept_latency;
      item.optional = optional;
      while (index > 0 && master_expected[index-1].cycle > at) index--;
      master_expected.insert(index, item);
    endfunction

    // Marks every expected accept whose coincidence lies within margin cycles of a cycle as optional.
    function void expect_optional_near(longint at, int margin);
      foreach (master_expected[i]) begin
        longint edge_cycle = master_expected[i].cycle - BinLength * master_expected[i].latency;
        if (edge_cycle >= at - margin && edge_cycle <= at + margin)
          master_expected[i].optional = 1'b1;
      end
    endfunction

    function void on_accept(int accept_latency);
      tb_event e = new;
      int skip_high = 0;
      queue_low_now();
      e.number = event_count & 16'hFFFF;
      event_count++;
      e.accept_cycle = now;
      e.accept_abs = abs_bin;
      e.latency = accept_latency;
      e.window = window;
      e.late_limit = late_limit;
      e.end_abs = abs_bin - accept_latency;
      e.end_bin = (bin - accept_latency) & 8'hFF;
      for (int k = 0; k < e.window; k++)
      case (live(
          e.end_abs - k, abs_bin - (e.end_abs - k)
      ))
        AnswerNo: e.lost_certain[k] = 1'b1;
        AnswerMaybe: e.lost_possible[k] = 1'b1;
        default: ;
      endcase
      if (queue_high < QueueSize) e.queued = Queued;
      else if (queue_low >= QueueSize) e.queued = Skipped;
      else e.queued = QueueUnknown;
      foreach (pending[i]) if (pending[i].queued != Queued) skip_high++;
      e.unknown_allowed = skip_high >= SkipRecords;
      // Past 16 records an accept that finds the queue full may also be vetoed for want of room.
      if (e.queued != Queued)
        irq_window(IrqSkipped, now, now + AcceptRegisterLag,
                   e.queued == Skipped && !e.unknown_allowed);
      if (now - config_cycle < ConfigSettle && !order_open)
        fail("stimulus", now,
             "an accept within a few cycles of a register write has no defined window");
      if (now - last_sync_cycle < 8 && !order_open)
        fail("stimulus", now, "an accept within 8 cycles of a sync has no defined order");
      pending.push_back(e);
      accepts++;
      counted_accepts++;
      if (trace)
        $display(
            "ACCEPT cycle %0d event %0d E %0d W %0d queue %s (low %0d, high %0d)",
            now,
            e.number,
            e.end_bin,
            e.window,
            e.queued.name(),
            queue_low,
            queue_high
        );
      last_accept_cycle = now;
      bounds_dirty = 1'b1;
    endfunction

    function void queue_low_now();
      queue_low  = 0;
      queue_high = 0;
      foreach (pending[i]) begin
        if (pending[i].queued == Queued && abs_bin - pending[i].end_abs < HorizonAge - 1)
          queue_low++;
        if (pending[i].queued != Skipped) queue_high++;
      end
    endfunction

    // LINK
    function void link(sample_t s);
      bit new_word;
      if (link_valid_last && !link_ready_last && (!s.link_valid || s.link_data != link_data_last))
        fail("link", now, "link word withdrawn or changed before ready");
      new_word = s.link_valid && (!link_valid_last || link_ready_last);
      if (new_word) begin
        if (!word_phase_known) begin
          word_phase = int'(now % SlotCycles);
          word_phase_known = 1'b1;
        end else if (now % SlotCycles != word_phase) begin
          fail("link", now, "link_valid_o rose outside a word slot");
        end
      end
      if (s.link_valid && s.link_ready) link_word(s.link_data);
      link_valid_last = s.link_valid;
      link_ready_last = s.link_ready;
      link_data_last  = s.link_data;
    endfunction

    function void link_word(logic [WordW-1:0] word);
      int slot = int'(link_words % BlockWords);
      link_words++;
      if (slot == 0) begin
        blocks++;
        if (word != LinkMarker)
          fail("link", now, $sformatf("block starts with %08x, not the marker", word));
      end else if (slot <= DataWords) begin
        if (word == PadWord) begin
          pads++;
          if (slot == 1) fail("link", now, "block started with no frame word ready");
        end else if (word[31:30] == WordPad) begin
          fail("link", now, $sformatf("pad-type word %08x is not zero", word));
        end else begin
          frame_word(word);
        end
      end
    endfunction

    function void frame_word(logic [WordW-1:0] word);
      word_type_e kind = word_type_e'(word[31:30]);
      bounds_dirty = 1'b1;
      case (frame_state)
        FrameIdle: begin
          if (kind == WordHeader && !word[29]) begin
            frame = new;
            frame.head0 = word;
            frame.first_cycle = now;
            frame_state = FrameHeader1;
          end else begin
            fail("frame", now, $sformatf("word %08x where a frame should start", word));
          end
        end
        FrameHeader1: begin
          if (kind == WordHeader && word[29]) begin
            frame.head1 = word;
            frame_state = FrameBody;
          end else begin
            fail("frame", now, $sformatf("word %08x where header 1 should be", word));
            frame_state = FrameIdle;
          end
        end
        default: begin
          if (kind == WordHit) begin
            frame.hits.push_back(word);
          end else if (kind == WordTrailer) begin
            frame.trailer = word;
            check_frame(frame);
            frame = null;
            frame_state = FrameIdle;
          end else begin
            fail("frame", now, $sformatf(
                 "header %08x inside the frame of event %0d", word, frame.head0.event_num));
            frame_state = FrameIdle;
            if (!word[29]) frame_word(word);
          end
        end
      endcase
    endfunction

    // FRAME CHECK
    function void check_frame(tb_frame f);
      tb_event e;
      int index = -1;
      int width;
      longint last_key = -1;
      bit used[int unsigned];
      string name;

      frames++;
      counted_frames++;
      counted_skipped += f.trailer.skipped;
      if (trace)
        $display(
            "FRAME cycle %0d event %0d E %0d W %0d hits %0d truncated %02x late %02x skipped %0d unknown %0d",
            now,
            f.head0.event_num,
            f.head1.end_bin,
            f.head1.window,
            f.hits.size(),
            f.trailer.truncated,
            f.trailer.late,
            f.trailer.skipped,
            f.trailer.window_unknown
        );
      if (pending.size() == 0) begin
        fail("frame", now, $sformatf(
             "frame of event %0d with no accept waiting for a frame", f.head0.event_num));
        return;
      end

      // Frames follow the accepts one for one. A number that belongs to a later accept means that
      // frames went missing, any other number is wrong and the frame is taken as the next accept's.
      if (pending[0].number == f.head0.event_num) begin
        index = 0;
      end else begin
        foreach (pending[i])
        if (i > 0 && pending[i].number == f.head0.event_num) begin
          index = i;
          break;
        end
        if (index < 0) begin
          fail("frame", now, $sformatf(
               "frame numbered %0d where event %0d (accept cycle %0d) is next",
               f.head0.event_num,
               pending[0].number,
               pending[0].accept_cycle
               ));
          index = 0;
        end
      end
      for (int i = 0; i < index; i++)
      fail("frame", now, $sformatf(
           "no frame for event %0d before event %0d", pending[i].number, f.head0.event_num));
      e = pending[index];
      name = $sformatf("event %0d", e.number);
      for (int i = 0; i <= index; i++) void'(pending.pop_front());

      if (f.head0.chip_id != chip_id[7:0] || f.head0.zero != 0 || f.head1.zero != 0)
        fail("frame", now, $sformatf(
             "%s header chip ID %0d or zero fields wrong", name, f.head0.chip_id));
      width = int'(f.head1.window);

      // skipped frame
      if (f.trailer.skipped) begin
        skipped_frames++;
        if (e.queued == Queued)
          fail("frame", now, $sformatf("%s skipped with the queue not full", name));
        if (f.trailer.window_unknown) begin
          unknown_frames++;
          if (!e.unknown_allowed)
            fail("frame", now, $sformatf("%s has window unknown with skip records free", name));
          if (!held_window_known || f.head1.end_bin != held_window.end_bin || f.head1.window != held_window.window)
            fail("frame", now, $sformatf(
                 "%s has window unknown with E %0d W %0d, the youngest event held has E %0d W %0d",
                 name,
                 f.head1.end_bin,
                 f.head1.window,
                 held_window.end_bin,
                 held_window.window
                 ));
        end else begin
          void'(check_window(e, f, name));
          held_window = f.head1;
          held_window_known = 1'b1;
        end
        if (f.hits.size() != 0 || f.trailer.hit_count != 0)
          fail("frame", now, $sformatf("%s is skipped but holds hits", name));
        if (f.trailer.truncated != 8'((1 << width) - 1) || f.trailer.late != 0)
          fail("frame", now, $sformatf(
               "%s skipped trailer masks %02x %02x", name, f.trailer.truncated, f.trailer.late));
        if (!f.trailer.window_unknown) count_skipped(e);
        return;
      end

      if (e.queued == Skipped) fail("frame", now, $sformatf("%s should have been skipped", name));

      // A sync after the accept expires E at once, so only frames without one are timed.
      if (e.accept_cycle > last_sync_cycle + 8 && abs_bin - e.end_abs < HorizonAge)
        fail("frame", now, $sformatf(
             "%s trailer on the link at age %0d of E, before E left the horizon",
             name,
             abs_bin - e.end_abs
             ));
      if (f.trailer.window_unknown)
        fail("frame", now, $sformatf("%s window unknown without skip", name));
      if (!check_window(e, f, name)) return;
      held_window = f.head1;
      held_window_known = 1'b1;
      if (f.trailer.hit_count != f.hits.size())
        fail("frame", now, $sformatf(
             "%s trailer counts %0d hits, frame holds %0d", name, f.trailer.hit_count, f.hits.size()
             ));
      if ((f.trailer.truncated >> e.window) != 0 || (f.trailer.late >> e.window) != 0)
        fail("frame", now, $sformatf("%s flags bins beyond its window", name));

      // hits, in bin, column and arrival order
      foreach (f.hits[i]) begin
        hit_word_t word = f.hits[i];
        int k = (e.end_bin - int'(word.bin)) & 8'hFF;
        longint key = 0;
        tb_hit found = null;
        string seen = "";
        if (k >= e.window) begin
          fail("frame", now, $sformatf(
               "%s holds a hit of bin %0d outside its window", name, word.bin));
          continue;
        end
        if (e.lost_certain[k]) begin
          fail("frame", now, $sformatf(
               "%s holds a hit of bin %0d, which was not live at the accept", name, word.bin));
          continue;
        end
        if (bin_table.exists(e.end_abs - k)) begin
          tb_bin b = bin_table[e.end_abs-k];
          foreach (b.hits[j]) begin
            tb_hit h = b.hits[j];
            if (h.col == int'(word.col) && h.row == int'(word.row) && h.tot == int'(word.tot) &&
                !used.exists(
                    h.id
                )) begin
              if (h.fate == FateCandidate) begin
                found = h;
                break;
              end
              seen = h.fate.name();
            end
          end
        end
        if (found == null) begin
          fail("frame", now, $sformatf(
               "%s holds col %0d row %0d bin %0d tot %0d, model has %s",
               name,
               word.col,
               word.row,
               word.bin,
               word.tot,
               seen == "" ? "no such hit" : seen
               ));
          continue;
        end
        used[found.id] = 1'b1;
        key = (longint'(e.window - 1 - k) << 48) | (longint'(found.col) << 36) | longint'(found.order);
        if (key <= last_key) begin
          fail("frame", now, $sformatf(
               "%s hit col %0d row %0d bin %0d out of order", name, word.col, word.row, word.bin));
          if (trace) order_trace(f, e, found.region, k);
        end
        last_key = key;
      end
      frame_hits += f.hits.size();

      // flags and completeness per window bin
      for (int k = 0; k < e.window; k++) begin
        longint x = e.end_abs - k;
        tb_bin b = bin_table.exists(x) ? bin_table[x] : null;
        bit trunc = f.trailer.truncated[k];
        bit late = f.trailer.late[k];
        bit trunc_required = e.lost_certain[k] || (b != null && b.trunc_certain);
        bit trunc_allowed = trunc_required || e.lost_possible[k] || e.sync_trunc || (b != null && b.trunc_possible);
        bit late_required = e.sync_late[k] || (b != null && b.late_certain);
        bit late_allowed = late_required || (b != null && b.late_possible);
        int bin_hits = 0;
        window_bins++;
        truncated_bins += trunc;
        late_bins += late;
        lost_bins += e.lost_certain[k];
        if (trunc_required && !trunc)
          fail("frame", now, $sformatf(
               "%s bin %0d (k=%0d) must be flagged truncated", name, x & 8'hFF, k));
        if (trunc && !trunc_allowed)
          fail("frame", now, $sformatf(
               "%s bin %0d (k=%0d) flagged truncated without cause", name, x & 8'hFF, k));
        if (late_required && !late)
          fail("frame", now, $sformatf("%s bin %0d (k=%0d) must be flagged late", name, x & 8'hFF, k
               ));
        if (late && !late_allowed)
          fail("frame", now, $sformatf(
               "%s bin %0d (k=%0d) flagged late without a late hit", name, x & 8'hFF, k));
        if (b == null) continue;
        foreach (b.hits[j]) begin
          tb_hit h = b.hits[j];
          if (h.fate == FateMasked) continue;
          in_window++;
          bin_hits++;
          if (used.exists(h.id)) begin
            in_window_present++;
            continue;
          end
          if (trunc) missing_truncated++;
          else if (late) missing_late++;
          if (h.fate == FateCandidate && !trunc && !(late && h.maybe_late) && !h.maybe_masked)
            fail("frame", now, $sformatf(
                 "%s misses col %0d row %0d bin %0d tot %0d (age %0d, transfer cycle %0d)",
                 name,
                 h.col,
                 h.row,
                 x & 8'hFF,
                 h.tot,
                 h.age,
                 h.transfer_cycle
                 ));
        end
        count_cluster(x, bin_hits);
      end
    endfunction

    // A drawn cluster counts once, and only if its predicted bin took at least ClusterEvidence hits
    // at the ports, so that a wrong prediction cannot count.
    function void count_cluster(longint bin_index, int hits);
      if (hits < ClusterEvidence || !cluster_drawn.exists(bin_index)) return;
      if (cluster_framed.exists(bin_index)) return;
      cluster_framed[bin_index] = 1'b1;
      clusters_in_window += cluster_drawn[bin_index];
      cluster_bin_hits += hits;
    endfunction

    // Lists one region's stream of a window bin as framed and as transferred.
    function void order_trace(tb_frame f, tb_event e, int region, int k);
      tb_bin b = bin_table[e.end_abs-k];
      string line = "  framed:";
      foreach (f.hits[j])
      if (f.hits[j].col / RegionWidth == region && ((e.end_bin - int'(f.hits[j].bin)) & 8'hFF) == k)
        line = {line, $sformatf(" %0d/%0d", f.hits[j].col, f.hits[j].row)};
      $display("%s", line);
      line = "  transferred:";
      foreach (b.hits[j])
      if (b.hits[j].region == region)
        line = {
          line,
          $sformatf(
              " %0d/%0d%s",
              b.hits[j].col,
              b.hits[j].row,
              b.hits[j].fate == FateCandidate ? "" : "(dropped)"
          )
        };
      $display("%s", line);
    endfunction

    function bit check_window(tb_event e, tb_frame f, string name);
      if (int'(f.head1.end_bin) != e.end_bin || int'(f.head1.window) != e.window) begin
        fail("frame", now, $sformatf(
             "%s window E %0d W %0d, model E %0d W %0d",
             name,
             f.head1.end_bin,
             f.head1.window,
             e.end_bin,
             e.window
             ));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function void count_skipped(tb_event e);
      for (int k = 0; k < e.window; k++) begin
        longint x = e.end_abs - k;
        tb_bin  b;
        if (!bin_table.exists(x)) continue;
        b = bin_table[x];
        foreach (b.hits[j])
        if (b.hits[j].fate != FateMasked) begin
          in_window++;
          missing_skipped++;
        end
      end
    endfunction

    // BUSY
    function void busy(sample_t s);
      bit must_high;
      bit must_low;
      if (!ports_open) return;
      if (bounds_dirty) begin
        queue_low_now();
        derand_bound = 0;
        foreach (pending[i]) begin
          derand_bound += 3;
          if (pending[i].queued == Skipped) continue;
          for (int k = 0; k < pending[i].window; k++)
          if (bin_table.exists(pending[i].end_abs - k))
            derand_bound += bin_table[pending[i].end_abs-k].candidates;
        end
        if (frame != null) derand_bound -= 2 + frame.hits.size();
        bounds_dirty = 1'b0;
      end
      busy_cycles += s.busy;
      must_high = queue_low >= QueueBusy;
      must_low = queue_high < QueueBusy && derand_bound <= DerandBusy;
      busy_high_run = must_high ? busy_high_run + 1 : 0;
      busy_low_run = must_low ? busy_low_run + 1 : 0;
      if (busy_high_run > BusyLag && !s.busy)
        fail("busy", now, $sformatf("busy_o low with %0d events certainly queued", queue_low));
      if (busy_low_run > BusyLag && s.busy)
        fail("busy", now, $sformatf(
             "busy_o high with at most %0d queued and %0d words", queue_high, derand_bound));
    endfunction

    // FAST-OR
    // Counts the column edges per throttle interval. Edges within ThrottleMargin of a boundary may fall
    // in either interval, so the decision is taken after the zone and is open while the zone lasts.
    // A synchronized line rises at most once in two cycles. A count that is not below half the
    // interval and its boundary zones can therefore never be exceeded, and nothing is throttled.
    function bit throttle_reachable();
      return throttle_count < (throttle_interval + 2 * ThrottleMargin + 1) / 2;
    endfunction

    function void throttle_step(bit [NumCols-1:0] edges);
      int position;
      bit in_zone;
      if (!throttle_on) begin
        throttled_sure_now  = '0;
        throttled_maybe_now = '0;
        return;
      end
      edges_since_enable |= edges;
      if (!throttle_reachable()) begin
        throttled_sure_now  = '0;
        throttled_maybe_now = '0;
        return;
      end
      if (!throttle_phase_known) begin
        throttled_sure_now  = '0;
        throttled_maybe_now = edges_since_enable;
        return;
      end
      position = int'((now - throttle_phase) % throttle_interval);
      if (position < 0) position += throttle_interval;
      in_zone = position < ThrottleMargin || position >= throttle_interval - ThrottleMargin;

      // decision at the end of the zone
      if (position == ThrottleMargin) begin
        for (int c = 0; c < NumCols; c++) begin
          if (throttle_counting) begin
            throttled_sure[c]  = over_count(edges_inner[c], 1'b1);
            throttled_maybe[c] = over_count(edges_inner[c] + edges_begin[c] + edges_zone[c], 1'b0);
          end else begin
            throttled_sure[c]  = 1'b0;
            throttled_maybe[c] = edges_since_enable[c];
          end
          edges_begin[c] = edges_zone[c];
          edges_inner[c] = 0;
          edges_zone[c]  = 0;
        end
        throttle_counting = 1'b1;
        retire_count_before();
      end

      for (int c = 0; c < NumCols; c++)
      if (edges[c]) begin
        if (in_zone) edges_zone[c]++;
        else edges_inner[c]++;
      end

      throttled_sure_now  = throttled_sure;
      throttled_maybe_now = throttled_maybe;
      if (!throttle_counting) begin
        throttled_sure_now  = '0;
        throttled_maybe_now = edges_since_enable;
      end else if (in_zone) begin
        for (int c = 0; c < NumCols; c++) begin
          throttled_sure_now[c] = throttled_sure[c] && over_count(edges_inner[c], 1'b1);
          throttled_maybe_now[c] = throttled_maybe[c] ||
              over_count(edges_inner[c] + edges_begin[c] + edges_zone[c], 1'b0);
        end
      end
    endfunction

    // fast_or_o in cycle n is the OR of the open column lines sampled in cycle n - 4, and it stays
    // high in the cycle after every rise. A line high or low for a single sampled cycle may be missed,
    // so it may count either way, and so may a column whose mask or throttle state is open.
    function void fast_or(sample_t s);
      bit [NumCols-1:0] mask_open = '0;
      bit [NumCols-1:0] single;
      bit [NumCols-1:0] line_sure;
      bit [NumCols-1:0] line_maybe;
      bit [NumCols-1:0] sure_in;
      bit [NumCols-1:0] maybe_in;
      bit kept_high;
      bit low;
      bit high;
      for (int d = FastOrDelay + 1; d > 0; d--) or_history[d] = or_history[d-1];
      or_history[0] = s.col_or;
      throttle_step(or_history[0] & ~or_history[1]);

      // columns whose mask write may not have reached the OR yet
      while (mask_change_cycles.size() > 0 &&
             now - mask_change_cycles[0] > ConfigSettle + FastOrDelay) begin
        void'(mask_change_cycles.pop_front());
        void'(mask_changes.pop_front());
      end
      foreach (mask_changes[i]) mask_open |= mask_changes[i];
      sure_in  = ~col_masked & ~mask_open & ~throttled_maybe_now;
      maybe_in = (~col_masked | mask_open) & ~throttled_sure_now;

      single = (or_history[FastOrDelay+1] ^ or_history[FastOrDelay]) &
          (or_history[FastOrDelay-1] ^ or_history[FastOrDelay]);
      line_sure = or_history[FastOrDelay] & ~single;
      line_maybe = or_history[FastOrDelay] | single;
      kept_high = fast_or_last && !fast_or_before;
      low = kept_high || |(line_sure & sure_in);
      high = kept_high || |(line_maybe & maybe_in);

      if (now >= or_checked_from) begin
        if (s.fast_or && !high)
          fail("fast-or", now, "fast_or_o high with no open column line sampled 4 cycles before");
        else if (!s.fast_or && kept_high)
          fail("fast-or", now, "fast_or_o high for a single cycle");
        else if (!s.fast_or && low)
          fail("fast-or", now, "fast_or_o low with an open column line sampled 4 cycles before");
        if (s.fast_or && !fast_or_last) fast_or_rises++;
        if (kept_high && !(|(line_maybe & maybe_in))) fast_or_held++;
        if (or_history[FastOrDelay] != 0 && !high && !s.fast_or) or_excluded_cycles++;
      end
      fast_or_before = fast_or_last;
      fast_or_last = s.fast_or;
    endfunction

    // INTERRUPTS
    // A source the model can only bound carries a window of cycles. While it may or may not have set
    // its bit, irq_o may take either level.
    function void irq_source(irq_source_e source, longint cycle, bit counted = 1'b1);
      longint due = cycle + IrqSetDelay;
      if (!irq_due.exists(due)) irq_due[due] = '0;
      irq_due[due][source] = 1'b1;
      if (counted) irq_exact_sources[source]++;
    endfunction

    function void irq_window(irq_source_e source, longint low, longint high, bit certain);
      irq_window_t window;
      window.source = source;
      window.low = low;
      window.high = high;
      window.certain = certain;
      window.cleared = low;
      irq_windows.push_back(window);
      irq_bounded_sources[source]++;
    endfunction

    // The source of an open window was seen in this cycle or before.
    function void irq_seen_by(irq_source_e source, longint cycle);
      foreach (irq_windows[i]) begin
        if (irq_windows[i].source != source) continue;
        if (cycle < irq_windows[i].low) begin
          fail("irq", now, $sformatf(
               "%s seen by cycle %0d, the model has it from cycle %0d",
               source.name(),
               cycle,
               irq_windows[i].low
               ));
          irq_windows[i].low = cycle;
        end
        if (irq_windows[i].high < 0 || irq_windows[i].high > cycle) irq_windows[i].high = cycle;
        irq_windows[i].certain = 1'b1;
      end
    endfunction

    // The source of an open window was not seen up to this cycle. A window that a clear has cut
    // keeps its bounds, because the source may have come before the clear.
    function void irq_not_seen_by(irq_source_e source, longint cycle);
      irq_window_t kept[$];
      foreach (irq_windows[i]) begin
        irq_window_t window = irq_windows[i];
        if (window.source == source && window.low <= cycle &&
            window.cleared <= window.low + IrqSetDelay) begin
          window.low = cycle + 1;
          if (window.high >= 0 && window.high < window.low) begin
            if (window.certain)
              fail("irq", now, $sformatf(
                   "%s not seen by cycle %0d, the model has it by cycle %0d",
                   source.name(),
                   cycle,
                   window.high
                   ));
            continue;
          end
        end
        kept.push_back(window);
      end
      irq_windows = kept;
    endfunction

    // Reset clears the bits and the enables at once. In the first cycle of a reset irq_o may still
    // show the level of the cycle before.
    function void irq_reset(sample_t s);
      if (now >= 2 && s.irq && !(irq_reset_first && irq_may))
        fail("irq", now, "irq_o high in reset");
      irq_reset_first = 1'b0;
      irq_sure = '0;
      irq_maybe = '0;
      irq_enable = '0;
      irq_enable_written = 1'b0;
      irq_clear = '0;
      irq_due.delete();
      irq_windows.delete();
      irq_must = 1'b0;
      irq_may = 1'b0;
      census_ran = 1'b0;
      busy_last = 1'b0;
      host_setup = -1;
      irq_last = s.irq;
      irq_exact_last = 1'b1;
    endfunction

    function void irq_check(bit irq);
      irq_cycles++;
      if (irq_must != irq_may) irq_open_cycles++;
      if (irq && !irq_may)
        fail("irq", now, $sformatf(
             "irq_o high, but no enabled bit could be set in the cycle before (IRQ_STATUS %02x to %02x, IRQ_ENABLE %02x)",
             irq_sure,
             irq_maybe,
             irq_enable
             ));
      if (!irq && irq_must)
        fail("irq", now, $sformatf(
             "irq_o low, but enabled bits were set in the cycle before (IRQ_STATUS %02x to %02x, IRQ_ENABLE %02x)",
             irq_sure,
             irq_maybe,
             irq_enable
             ));
      if (irq != irq_last) begin
        if (irq) irq_rises++;
        else irq_falls++;
        if (irq_must == irq_may && irq_exact_last) irq_exact_edges++;
      end
      irq_last = irq;
      irq_exact_last = irq_must == irq_may;
    endfunction

    // Writes of IRQ_ENABLE, IRQ_STATUS and the census enable, and the reads that tell the model
    // about sources it cannot time. Every read samples its register in the setup phase.
    function void irq_host(sample_t s, output bit status_read,
                           output bit [IrqBits-1:0] status_value);
      plt_reg_pkg::ctrl_reg_t ctrl = s.pwdata;
      plt_reg_pkg::status_reg_t status = s.prdata;
      plt_reg_pkg::census_log_reg_t entry = s.prdata;
      bit sampled = host_setup == now - 1;
      status_read  = 1'b0;
      status_value = '0;
      if (s.psel && s.penable && s.pready) begin
        if (s.pwrite && s.pstrb[0]) begin
          case (s.paddr)
            plt_reg_pkg::IrqEnableAddr: begin
              irq_enable_next = s.pwdata[IrqBits-1:0];
              irq_enable_written = 1'b1;
            end
            plt_reg_pkg::IrqStatusAddr: irq_clear = s.pwdata[IrqBits-1:0];
            plt_reg_pkg::CtrlAddr:
            if (ctrl.census_enable && !census_ran) begin
              census_ran = 1'b1;
              census_log_from = now + 1 + IrqSetDelay;
              irq_window(IrqCensusOverflow, now + 1, -1, 1'b0);
            end
            default: ;
          endcase
        end else if (!s.pwrite && sampled) begin
          case (s.paddr)
            plt_reg_pkg::IrqStatusAddr: begin
              status_read  = 1'b1;
              status_value = s.prdata[IrqBits-1:0];
            end
            plt_reg_pkg::CensusLogAddr: if (entry.valid) irq_source(IrqCensusLog, now - 1, 1'b0);
            plt_reg_pkg::StatusAddr: begin
              if (status.init_done) irq_seen_by(IrqInitDone, now - 1);
              else irq_not_seen_by(IrqInitDone, now - 1);
              if (status.census_overflow) irq_seen_by(IrqCensusOverflow, now - 1);
              else irq_not_seen_by(IrqCensusOverflow, now - 1);
            end
            default: ;
          endcase
        end
      end
      if (s.psel && !s.penable) host_setup = now;
    endfunction

    function void interrupts(sample_t s);
      bit [IrqBits-1:0] sure_before = irq_sure;
      bit [IrqBits-1:0] maybe_before = irq_maybe;
      bit [IrqBits-1:0] clear_now = irq_clear;
      bit [IrqBits-1:0] arrive_sure;
      bit [IrqBits-1:0] arrive_maybe;
      bit status_read;
      bit [IrqBits-1:0] status_value;
      irq_window_t kept[$];

      irq_check(s.irq);

      // enables and clears of the access phase in the last cycle
      if (irq_enable_written) irq_enable = irq_enable_next;
      irq_enable_written = 1'b0;
      irq_clear = '0;
      irq_host(s, status_read, status_value);

      if (s.busy && !busy_last) irq_source(IrqBusy, now);
      busy_last   = s.busy;

      // bits set in this cycle
      arrive_sure = irq_due.exists(now) ? irq_due[now] : '0;
      irq_due.delete(now);
      arrive_maybe = arrive_sure;
      if (census_ran && now >= census_log_from) arrive_maybe[IrqCensusLog] = 1'b1;
      foreach (irq_windows[i]) begin
        irq_window_t window = irq_windows[i];
        if (clear_now[window.source] && window.low + IrqSetDelay < now) window.cleared = now;
        if (now >= window.low + IrqSetDelay && (window.high < 0 || now <= window.high + IrqSetDelay))
          arrive_maybe[window.source] = 1'b1;
        if (window.high >= 0 && now >= window.high + IrqSetDelay) begin
          if (window.certain && window.low + IrqSetDelay >= window.cleared)
            arrive_sure[window.source] = 1'b1;
        end else begin
          kept.push_back(window);
        end
      end
      irq_windows = kept;
      arrive_maybe |= arrive_sure;
      irq_sure  = (irq_sure & ~clear_now) | arrive_sure;
      irq_maybe = (irq_maybe & ~clear_now) | arrive_maybe;

      // An IRQ_STATUS read shows the bits of its setup phase, the cycle before, and no clear can
      // fall between the two.
      if (status_read) begin
        irq_status_reads++;
        if ((status_value & ~maybe_before) != 0)
          fail("irq", now, $sformatf(
               "IRQ_STATUS reads %02x in cycle %0d, but bits %02x cannot be set then",
               status_value,
               now - 1,
               status_value & ~maybe_before
               ));
        if ((~status_value & sure_before) != 0)
          fail("irq", now, $sformatf(
               "IRQ_STATUS reads %02x in cycle %0d, but bits %02x are set then",
               status_value,
               now - 1,
               ~status_value & sure_before
               ));
        irq_sure |= status_value;
        irq_maybe |= status_value;
        for (int b = 0; b < IrqBits; b++)
        if (!status_value[b]) begin
          irq_sure[b]  = arrive_sure[b];
          irq_maybe[b] = arrive_maybe[b];
          irq_not_seen_by(irq_source_e'(b), now - 1 - IrqSetDelay);
        end
      end

      irq_must = |(irq_sure & irq_enable);
      irq_may  = |(irq_maybe & irq_enable);
    endfunction

    // SETTINGS CHANGED IN FLIGHT
    // A test that places accepts in the free band around a sync or a trigger write sets order_open and
    // judges the order of those accepts itself.
    bit order_open;
    int throttle_count_before = -1;  // the old count while a decision may still use it
    longint throttle_count_cycle;

    // Called in the access cycle of a count write, after the new count was taken.
    function void keep_throttle_count(int count);
      throttle_count_before = count;
      throttle_count_cycle = now;
    endfunction

    // The decision that ends the interval of a count write may use either count. Sure takes the higher,
    // maybe the lower.
    function bit over_count(int edges, bit sure);
      int limit = throttle_count;
      if (throttle_count_before >= 0 &&
          (sure ? throttle_count_before > limit : throttle_count_before < limit))
        limit = throttle_count_before;
      return edges > limit;
    endfunction

    // Called at a decision, ThrottleMargin cycles after its boundary.
    function void retire_count_before();
      if (throttle_count_before >= 0 && throttle_count_cycle < now - 2 * ThrottleMargin)
        throttle_count_before = -1;
    endfunction

    // The phase is found again by the test after an interval write. Until then every column may be
    // throttled, and the first decision after the new phase is open.
    function void change_throttle_interval(int interval);
      throttle_interval = interval;
      throttle_phase_known = 1'b0;
      throttle_counting = 1'b0;
      edges_since_enable = '1;
    endfunction

    // SUMMARY
    function void report(string test);
      real fraction = in_window == 0 ? 1.0 : real'(in_window_present) / real'(in_window);
      $display("SUMMARY %s: %0d cycles, %0d resets, %0d syncs", test, now, resets, syncs);
      $display(
          "  hits transferred %0d: candidate %0d (certain %0d), late %0d, beyond %0d, overflow %0d, masked %0d",
          transfers, fate_count[FateCandidate], must_count, fate_count[FateLate],
          fate_count[FateBeyond], fate_count[FateOverflow], fate_count[FateMasked]);
      $display("  accepts %0d, frames %0d (skipped %0d, window unknown %0d), cut by reset %0d",
               accepts, frames, skipped_frames, unknown_frames, cut_events);
      $display(
          "  window bins %0d: truncated %0d (lost at accept %0d), late %0d; hold candidates peak %0d",
          window_bins, truncated_bins, lost_bins, late_bins, held_peak);
      $display("  link: %0d blocks, %0d pads, %0d hit words; busy %0d cycles", blocks, pads,
               frame_hits, busy_cycles);
      $display(
          "  in-window hits %0d, in frames %0d (%.4f%%), missing in truncated bins %0d, late bins %0d, skipped %0d",
          in_window, in_window_present, 100.0 * fraction, missing_truncated, missing_late,
          missing_skipped);
      $display(
          "  irq: %0d cycles checked, %0d with the level open; irq_o rose %0d and fell %0d times, %0d edges in an exact cycle; %0d IRQ_STATUS reads",
          irq_cycles, irq_open_cycles, irq_rises, irq_falls, irq_exact_edges, irq_status_reads);
      $display("  irq sources: %s", irq_source_summary());
      $display("  fast-OR: %0d rises, %0d kept high in their second cycle with no open line behind",
               fast_or_rises, fast_or_held);
    endfunction

    function string irq_source_summary();
      string line = "";
      for (int b = 0; b < IrqBits; b++) begin
        irq_source_e source = irq_source_e'(b);
        if (irq_exact_sources[b] == 0 && irq_bounded_sources[b] == 0) continue;
        line = {
          line,
          $sformatf(
              " %s %0d exact %0d bounded",
              source.name(),
              irq_exact_sources[b],
              irq_bounded_sources[b]
          )
        };
      end
      return line == "" ? " none" : line;
    endfunction

    function real target_fraction();
      return in_window == 0 ? 0.0 : real'(in_window_present) / real'(in_window);
    endfunction
  endclass

endpackage
