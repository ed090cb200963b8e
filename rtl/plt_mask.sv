// Golden mask manager with ECC banks, latch sweeps, noise census and host port.
`include "plt_assert.svh"

module plt_mask
  import plt_pkg::*;
#(
    parameter int unsigned CensusColumns = NumCols  // columns the census visits
) (
    input logic      clk_i,
    input logic      rst_ni,
    input timebase_t tb_i,
    input cfg_t      cfg_i,

    // CAPTURE
    input  mask_lookup_t [NumRegions-1:0]                lookup_i,
    output logic         [NumRegions-1:0][MaskDataW-1:0] lookup_word_o,
    input  col_request_t [NumRegions-1:0]                reload_i,
    input  census_tap_t  [NumRegions-1:0]                tap_i,
    input  logic         [  NumSlots-1:0]                coverage_i,
    output logic                                         init_done_o,

    // CONFIGURATION CHAINS
    output logic [NumRegions-1:0][  ColW-1:0] cfg_col_o,
    output logic [NumRegions-1:0]             cfg_capture_o,
    output logic [NumRegions-1:0]             cfg_shift_o,
    output logic [NumRegions-1:0]             cfg_update_o,
    output logic [NumRegions-1:0][ChainW-1:0] cfg_data_o,
    input  logic [NumRegions-1:0][ChainW-1:0] cfg_data_i,

    // HOST
    input  mask_host_req_t                         host_req_i,
    output logic                                   host_ack_o,
    output logic           [        MaskDataW-1:0] host_rdata_o,
    output census_log_t                            census_log_o,
    input  logic                                   census_log_pop_i,
    output logic           [       GlobalColW-1:0] census_col_o,
    output logic                                   census_log_overflow_o,
    output logic           [      CensusDropW-1:0] census_drops_o,
    output logic                                   ecc_double_o,
    output logic           [RegionW+MaskAddrW-1:0] ecc_double_addr_o,

    // EVENTS
    output logic [NumRegions-1:0] col_reload_o,
    output logic [NumRegions-1:0] latch_mismatch_o,
    output logic [NumRegions-1:0] ecc_corrected_o,
    output logic [NumRegions-1:0] ecc_uncorrectable_o,
    output logic                  census_mask_o
);

  typedef enum logic [1:0] {
    HostIdle = 2'd0,
    HostWait = 2'd1,
    HostAck  = 2'd2
  } host_state_e;

  // BANK PORTS
  logic [NumRegions-1:0] bank_init_done;
  logic [NumRegions-1:0] sweep_valid;
  logic [NumRegions-1:0][MaskAddrW-1:0] sweep_addr;
  logic [NumRegions-1:0] sweep_ready;
  logic [NumRegions-1:0] sweep_done;
  logic [NumRegions-1:0] census_valid;
  logic [NumRegions-1:0] census_ready;
  logic [NumRegions-1:0] census_done;
  logic [NumRegions-1:0] host_valid;
  logic [NumRegions-1:0] host_ready;
  logic [NumRegions-1:0] host_done;
  logic [NumRegions-1:0][MaskDataW-1:0] done_word;
  logic [NumRegions-1:0] double_valid;
  logic [NumRegions-1:0][MaskAddrW-1:0] double_addr;
  logic [NumRegions-1:0] double_taken;

  // RELOADS
  col_request_t [NumRegions-1:0] census_reload;
  col_request_t [NumRegions-1:0] host_reload;

  // CENSUS
  logic census_write_valid;
  logic [RegionW-1:0] census_write_region;
  logic [MaskAddrW-1:0] census_write_addr;
  logic [MaskDataW-1:0] census_write_set;

  // HOST
  host_state_e host_q;
  logic [MaskDataW-1:0] host_rdata_q;

  // DOUBLE ERROR REPORT
  logic [RegionW-1:0] double_region;
  logic ecc_double_q;
  logic [RegionW+MaskAddrW-1:0] ecc_double_addr_q;
  logic init_done_q;

  // REGIONS
  for (genvar r = 0; r < NumRegions; r++) begin : g_region
    localparam logic [RegionW-1:0] Region = r[RegionW-1:0];

    assign census_valid[r] = census_write_valid && (census_write_region == Region);
    assign host_valid[r] = (host_q == HostIdle) && host_req_i.valid
        && (host_req_i.region == Region);

    assign census_reload[r] = '{valid: census_done[r], col: census_write_addr[MaskAddrW-1-:ColW]};
    assign host_reload[r] = '{
            valid: host_done[r] && host_req_i.write,
            col: host_req_i.addr[MaskAddrW-1-:ColW]
        };

    plt_mask_bank u_bank (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .lookup_i       (lookup_i[r]),
        .lookup_word_o  (lookup_word_o[r]),
        .sweep_valid_i  (sweep_valid[r]),
        .sweep_addr_i   (sweep_addr[r]),
        .sweep_ready_o  (sweep_ready[r]),
        .sweep_done_o   (sweep_done[r]),
        .census_valid_i (census_valid[r]),
        .census_addr_i  (census_write_addr),
        .census_set_i   (census_write_set),
        .census_ready_o (census_ready[r]),
        .census_done_o  (census_done[r]),
        .host_valid_i   (host_valid[r]),
        .host_write_i   (host_req_i.write),
        .host_addr_i    (host_req_i.addr),
        .host_wdata_i   (host_req_i.wdata),
        .host_ready_o   (host_ready[r]),
        .host_done_o    (host_done[r]),
        .done_word_o    (done_word[r]),
        .init_done_o    (bank_init_done[r]),
        .corrected_o    (ecc_corrected_o[r]),
        .uncorrectable_o(ecc_uncorrectable_o[r]),
        .double_valid_o (double_valid[r]),
        .double_addr_o  (double_addr[r]),
        .double_taken_i (double_taken[r])
    );

    plt_mask_sweep u_sweep (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .init_done_i     (init_done_q),
        .sweep_enable_i  (cfg_i.sweep_enable),
        .leak_i          (reload_i[r]),
        .census_i        (census_reload[r]),
        .host_i          (host_reload[r]),
        .read_valid_o    (sweep_valid[r]),
        .read_addr_o     (sweep_addr[r]),
        .read_ready_i    (sweep_ready[r]),
        .read_done_i     (sweep_done[r]),
        .read_word_i     (done_word[r]),
        .cfg_col_o       (cfg_col_o[r]),
        .cfg_capture_o   (cfg_capture_o[r]),
        .cfg_shift_o     (cfg_shift_o[r]),
        .cfg_update_o    (cfg_update_o[r]),
        .cfg_data_o      (cfg_data_o[r]),
        .cfg_data_i      (cfg_data_i[r]),
        .col_reload_o    (col_reload_o[r]),
        .latch_mismatch_o(latch_mismatch_o[r])
    );
  end

  // CENSUS
  plt_census #(
      .NumColumns(CensusColumns)
  ) u_census (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .tb_i                 (tb_i),
      .cfg_i                (cfg_i),
      .init_done_i          (init_done_q),
      .tap_i                (tap_i),
      .coverage_i           (coverage_i),
      .write_valid_o        (census_write_valid),
      .write_region_o       (census_write_region),
      .write_addr_o         (census_write_addr),
      .write_set_o          (census_write_set),
      .write_ready_i        (census_ready[census_write_region]),
      .write_done_i         (census_done[census_write_region]),
      .census_log_o         (census_log_o),
      .census_log_pop_i     (census_log_pop_i),
      .census_log_overflow_o(census_log_overflow_o),
      .census_col_o         (census_col_o),
      .census_mask_o        (census_mask_o),
      .census_drops_o       (census_drops_o)
  );

  // HOST ACCESS
  // No bank access starts in the acknowledge cycle, because the request is still valid there.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_q <= HostIdle;
      host_rdata_q <= '0;
    end else begin
      case (host_q)
        HostIdle: begin
          if (host_valid[host_req_i.region] && host_ready[host_req_i.region]) begin
            host_q <= HostWait;
          end
        end
        HostWait: begin
          if (host_done[host_req_i.region]) begin
            host_q <= HostAck;
            host_rdata_q <= done_word[host_req_i.region];
          end
        end
        HostAck: host_q <= HostIdle;
        default: host_q <= HostIdle;
      endcase
    end
  end

  assign host_ack_o   = (host_q == HostAck);
  assign host_rdata_o = host_rdata_q;

  // DOUBLE ERROR REPORT
  // Banks with a report pending are served lowest first, one per cycle.
  always_comb begin
    double_region = '0;
    for (int unsigned r = NumRegions; r > 0; r--) begin
      if (double_valid[r-1]) begin
        double_region = RegionW'(r - 1);
      end
    end
  end

  always_comb begin
    double_taken = '0;
    double_taken[double_region] = double_valid[double_region];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_double_q <= 1'b0;
      ecc_double_addr_q <= '0;
      init_done_q <= 1'b0;
    end else begin
      ecc_double_q <= |double_valid;
      ecc_double_addr_q <= {double_region, double_addr[double_region]};
      init_done_q <= &bank_init_done;
    end
  end

  assign ecc_double_o = ecc_double_q;
  assign ecc_double_addr_o = ecc_double_addr_q;
  assign init_done_o = init_done_q;

  // ASSERTIONS
  logic host_waiting;

  assign host_waiting = host_req_i.valid && !host_ack_o;

  `PLT_ASSERT(host_request_held, host_waiting |=> host_req_i.valid && $stable(host_req_i))
  `PLT_ASSERT(ack_answers_request, host_ack_o |-> host_req_i.valid)
  `PLT_ASSERT(ack_is_pulse, host_ack_o |=> !host_ack_o)
  `PLT_ASSERT(host_wait_bank_busy, host_q == HostWait |-> !host_valid[host_req_i.region])
  `PLT_ASSERT(census_one_bank, $onehot0(census_valid))
  `PLT_ASSERT(one_double_taken, $onehot0(double_taken))
  `PLT_ASSERT(init_done_stays, init_done_o |=> init_done_o)

endmodule
