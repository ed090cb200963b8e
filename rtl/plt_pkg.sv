// Shared sizes, types and enums of the Pallet-ROC periphery.
package plt_pkg;

  // MATRIX
  localparam int unsigned NumRegions = 8;
  localparam int unsigned RegionCols = 32;
  localparam int unsigned NumCols = 256;
  localparam int unsigned NumRows = 256;
  localparam int unsigned ColW = 5;  // column inside a region
  localparam int unsigned RegionW = 3;
  localparam int unsigned GlobalColW = 8;
  localparam int unsigned RowW = 8;
  localparam int unsigned TotW = 6;

  // TIME BASE
  localparam int unsigned BinW = 8;
  localparam int unsigned BinCycles = 8;
  localparam int unsigned WordCycles = 40;
  localparam int unsigned Horizon = 128;
  localparam int unsigned SinceW = 8;  // bins since sync, saturating at 255

  // HIT BUFFER
  localparam int unsigned NumSlots = 128;
  localparam int unsigned SlotW = 7;
  localparam int unsigned BufDepth = 256;
  localparam int unsigned BufPtrW = 8;
  localparam int unsigned BufCountW = 9;
  localparam int unsigned HoldDepth = 8;
  localparam int unsigned HoldAgeLimit = 384;  // a held bin is freed when its age reaches this

  // CAPTURE
  localparam int unsigned CapLatency = 4;  // port transfer to list write, cycles

  // TRIGGER
  localparam int unsigned NumLayers = 16;
  localparam int unsigned LatencyW = 7;
  localparam int unsigned LatencyMin = 25;
  localparam int unsigned LatencyMax = 100;
  localparam int unsigned WindowW = 4;
  localparam int unsigned WindowMax = 8;
  localparam int unsigned LateLimitW = 7;
  localparam int unsigned StretchW = 6;
  localparam int unsigned DeadTimeW = 10;
  localparam int unsigned DeadTimeMin = 8;
  localparam int unsigned AcceptPulseCycles = 4;

  // EVENTS AND QUEUE
  localparam int unsigned EventW = 16;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned QueueLevelW = 5;
  localparam int unsigned QueueBusyLevel = 12;
  localparam int unsigned SkipDepth = 16;
  localparam int unsigned HitCountW = 12;

  // DERANDOMIZER AND LINK
  localparam int unsigned DerandDepth = 2048;
  localparam int unsigned DerandAddrW = 11;
  localparam int unsigned DerandLevelW = 12;
  localparam int unsigned DerandBusyLevel = 1536;
  localparam int unsigned WordW = 32;
  localparam int unsigned BlockDataWords = 59;
  localparam int unsigned BlockParityWords = 4;
  localparam int unsigned RsParityBytes = 16;
  localparam logic [WordW-1:0] LinkMarker = 32'h5A5A_A5A5;
  localparam logic [WordW-1:0] PadWord = 32'h0000_0000;
  localparam logic [8:0] GfPoly = 9'h11D;  // x^8+x^4+x^3+x^2+1

  // GOLDEN MASK
  localparam int unsigned MaskAddrW = 8;  // {column, row[7:5]}
  localparam int unsigned MaskDataW = 32;
  localparam int unsigned MaskCheckW = 7;
  localparam int unsigned MaskCodeW = MaskDataW + MaskCheckW;
  localparam int unsigned MaskLookupLatency = 2;
  localparam int unsigned ChainW = 8;
  localparam int unsigned CensusDropW = 8;  // census hits dropped unchecked, saturating

  // HOST
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  // REGION PORT
  typedef struct packed {
    logic [ColW-1:0] col;
    logic [RowW-1:0] row;
    logic [BinW-1:0] bin_gray;
    logic [TotW-1:0] tot;
  } port_hit_t;

  // TIME BASE
  typedef struct packed {
    logic tick;  // first cycle of a bin
    logic word_tick;
    logic sync;  // first cycle after a sync, bin is 0 and tick is low
    logic [BinW-1:0] bin;
    logic live_any;  // false during the quarantine after sync or port opening
    logic [BinW-1:0] live_max;  // oldest live age, 0 to 127
  } timebase_t;

  // CAPTURE TO BUFFER
  typedef struct packed {
    logic [ColW-1:0] col;
    logic [RowW-1:0] row;
    logic [TotW-1:0] tot;
  } buf_hit_t;

  typedef struct packed {
    logic valid;
    logic [BinW-1:0] bin;
    buf_hit_t hit;
  } buf_append_t;

  typedef enum logic [1:0] {
    AppendStored   = 2'd0,
    AppendLate     = 2'd1,
    AppendBeyond   = 2'd2,
    AppendOverflow = 2'd3
  } append_result_e;

  typedef struct packed {
    logic valid;
    append_result_e result;
  } append_status_t;

  // CAPTURE TO MASK
  typedef struct packed {
    logic valid;
    logic [MaskAddrW-1:0] addr;
  } mask_lookup_t;

  typedef struct packed {
    logic valid;
    logic [ColW-1:0] col;
  } col_request_t;

  typedef struct packed {
    logic valid;
    logic [ColW-1:0] col;
    logic [RowW-1:0] row;
    logic [BinW-1:0] bin;
  } census_tap_t;

  // BUFFER WALKER
  // The window of an event allocated one cycle earlier. Its bins are younger than the horizon,
  // so it is meant for requests and delivery tags of live bins.
  typedef struct packed {
    logic valid;
    logic [BinW-1:0] end_bin;
    logic [WindowW-1:0] window;
  } bin_claim_t;

  typedef struct packed {
    logic [BinW-1:0] bin;
    logic held;  // the bin has left the horizon, read it from the hold table
    logic last;  // no later event reads this bin, free a held bin after the read
    bin_claim_t claim;  // sideband, valid with or without a request
  } walk_request_t;

  // A held bin one label wrap older carries the label of a claimed bin, so the caller says
  // whether the bin is held. Any age test from the horizon to 256 bins will do for that flag,
  // because a claimed bin is never more than 108 bins old.
  function automatic logic bin_claimed(bin_claim_t claim, logic [BinW-1:0] bin, logic held);
    logic [BinW-1:0] distance;
    distance = claim.end_bin - bin;
    return claim.valid && !held && (distance < BinW'(claim.window));
  endfunction

  typedef enum logic [1:0] {
    WalkComplete  = 2'd0,
    WalkTruncated = 2'd1,
    WalkExpired   = 2'd2
  } walk_status_e;

  typedef struct packed {
    logic eos;  // status beat that ends a stream
    walk_status_e status;
    buf_hit_t hit;
  } walk_beat_t;

  // TRIGGER TO MATCH
  typedef struct packed {
    logic valid;
    logic [BinW-1:0] bin;  // accept bin
    logic [LatencyW-1:0] latency;  // L that goes with this accept
    logic [WindowW-1:0] window;  // W, already limited to 1..WindowMax
    logic [LateLimitW-1:0] late_limit;
  } accept_t;

  // An accept as the trigger queue registers it, numbered and judged against the live bins
  typedef struct packed {
    logic valid;
    logic [EventW-1:0] event_num;
    logic [BinW-1:0] end_bin;
    logic [WindowW-1:0] window;
    logic [LateLimitW-1:0] late_limit;
    logic [BinW-1:0] age;  // of E
    logic [WindowMax-1:0] lost;  // window bins not live
    logic [WindowMax-1:0] covered;  // window bins within the horizon
  } queued_accept_t;

  // Window of a queue entry, fixed at its accept
  typedef struct packed {
    logic [BinW-1:0] end_bin;
    logic [WindowW-1:0] window;
    logic [LateLimitW-1:0] late_limit;
  } entry_window_t;

  // MATCH TO FRAME
  typedef struct packed {
    logic reserve;  // hold a trailer slot, data is ignored
    logic [WordW-1:0] data;
  } body_word_t;

  // FRAME WORDS
  typedef enum logic [1:0] {
    WordPad     = 2'b00,
    WordHeader  = 2'b01,
    WordHit     = 2'b10,
    WordTrailer = 2'b11
  } word_type_e;

  typedef struct packed {
    word_type_e kind;
    logic second;
    logic [7:0] chip_id;
    logic [EventW-1:0] event_num;
    logic [4:0] zero;
  } header0_t;

  typedef struct packed {
    word_type_e kind;
    logic second;
    logic [BinW-1:0] end_bin;
    logic [WindowW-1:0] window;
    logic [16:0] zero;
  } header1_t;

  typedef struct packed {
    word_type_e kind;
    logic [GlobalColW-1:0] col;
    logic [RowW-1:0] row;
    logic [BinW-1:0] bin;
    logic [TotW-1:0] tot;
  } hit_word_t;

  typedef struct packed {
    word_type_e kind;
    logic [HitCountW-1:0] hit_count;
    logic [WindowMax-1:0] truncated;  // bit k is bin E-k
    logic [WindowMax-1:0] late;
    logic skipped;
    logic window_unknown;
  } trailer_t;

  // CONFIGURATION
  typedef enum logic {
    ModeSlave  = 1'b0,
    ModeMaster = 1'b1
  } trig_mode_e;

  typedef struct packed {
    trig_mode_e mode;
    logic [LatencyW-1:0] latency;
    logic [WindowW-1:0] window;
    logic [LateLimitW-1:0] late_limit;
    logic [StretchW-1:0] stretch;
    logic [2:0] coinc_layers;
    logic [NumLayers-1:0] layer_enable;
    logic [DeadTimeW-1:0] dead_time;
    logic [NumCols-1:0] col_mask;  // 1 removes the column from the fast-OR
    logic throttle_enable;
    logic [15:0] throttle_interval;  // cycles
    logic [7:0] throttle_count;
    logic sweep_enable;
    logic census_enable;
    logic [15:0] census_dwell;  // bins
    logic [7:0] census_threshold;
    logic [7:0] irq_enable;
  } cfg_t;

  localparam cfg_t CfgReset = '{
      mode: ModeSlave,
      latency: 7'd50,
      window: 4'd4,
      late_limit: 7'd50,
      stretch: 6'd8,
      coinc_layers: 3'd3,
      layer_enable: 16'hFFFF,
      dead_time: 10'd16,
      col_mask: '0,
      throttle_enable: 1'b0,
      throttle_interval: 16'd4000,
      throttle_count: 8'd200,
      sweep_enable: 1'b1,
      census_enable: 1'b0,
      census_dwell: 16'd5000,
      census_threshold: 8'd20,
      irq_enable: 8'h00
  };

  // COUNTER EVENTS
  typedef struct packed {
    logic [NumRegions-1:0] hit_stored;
    logic [NumRegions-1:0] hit_overflow;
    logic [NumRegions-1:0] hit_late;
    logic [NumRegions-1:0] hit_masked;
    logic [NumRegions-1:0] col_reload;
    logic [NumRegions-1:0] latch_mismatch;
    logic [NumRegions-1:0] ecc_corrected;
    logic [NumRegions-1:0] ecc_uncorrectable;
    logic census_mask;
    logic accept;
    logic veto;
    logic skipped;
    logic frame;
  } count_event_t;

  // HOST ACCESS TO THE GOLDEN MASK
  typedef struct packed {
    logic valid;
    logic write;
    logic [RegionW-1:0] region;
    logic [MaskAddrW-1:0] addr;
    logic [MaskDataW-1:0] wdata;
  } mask_host_req_t;

  typedef struct packed {
    logic valid;
    logic [GlobalColW-1:0] col;
    logic [RowW-1:0] row;
  } census_log_t;

  // STATUS
  typedef struct packed {
    logic busy;
    logic [QueueLevelW-1:0] queue_level;
    logic [DerandLevelW-1:0] derand_level;
    logic [NumCols-1:0] throttled;
    logic init_done;
    logic [GlobalColW-1:0] census_col;
    logic census_log_overflow;
    logic [CensusDropW-1:0] census_drops;
    logic ecc_double;  // pulse, with its address
    logic [RegionW+MaskAddrW-1:0] ecc_double_addr;
  } status_t;

  // GRAY CODE
  function automatic logic [BinW-1:0] gray_encode(logic [BinW-1:0] value);
    return value ^ (value >> 1);
  endfunction

  function automatic logic [BinW-1:0] gray_decode(logic [BinW-1:0] code);
    logic [BinW-1:0] value;
    value[BinW-1] = code[BinW-1];
    for (int i = BinW - 2; i >= 0; i--) begin
      value[i] = value[i+1] ^ code[i];
    end
    return value;
  endfunction

endpackage
