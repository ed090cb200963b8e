// Golden mask bank of one region with SEC-DED, lookups and atomic read-modify-writes.
`include "plt_assert.svh"

module plt_mask_bank
  import plt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // LOOKUP
    input  mask_lookup_t                 lookup_i,
    output logic         [MaskDataW-1:0] lookup_word_o,

    // SWEEP READS
    input  logic                 sweep_valid_i,
    input  logic [MaskAddrW-1:0] sweep_addr_i,
    output logic                 sweep_ready_o,
    output logic                 sweep_done_o,

    // CENSUS MASKING
    input  logic                 census_valid_i,
    input  logic [MaskAddrW-1:0] census_addr_i,
    input  logic [MaskDataW-1:0] census_set_i,
    output logic                 census_ready_o,
    output logic                 census_done_o,

    // HOST ACCESS
    input  logic                 host_valid_i,
    input  logic                 host_write_i,
    input  logic [MaskAddrW-1:0] host_addr_i,
    input  logic [MaskDataW-1:0] host_wdata_i,
    output logic                 host_ready_o,
    output logic                 host_done_o,

    output logic [MaskDataW-1:0] done_word_o,  // word as left in the bank, valid with a done

    // STATUS
    output logic                 init_done_o,
    output logic                 corrected_o,
    output logic                 uncorrectable_o,
    output logic                 double_valid_o,
    output logic [MaskAddrW-1:0] double_addr_o,
    input  logic                 double_taken_i
);

  typedef enum logic [1:0] {
    OpSweep  = 2'd0,
    OpCensus = 2'd1,
    OpHost   = 2'd2
  } op_client_e;

  typedef struct packed {
    op_client_e client;
    logic [MaskAddrW-1:0] addr;
    logic [MaskDataW-1:0] set;
    logic [MaskDataW-1:0] clear;
  } op_t;

  // INITIALIZATION
  logic init_busy_q;
  logic [MaskAddrW-1:0] init_addr_q;

  // RAM PORT
  logic ram_req;
  logic ram_we;
  logic [MaskAddrW-1:0] ram_addr;
  logic [MaskCodeW-1:0] ram_wdata;
  logic [MaskCodeW-1:0] ram_rdata;
  logic [MaskDataW-1:0] encode_data;
  logic [MaskCheckW-1:0] encode_check;

  // READ STAGE
  logic read_lookup_q;  // the RAM output belongs to a lookup
  logic read_op_q;  // the RAM output belongs to the operation
  logic [MaskDataW-1:0] read_word;
  logic read_single;
  logic read_double;

  // OPERATION IN FLIGHT
  op_t op_next;
  op_t op_q;
  logic held_valid_q;  // op_q has its decoded word and waits to finish
  logic [MaskDataW-1:0] held_word_q;
  logic held_single_q;
  logic held_double_q;
  logic [MaskDataW-1:0] base_word;
  logic [MaskDataW-1:0] new_word;
  logic need_write;
  logic write_now;
  logic op_done;
  logic op_free;
  logic op_issue;

  logic [MaskDataW-1:0] lookup_word_q;
  logic double_valid_q;
  logic [MaskAddrW-1:0] double_addr_q;

  // DECODE
  plt_secded_dec u_dec (
      .data_i  (ram_rdata[MaskDataW-1:0]),
      .check_i (ram_rdata[MaskCodeW-1:MaskDataW]),
      .data_o  (read_word),
      .single_o(read_single),
      .double_o(read_double)
  );

  // MODIFY
  // A word with a double error is rebuilt as all masked before the operation's own change.
  always_comb begin
    base_word  = held_double_q ? '1 : held_word_q;
    new_word   = (base_word & ~op_q.clear) | op_q.set;
    need_write = held_single_q || held_double_q || (new_word != held_word_q);
  end

  // A write yields to a lookup and goes out in the next cycle, which is always free because
  // lookups come at most every other cycle.
  assign write_now = held_valid_q && need_write && !lookup_i.valid;
  assign op_done = held_valid_q && (!need_write || !lookup_i.valid);

  // ARBITER
  // One operation at a time holds the bank from its read to its write. This keeps a scrub
  // write-back from ever replacing a newer census or host write.
  assign op_free = !init_busy_q && !lookup_i.valid && !double_valid_q && !read_op_q
      && (!held_valid_q || (op_done && !need_write));

  assign sweep_ready_o = op_free;
  assign census_ready_o = op_free && !sweep_valid_i;
  assign host_ready_o = op_free && !sweep_valid_i && !census_valid_i;
  assign op_issue = op_free && (sweep_valid_i || census_valid_i || host_valid_i);

  always_comb begin
    op_next = '{client: OpHost, addr: host_addr_i, set: '0, clear: '0};
    if (host_write_i) begin
      op_next.set   = host_wdata_i;
      op_next.clear = '1;
    end
    if (sweep_valid_i) begin
      op_next = '{client: OpSweep, addr: sweep_addr_i, set: '0, clear: '0};
    end else if (census_valid_i) begin
      op_next = '{client: OpCensus, addr: census_addr_i, set: census_set_i, clear: '0};
    end
  end

  // RAM
  assign encode_data = init_busy_q ? '0 : new_word;

  plt_secded_enc u_enc (
      .data_i (encode_data),
      .check_o(encode_check)
  );

  always_comb begin
    ram_req = lookup_i.valid || op_issue || write_now || init_busy_q;
    ram_we = write_now || init_busy_q;
    ram_wdata = {encode_check, encode_data};
    if (init_busy_q) begin
      ram_addr = init_addr_q;
    end else if (lookup_i.valid) begin
      ram_addr = lookup_i.addr;
    end else if (write_now) begin
      ram_addr = op_q.addr;
    end else begin
      ram_addr = op_next.addr;
    end
  end

  plt_ram_1p #(
      .Depth(NumCols),
      .Width(MaskCodeW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
      read_lookup_q <= 1'b0;
      read_op_q <= 1'b0;
      op_q <= '{client: OpSweep, addr: '0, set: '0, clear: '0};
      held_valid_q <= 1'b0;
      held_word_q <= '0;
      held_single_q <= 1'b0;
      held_double_q <= 1'b0;
      lookup_word_q <= '0;
      double_valid_q <= 1'b0;
      double_addr_q <= '0;
    end else begin
      if (init_busy_q) begin
        init_addr_q <= init_addr_q + 1'b1;
        if (init_addr_q == '1) begin
          init_busy_q <= 1'b0;
        end
      end

      read_lookup_q <= lookup_i.valid && !init_busy_q;
      read_op_q <= op_issue;

      if (op_issue) begin
        op_q <= op_next;
      end

      if (read_op_q) begin
        held_valid_q  <= 1'b1;
        held_word_q   <= read_word;
        held_single_q <= read_single;
        held_double_q <= read_double;
      end else if (op_done) begin
        held_valid_q <= 1'b0;
      end

      // A lookup never sees a word with a double error as unmasked.
      if (read_lookup_q) begin
        lookup_word_q <= read_double ? '1 : read_word;
      end

      if (op_done && held_double_q) begin
        double_valid_q <= 1'b1;
        double_addr_q  <= op_q.addr;
      end else if (double_taken_i) begin
        double_valid_q <= 1'b0;
      end
    end
  end

  // OUTPUTS
  assign lookup_word_o = lookup_word_q;
  assign sweep_done_o = op_done && (op_q.client == OpSweep);
  assign census_done_o = op_done && (op_q.client == OpCensus);
  assign host_done_o = op_done && (op_q.client == OpHost);
  assign done_word_o = new_word;
  assign init_done_o = !init_busy_q;
  assign corrected_o = op_done && held_single_q;
  assign uncorrectable_o = op_done && held_double_q;
  assign double_valid_o = double_valid_q;
  assign double_addr_o = double_addr_q;

  // ASSERTIONS
  logic sweep_stalled;
  logic census_stalled;
  logic host_stalled;

  assign sweep_stalled  = sweep_valid_i && !sweep_ready_o;
  assign census_stalled = census_valid_i && !census_ready_o;
  assign host_stalled   = host_valid_i && !host_ready_o;

  `PLT_ASSERT(lookup_spacing, lookup_i.valid |=> !lookup_i.valid)
  `PLT_ASSERT(no_lookup_during_init, init_busy_q |-> !lookup_i.valid)
  `PLT_ASSERT(lookup_granted, lookup_i.valid |-> ram_req && !ram_we && ram_addr == lookup_i.addr)
  `PLT_ASSERT(lookup_latency, lookup_i.valid |=> read_lookup_q && !read_op_q)
  `PLT_ASSERT(one_port_user, $onehot0({lookup_i.valid, op_issue, write_now, init_busy_q}))
  `PLT_ASSERT(one_client_granted, $onehot0({sweep_valid_i && sweep_ready_o,
                                            census_valid_i && census_ready_o,
                                            host_valid_i && host_ready_o}))
  `PLT_ASSERT(write_is_own_read, write_now |-> held_valid_q && ram_addr == op_q.addr)
  `PLT_ASSERT(one_operation, op_issue |-> !read_op_q && (!held_valid_q || op_done))
  `PLT_ASSERT(write_waits_once, held_valid_q && need_write && !write_now |=> write_now)
  `PLT_ASSERT(sweep_held, sweep_stalled |=> sweep_valid_i && $stable(sweep_addr_i))
  `PLT_ASSERT(census_held, census_stalled |=> census_valid_i && $stable(census_set_i))
  `PLT_ASSERT(host_held, host_stalled |=> host_valid_i && $stable(host_addr_i))
  `PLT_ASSERT(double_taken_when_valid, double_taken_i |-> double_valid_q)

endmodule
