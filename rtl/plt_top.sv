// Pallet-ROC digital periphery, top level.
`include "plt_assert.svh"

module plt_top
  import plt_pkg::*;
  import plt_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // REGION PORTS
    input  logic      [NumRegions-1:0] hit_valid_i,
    output logic      [NumRegions-1:0] hit_ready_o,
    input  port_hit_t [NumRegions-1:0] hit_i,
    output logic      [      BinW-1:0] bin_gray_o,

    // COLUMN FAST-OR
    input logic [NumCols-1:0] col_or_i,

    // CONFIGURATION CHAINS
    output logic [NumRegions-1:0][  ColW-1:0] cfg_col_o,
    output logic [NumRegions-1:0]             cfg_capture_o,
    output logic [NumRegions-1:0]             cfg_shift_o,
    output logic [NumRegions-1:0]             cfg_update_o,
    output logic [NumRegions-1:0][ChainW-1:0] cfg_data_o,
    input  logic [NumRegions-1:0][ChainW-1:0] cfg_data_i,

    // TOWER
    output logic                 fast_or_o,
    input  logic [NumLayers-1:0] layer_or_i,
    input  logic                 accept_i,
    output logic                 accept_o,
    output logic                 busy_o,
    input  logic                 ext_busy_i,
    input  logic                 sync_i,
    input  logic [          7:0] chip_id_i,

    // LINK
    output logic [WordW-1:0] link_data_o,
    output logic             link_valid_o,
    input  logic             link_ready_i,

    // HOST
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
    output logic                irq_o
);

  logic rst_n;
  cfg_t cfg;
  timebase_t tb;
  timebase_t tb_next;
  logic init_done;

  mask_lookup_t [NumRegions-1:0] lookup;
  logic [NumRegions-1:0][MaskDataW-1:0] lookup_word;
  col_request_t [NumRegions-1:0] leak_reload;
  census_tap_t [NumRegions-1:0] tap;
  buf_append_t [NumRegions-1:0] append;
  append_status_t [NumRegions-1:0] append_status;
  logic [NumRegions-1:0] hit_masked;

  logic [NumRegions-1:0] hold_need;
  logic [NumRegions-1:0] expire_late;
  logic [NumRegions-1:0] walk_req_valid;
  walk_request_t [NumRegions-1:0] walk_req;
  logic [NumRegions-1:0] walk_req_ready;
  logic [NumRegions-1:0] walk_valid;
  walk_beat_t [NumRegions-1:0] walk_beat;
  logic [NumRegions-1:0] walk_ready;

  accept_t accept;
  logic queue_high;
  logic accept_room;
  logic [QueueLevelW-1:0] queue_level;
  logic [NumSlots-1:0] coverage;
  logic body_valid;
  body_word_t body;
  logic body_ready;
  logic seal_valid;
  logic [WordW-1:0] seal_data;
  logic seal_ready;
  logic derand_high;
  logic [DerandLevelW-1:0] derand_level;
  logic skipped;
  logic frame_done;

  logic [NumCols-1:0] throttled;
  logic veto;
  logic accept_vetoed;

  mask_host_req_t mask_req;
  logic mask_ack;
  logic [MaskDataW-1:0] mask_rdata;
  census_log_t census_log;
  logic census_log_pop;
  logic [GlobalColW-1:0] census_col;
  logic census_log_overflow;
  logic [CensusDropW-1:0] census_drops;
  logic ecc_double;
  logic [RegionW+MaskAddrW-1:0] ecc_double_addr;
  logic [NumRegions-1:0] col_reload;
  logic [NumRegions-1:0] latch_mismatch;
  logic [NumRegions-1:0] ecc_corrected;
  logic [NumRegions-1:0] ecc_uncorrectable;
  logic census_mask;

  count_event_t events;
  status_t status;

  // Assertion terms
  logic strobe_refused;
  logic error_expected;
  logic levels_busy;

  // RESET
  plt_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // TIME BASE
  plt_timebase u_timebase (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .sync_i      (sync_i),
      .init_done_i (init_done),
      .late_limit_i(cfg.late_limit),
      .tb_o        (tb),
      .tb_next_o   (tb_next),
      .bin_gray_o  (bin_gray_o)
  );

  // HIT PATH PER REGION
  for (genvar r = 0; r < NumRegions; r++) begin : g_region
    plt_cap u_cap (
        .clk_i        (clk_i),
        .rst_ni       (rst_n),
        .tb_i         (tb),
        .init_done_i  (init_done),
        .hit_valid_i  (hit_valid_i[r]),
        .hit_ready_o  (hit_ready_o[r]),
        .hit_i        (hit_i[r]),
        .lookup_o     (lookup[r]),
        .lookup_word_i(lookup_word[r]),
        .reload_o     (leak_reload[r]),
        .append_o     (append[r]),
        .tap_o        (tap[r]),
        .masked_o     (hit_masked[r])
    );

    plt_buf u_buf (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .tb_next_i       (tb_next),
        .late_limit_i    (cfg.late_limit),
        .append_i        (append[r]),
        .status_o        (append_status[r]),
        .hold_need_i     (hold_need[r]),
        .expire_late_o   (expire_late[r]),
        .walk_req_valid_i(walk_req_valid[r]),
        .walk_req_i      (walk_req[r]),
        .walk_req_ready_o(walk_req_ready[r]),
        .walk_valid_o    (walk_valid[r]),
        .walk_beat_o     (walk_beat[r]),
        .walk_ready_i    (walk_ready[r])
    );

    assign events.hit_stored[r] = append_status[r].valid
        && (append_status[r].result == AppendStored);
    assign events.hit_overflow[r] = append_status[r].valid
        && (append_status[r].result == AppendOverflow);
    assign events.hit_late[r] = append_status[r].valid
        && ((append_status[r].result == AppendLate) || (append_status[r].result == AppendBeyond));
  end

  // TRIGGER
  plt_trig u_trig (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .tb_i           (tb),
      .cfg_i          (cfg),
      .col_or_i       (col_or_i),
      .fast_or_o      (fast_or_o),
      .layer_or_i     (layer_or_i),
      .accept_i       (accept_i),
      .accept_o       (accept_o),
      .ext_busy_i     (ext_busy_i),
      .derand_high_i  (derand_high),
      .queue_high_i   (queue_high),
      .accept_room_i  (accept_room),
      .busy_o         (busy_o),
      .accept_int_o   (accept),
      .throttled_o    (throttled),
      .veto_o         (veto),
      .accept_vetoed_o(accept_vetoed)
  );

  // MATCH
  plt_match u_match (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .tb_next_i       (tb_next),
      .cfg_i           (cfg),
      .chip_id_i       (chip_id_i),
      .accept_i        (accept),
      .accept_vetoed_i (accept_vetoed),
      .queue_high_o    (queue_high),
      .queue_level_o   (queue_level),
      .accept_room_o   (accept_room),
      .hold_need_o     (hold_need),
      .expire_late_i   (expire_late),
      .walk_req_valid_o(walk_req_valid),
      .walk_req_o      (walk_req),
      .walk_req_ready_i(walk_req_ready),
      .walk_valid_i    (walk_valid),
      .walk_beat_i     (walk_beat),
      .walk_ready_o    (walk_ready),
      .body_valid_o    (body_valid),
      .body_o          (body),
      .body_ready_i    (body_ready),
      .seal_valid_o    (seal_valid),
      .seal_data_o     (seal_data),
      .seal_ready_i    (seal_ready),
      .coverage_o      (coverage),
      .skipped_o       (skipped),
      .frame_o         (frame_done)
  );

  // FRAME AND LINK
  plt_frame u_frame (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .tb_i          (tb),
      .body_valid_i  (body_valid),
      .body_i        (body),
      .body_ready_o  (body_ready),
      .seal_valid_i  (seal_valid),
      .seal_data_i   (seal_data),
      .seal_ready_o  (seal_ready),
      .derand_high_o (derand_high),
      .derand_level_o(derand_level),
      .link_data_o   (link_data_o),
      .link_valid_o  (link_valid_o),
      .link_ready_i  (link_ready_i)
  );

  // GOLDEN MASK
  plt_mask u_mask (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .tb_i                 (tb),
      .cfg_i                (cfg),
      .lookup_i             (lookup),
      .lookup_word_o        (lookup_word),
      .reload_i             (leak_reload),
      .tap_i                (tap),
      .coverage_i           (coverage),
      .init_done_o          (init_done),
      .cfg_col_o            (cfg_col_o),
      .cfg_capture_o        (cfg_capture_o),
      .cfg_shift_o          (cfg_shift_o),
      .cfg_update_o         (cfg_update_o),
      .cfg_data_o           (cfg_data_o),
      .cfg_data_i           (cfg_data_i),
      .host_req_i           (mask_req),
      .host_ack_o           (mask_ack),
      .host_rdata_o         (mask_rdata),
      .census_log_o         (census_log),
      .census_log_pop_i     (census_log_pop),
      .census_col_o         (census_col),
      .census_log_overflow_o(census_log_overflow),
      .census_drops_o       (census_drops),
      .ecc_double_o         (ecc_double),
      .ecc_double_addr_o    (ecc_double_addr),
      .col_reload_o         (col_reload),
      .latch_mismatch_o     (latch_mismatch),
      .ecc_corrected_o      (ecc_corrected),
      .ecc_uncorrectable_o  (ecc_uncorrectable),
      .census_mask_o        (census_mask)
  );

  // CONTROL
  assign events.hit_masked = hit_masked;
  assign events.col_reload = col_reload;
  assign events.latch_mismatch = latch_mismatch;
  assign events.ecc_corrected = ecc_corrected;
  assign events.ecc_uncorrectable = ecc_uncorrectable;
  assign events.census_mask = census_mask;
  assign events.accept = accept.valid;
  assign events.veto = veto;
  assign events.skipped = skipped;
  assign events.frame = frame_done;

  assign status.busy = busy_o;
  assign status.queue_level = queue_level;
  assign status.derand_level = derand_level;
  assign status.throttled = throttled;
  assign status.init_done = init_done;
  assign status.census_col = census_col;
  assign status.census_log_overflow = census_log_overflow;
  assign status.census_drops = census_drops;
  assign status.ecc_double = ecc_double;
  assign status.ecc_double_addr = ecc_double_addr;

  plt_ctl u_ctl (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .paddr_i         (paddr_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .cfg_o           (cfg),
      .events_i        (events),
      .status_i        (status),
      .mask_req_o      (mask_req),
      .mask_ack_i      (mask_ack),
      .mask_rdata_i    (mask_rdata),
      .census_log_i    (census_log),
      .census_log_pop_o(census_log_pop),
      .irq_o           (irq_o)
  );

  // ASSERTIONS
  // Port rules of the interface and register specifications. The chip is in reset until the
  // synchronizer releases rst_n, so the rules are checked against that reset.
  function automatic logic in_map(logic [ApbAddrW-1:0] addr);
    logic in_block;
    in_block = (addr <= IrqEnableAddr)
        || ((addr >= ColMaskAddr) && (addr < ColMaskAddr + ApbAddrW'(4 * ColMaskCount)))
        || ((addr >= StatusAddr) && (addr <= IrqStatusAddr))
        || ((addr >= ThrottledAddr) && (addr < ThrottledAddr + ApbAddrW'(4 * ThrottledCount)))
        || ((addr >= MaskSelectAddr) && (addr <= CensusLogAddr))
        || ((addr >= CntHitStoredAddr) && (addr <= CntTmrAddr));
    return in_block && (addr[1:0] == 2'b00);
  endfunction

  function automatic logic read_only(logic [ApbAddrW-1:0] addr);
    return (addr inside {StatusAddr, LevelAddr, EccDoubleAddr, CensusLogAddr})
        || ((addr >= ThrottledAddr) && (addr < ThrottledAddr + ApbAddrW'(4 * ThrottledCount)));
  endfunction

  assign strobe_refused = (paddr_i == MaskDataAddr) && (pstrb_i != 4'b1111);
  assign error_expected = !in_map(paddr_i) || (pwrite_i && (read_only(paddr_i) || strobe_refused));

  assign levels_busy = (derand_level > DerandLevelW'(DerandBusyLevel))
      || (queue_level >= QueueLevelW'(QueueBusyLevel));

  // Reset
  `PLT_ASSERT(ports_closed_in_reset, !rst_n |-> (hit_ready_o == '0) && !pready_o && !link_valid_o,
              clk_i, 1'b1)
  `PLT_ASSERT(chain_strobes_low_in_reset,
              !rst_n |-> (cfg_capture_o == '0) && (cfg_shift_o == '0) && (cfg_update_o == '0),
              clk_i, 1'b1)
  `PLT_ASSERT(chain_data_low_in_reset, !rst_n |-> (cfg_col_o == '0) && (cfg_data_o == '0), clk_i,
              1'b1)
  `PLT_ASSERT(regions_closed_until_mask, !init_done |-> hit_ready_o == '0, clk_i, rst_n)

  // Link
  `PLT_ASSERT(link_held, link_valid_o && !link_ready_i |=> link_valid_o, clk_i, rst_n)
  `PLT_ASSERT(link_data_held, link_valid_o && !link_ready_i |=> $stable(link_data_o), clk_i, rst_n)
  `PLT_ASSERT(link_rises_at_slot, $rose(link_valid_o) |-> tb.word_tick, clk_i, rst_n)
  `PLT_ASSERT(link_low_after_transfer,
              link_valid_o && link_ready_i |=> !link_valid_o || tb.word_tick, clk_i, rst_n)
  `PLT_ASSERT(link_one_word_per_slot, $rose(link_valid_o) |=> !$rose(link_valid_o)
                                      [* WordCycles - 1], clk_i, rst_n)

  // Tower
  `PLT_ASSERT(accept_pulse, $rose(accept_o) |-> accept_o [* AcceptPulseCycles] ##1 !accept_o,
              clk_i, rst_n)
  `PLT_ASSERT(busy_from_levels, busy_o == $past(levels_busy), clk_i, rst_n)

  // Host
  `PLT_ASSERT(pready_in_access, pready_o |-> psel_i && penable_i, clk_i, rst_n)
  `PLT_ASSERT(pslverr_with_pready, pslverr_o |-> pready_o, clk_i, rst_n)
  `PLT_ASSERT(register_without_wait,
              psel_i && !penable_i && (paddr_i != MaskDataAddr) |=> pready_o, clk_i, rst_n)
  `PLT_ASSERT(error_cases, pready_o |-> pslverr_o == error_expected, clk_i, rst_n)
  `PLT_ASSERT(unmapped_reads_zero, pready_o && !pwrite_i && !in_map(paddr_i) |-> prdata_o == '0,
              clk_i, rst_n)
  `PLT_ASSERT(error_write_keeps_config, pready_o && pwrite_i && pslverr_o |=> $stable(cfg), clk_i,
              rst_n)
  `PLT_ASSERT(empty_strobe_keeps_config, pready_o && pwrite_i && (pstrb_i == '0) |=> $stable(cfg),
              clk_i, rst_n)

  // Known outputs
  `PLT_ASSERT_KNOWN(busy_known, busy_o, clk_i, rst_n)
  `PLT_ASSERT_KNOWN(accept_known, accept_o, clk_i, rst_n)
  `PLT_ASSERT_KNOWN(fast_or_known, fast_or_o, clk_i, rst_n)
  `PLT_ASSERT_KNOWN(hit_ready_known, hit_ready_o, clk_i, rst_n)
  `PLT_ASSERT_KNOWN(link_valid_known, link_valid_o, clk_i, rst_n)
  `PLT_ASSERT_KNOWN(link_data_known, link_valid_o ? link_data_o : '0, clk_i, rst_n)
  `PLT_ASSERT_KNOWN(pready_known, pready_o, clk_i, rst_n)
  `PLT_ASSERT_KNOWN(response_known, pready_o ? {pslverr_o, prdata_o} : '0, clk_i, rst_n)
  `PLT_ASSERT_KNOWN(irq_known, irq_o, clk_i, rst_n)

endmodule
