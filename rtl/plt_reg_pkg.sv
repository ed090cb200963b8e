// Host register map: offsets, field layouts and reset values.
package plt_reg_pkg;

  // CONFIGURATION REGISTERS
  localparam logic [11:0] CtrlAddr = 12'h000;
  localparam logic [11:0] TriggerAddr = 12'h004;
  localparam logic [11:0] CoincAddr = 12'h008;
  localparam logic [11:0] ThrottleAddr = 12'h00C;
  localparam logic [11:0] CensusAddr = 12'h010;
  localparam logic [11:0] IrqEnableAddr = 12'h014;
  localparam logic [11:0] ColMaskAddr = 12'h040;
  localparam int unsigned ColMaskCount = 8;

  // STATUS REGISTERS
  localparam logic [11:0] StatusAddr = 12'h080;
  localparam logic [11:0] LevelAddr = 12'h084;
  localparam logic [11:0] EccDoubleAddr = 12'h088;
  localparam logic [11:0] IrqStatusAddr = 12'h08C;
  localparam logic [11:0] ThrottledAddr = 12'h0A0;
  localparam int unsigned ThrottledCount = 8;

  // GOLDEN MASK AND CENSUS LOG
  localparam logic [11:0] MaskSelectAddr = 12'h0C0;
  localparam logic [11:0] MaskDataAddr = 12'h0C4;
  localparam logic [11:0] CensusLogAddr = 12'h0C8;

  // COUNTERS
  localparam logic [11:0] CntHitStoredAddr = 12'h100;
  localparam logic [11:0] CntHitOverflowAddr = 12'h104;
  localparam logic [11:0] CntHitLateAddr = 12'h108;
  localparam logic [11:0] CntHitMaskedAddr = 12'h10C;
  localparam logic [11:0] CntColReloadAddr = 12'h110;
  localparam logic [11:0] CntLatchMismatchAddr = 12'h114;
  localparam logic [11:0] CntEccCorrectedAddr = 12'h118;
  localparam logic [11:0] CntEccUncorrectableAddr = 12'h11C;
  localparam logic [11:0] CntCensusMaskAddr = 12'h120;
  localparam logic [11:0] CntAcceptAddr = 12'h124;
  localparam logic [11:0] CntVetoAddr = 12'h128;
  localparam logic [11:0] CntSkippedAddr = 12'h12C;
  localparam logic [11:0] CntFrameAddr = 12'h130;
  localparam logic [11:0] CntTmrAddr = 12'h134;
  localparam int unsigned NumCounters = 14;
  localparam int unsigned CounterW = 32;

  typedef enum logic [3:0] {
    CntHitStored        = 4'd0,
    CntHitOverflow      = 4'd1,
    CntHitLate          = 4'd2,
    CntHitMasked        = 4'd3,
    CntColReload        = 4'd4,
    CntLatchMismatch    = 4'd5,
    CntEccCorrected     = 4'd6,
    CntEccUncorrectable = 4'd7,
    CntCensusMask       = 4'd8,
    CntAccept           = 4'd9,
    CntVeto             = 4'd10,
    CntSkipped          = 4'd11,
    CntFrame            = 4'd12,
    CntTmr              = 4'd13
  } counter_e;

  // RESET VALUES
  localparam logic [31:0] CtrlReset = 32'hFFFF_0002;
  localparam logic [31:0] TriggerReset = 32'h0032_0432;
  localparam logic [31:0] CoincReset = 32'h0010_0308;
  localparam logic [31:0] ThrottleReset = 32'h00C8_0FA0;
  localparam logic [31:0] CensusReset = 32'h0014_1388;
  localparam logic [31:0] IrqEnableReset = 32'h0000_0000;
  localparam logic [31:0] ColMaskReset = 32'h0000_0000;
  localparam logic [31:0] IrqStatusReset = 32'h0000_0000;
  localparam logic [31:0] MaskSelectReset = 32'h0000_0000;
  localparam logic [31:0] CounterReset = 32'h0000_0000;

  // CLAMP LIMITS
  localparam int unsigned LatencyLow = 25;
  localparam int unsigned LatencyHigh = 100;
  localparam int unsigned WindowLow = 1;
  localparam int unsigned WindowHigh = 8;
  localparam int unsigned LateLimitLow = 25;
  localparam int unsigned LateLimitHigh = 100;
  localparam int unsigned StretchLow = 1;
  localparam int unsigned StretchHigh = 32;
  localparam int unsigned LayersLow = 2;
  localparam int unsigned LayersHigh = 4;
  localparam int unsigned DeadTimeLow = 8;

  // FIELD LAYOUTS
  typedef struct packed {
    logic [15:0] layer_enable;
    logic [11:0] reserved;
    logic throttle_enable;
    logic census_enable;
    logic sweep_enable;
    logic mode;  // 1 = master
  } ctrl_reg_t;

  typedef struct packed {
    logic [8:0] reserved2;
    logic [6:0] late_limit;
    logic [3:0] reserved1;
    logic [3:0] window;
    logic reserved0;
    logic [6:0] latency;
  } trigger_reg_t;

  typedef struct packed {
    logic [5:0] reserved2;
    logic [9:0] dead_time;
    logic [4:0] reserved1;
    logic [2:0] layers;
    logic [1:0] reserved0;
    logic [5:0] stretch;
  } coinc_reg_t;

  typedef struct packed {
    logic [7:0]  reserved;
    logic [7:0]  count;
    logic [15:0] interval;
  } throttle_reg_t;

  typedef struct packed {
    logic [7:0]  reserved;
    logic [7:0]  threshold;
    logic [15:0] dwell;
  } census_reg_t;

  typedef struct packed {
    logic [23:0] reserved;
    logic init_done;
    logic hit_overflow;
    logic tmr;
    logic busy;
    logic skipped;
    logic census_overflow;
    logic census_log;
    logic ecc_double;
  } irq_reg_t;

  typedef struct packed {
    logic [7:0] reserved1;
    logic [7:0] census_drops;
    logic [7:0] census_col;
    logic [4:0] reserved0;
    logic census_overflow;
    logic init_done;
    logic busy;
  } status_reg_t;

  typedef struct packed {
    logic [10:0] reserved1;
    logic [4:0]  queue_entries;
    logic [3:0]  reserved0;
    logic [11:0] derand_words;
  } level_reg_t;

  typedef struct packed {
    logic [20:0] reserved;
    logic [2:0]  region;
    logic [7:0]  word;
  } ecc_double_reg_t;

  typedef struct packed {
    logic [20:0] reserved;
    logic [2:0]  region;
    logic [7:0]  word;
  } mask_select_reg_t;

  typedef struct packed {
    logic [14:0] reserved;
    logic valid;
    logic [7:0] col;
    logic [7:0] row;
  } census_log_reg_t;

  // HOST ACCESS STATE
  typedef enum logic [1:0] {
    ApbIdle    = 2'd0,
    ApbMask    = 2'd1,
    ApbRespond = 2'd2
  } apb_state_e;

endpackage
