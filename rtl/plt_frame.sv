// Event derandomizer and RS-protected link blocks.
`include "plt_assert.svh"

module plt_frame
  import plt_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  timebase_t                     tb_i,
    input  logic                          body_valid_i,
    input  body_word_t                    body_i,
    output logic                          body_ready_o,
    input  logic                          seal_valid_i,
    input  logic       [       WordW-1:0] seal_data_i,
    output logic                          seal_ready_o,
    output logic                          derand_high_o,
    output logic       [DerandLevelW-1:0] derand_level_o,
    output logic       [       WordW-1:0] link_data_o,
    output logic                          link_valid_o,
    input  logic                          link_ready_i
);

  localparam int unsigned EntryW = WordW + 1;  // data and the open-slot flag
  localparam int unsigned ReserveDepth = QueueDepth;
  localparam int unsigned ReserveLevelW = $clog2(ReserveDepth + 1);
  localparam int unsigned SlotIndexW = $clog2(BlockDataWords);
  localparam int unsigned ParityW = RsParityBytes * 8;

  typedef enum logic [1:0] {
    LinkIdle,
    LinkData,
    LinkParity
  } link_state_e;

  typedef logic [BlockParityWords-1:0][WordW-1:0] parity_words_t;

  typedef struct packed {
    logic open;  // reserved trailer slot, not yet sealed
    logic [WordW-1:0] data;
  } entry_t;

  // DERANDOMIZER
  logic active_q;  // low in reset, so no beat is taken then
  logic [DerandAddrW-1:0] write_addr_q;
  logic [DerandAddrW-1:0] read_addr_q;
  logic [DerandLevelW-1:0] level_q;
  logic [DerandLevelW-1:0] level_d;
  logic derand_high_q;
  logic full;
  logic readable_q;
  logic link_read;
  logic seal_write;
  logic body_write;
  logic ram_req;
  logic ram_we;
  logic [DerandAddrW-1:0] ram_addr;
  entry_t ram_wdata;
  entry_t ram_rdata;

  // RESERVED SLOTS AND SEALS
  logic reserve_push;
  logic reserve_in_ready;
  logic reserve_valid;
  logic [DerandAddrW-1:0] reserve_addr;
  logic [ReserveLevelW-1:0] reserve_level;
  logic seal_pending_q;
  logic [WordW-1:0] seal_word_q;

  // STAGE
  logic read_pending_q;
  logic stage_valid_q;
  logic [WordW-1:0] stage_word_q;

  // LINK
  link_state_e state_q;
  logic [SlotIndexW-1:0] slot_q;  // data slot, or parity word in LinkParity
  logic hold_q;
  logic offer_valid_q;
  logic [WordW-1:0] offer_word_q;
  logic offer_stage_q;  // the offered word empties the stage
  logic offer_valid;
  logic [WordW-1:0] offer_word;
  logic offer_stage;
  logic transfer;
  timebase_t tb_unused;  // only word_tick is used

  // ENCODER
  logic encode_clear;
  logic encode_word;
  logic encode_busy;
  logic [ParityW-1:0] parity;
  parity_words_t parity_words;

  // PORT ARBITRATION
  // readable_q lags the pointers by one cycle. That is safe because only a link read makes fewer
  // words readable, and the stage blocks the next read after one. The register keeps the
  // reserved-slot compare out of the body_ready_o path.
  assign full = (level_q == DerandLevelW'(DerandDepth));
  assign link_read = !stage_valid_q && !read_pending_q && readable_q;
  assign seal_write = seal_pending_q && reserve_valid && !link_read;
  assign body_ready_o = active_q && !full && !link_read && !seal_write
      && (!body_i.reserve || reserve_in_ready);
  assign body_write = body_valid_i && body_ready_o;
  assign seal_ready_o = active_q && (!seal_pending_q || seal_write);
  assign reserve_push = body_write && body_i.reserve;

  assign ram_req = link_read || seal_write || body_write;
  assign ram_we = !link_read;

  always_comb begin
    ram_addr  = write_addr_q;
    ram_wdata = '{open: body_i.reserve, data: body_i.reserve ? PadWord : body_i.data};
    if (link_read) begin
      ram_addr = read_addr_q;
    end else if (seal_write) begin
      ram_addr  = reserve_addr;
      ram_wdata = '{open: 1'b0, data: seal_word_q};
    end
  end

  plt_ram_1p #(
      .Depth(DerandDepth),
      .Width(EntryW)
  ) u_derand (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  plt_fifo #(
      .Width(DerandAddrW),
      .Depth(ReserveDepth)
  ) u_reserved (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (reserve_push),
      .in_ready_o (reserve_in_ready),
      .in_data_i  (write_addr_q),
      .out_valid_o(reserve_valid),
      .out_ready_i(seal_write),
      .out_data_o (reserve_addr),
      .level_o    (reserve_level)
  );

  // LEVEL AND POINTERS
  assign level_d = level_q + DerandLevelW'(body_write) - DerandLevelW'(link_read);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      write_addr_q   <= '0;
      read_addr_q    <= '0;
      level_q        <= '0;
      readable_q     <= 1'b0;
      derand_high_q  <= 1'b0;
      seal_pending_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
      level_q <= level_d;
      readable_q <= reserve_valid ? (reserve_addr != read_addr_q) : (level_q != '0);
      derand_high_q <= (level_d > DerandLevelW'(DerandBusyLevel));
      if (body_write) begin
        write_addr_q <= write_addr_q + 1'b1;
      end
      if (link_read) begin
        read_addr_q <= read_addr_q + 1'b1;
      end
      if (seal_valid_i && seal_ready_o) begin
        seal_pending_q <= 1'b1;
      end else if (seal_write) begin
        seal_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (seal_valid_i && seal_ready_o) begin
      seal_word_q <= seal_data_i;
    end
  end

  assign derand_level_o = level_q;
  assign derand_high_o  = derand_high_q;

  // STAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      stage_valid_q  <= 1'b0;
    end else begin
      read_pending_q <= link_read;
      if (read_pending_q) begin
        stage_valid_q <= 1'b1;
      end else if (transfer && offer_stage_q) begin
        stage_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_pending_q) begin
      stage_word_q <= ram_rdata.data;
    end
  end

  // NEXT LINK WORD
  assign parity_words = parity_words_t'(parity);

  always_comb begin
    offer_valid = 1'b0;
    offer_word  = LinkMarker;
    offer_stage = 1'b0;
    case (state_q)
      LinkIdle: begin
        offer_valid = stage_valid_q;
      end
      LinkData: begin
        offer_valid = 1'b1;
        offer_stage = stage_valid_q;
        offer_word  = stage_valid_q ? stage_word_q : PadWord;
      end
      LinkParity: begin
        offer_valid = 1'b1;
        offer_word  = parity_words[BlockParityWords-1-32'(slot_q)];
      end
      default: ;
    endcase

    // A stalled word taken just before a word tick can be followed by the next one two cycles
    // later. Hold every offer until the encoder has finished the previous data word.
    if (encode_busy) begin
      offer_valid = 1'b0;
    end
  end

  // LINK HANDSHAKE
  // The offer is sampled one cycle ahead of the word tick, and never in the cycle of a transfer,
  // so the registered word always belongs to the state that follows the last transfer.
  assign link_valid_o = hold_q || (tb_i.word_tick && offer_valid_q);
  assign tb_unused = tb_i;
  assign link_data_o = offer_word_q;
  assign transfer = link_valid_o && link_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= LinkIdle;
      slot_q        <= '0;
      hold_q        <= 1'b0;
      offer_valid_q <= 1'b0;
      offer_word_q  <= LinkMarker;
      offer_stage_q <= 1'b0;
    end else begin
      hold_q <= link_valid_o && !link_ready_i;

      if (!link_valid_o) begin
        offer_valid_q <= offer_valid;
        offer_word_q  <= offer_word;
        offer_stage_q <= offer_stage;
      end else if (link_ready_i) begin
        offer_valid_q <= 1'b0;
      end

      if (transfer) begin
        case (state_q)
          LinkIdle: begin
            state_q <= LinkData;
            slot_q  <= '0;
          end
          LinkData: begin
            if (slot_q == SlotIndexW'(BlockDataWords - 1)) begin
              state_q <= LinkParity;
              slot_q  <= '0;
            end else begin
              slot_q <= slot_q + 1'b1;
            end
          end
          LinkParity: begin
            if (slot_q == SlotIndexW'(BlockParityWords - 1)) begin
              state_q <= LinkIdle;
              slot_q  <= '0;
            end else begin
              slot_q <= slot_q + 1'b1;
            end
          end
          default: state_q <= LinkIdle;
        endcase
      end
    end
  end

  // PARITY
  assign encode_clear = transfer && (state_q == LinkIdle);
  assign encode_word  = transfer && (state_q == LinkData);

  plt_rs_enc u_rs_enc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (encode_clear),
      .word_valid_i(encode_word),
      .word_i      (offer_word_q),
      .busy_o      (encode_busy),
      .parity_o    (parity)
  );

  // ASSERTIONS
  `PLT_ASSERT(link_hold, link_valid_o && !link_ready_i |=> link_valid_o && $stable(link_data_o))
  `PLT_ASSERT(link_rise_on_word_tick, $rose(link_valid_o) |-> tb_i.word_tick)
  `PLT_ASSERT(link_gap_after_transfer, transfer |=> !link_valid_o || tb_i.word_tick)
  `PLT_ASSERT(body_stable, body_valid_i && !body_ready_o |=> body_valid_i && $stable(body_i))
  `PLT_ASSERT(seal_stable, seal_valid_i && !seal_ready_o |=> seal_valid_i && $stable(seal_data_i))
  `PLT_ASSERT(level_in_range, level_q <= DerandLevelW'(DerandDepth))
  `PLT_ASSERT(level_matches_pointers, level_q[DerandAddrW-1:0] == write_addr_q - read_addr_q)
  `PLT_ASSERT(no_write_when_full, body_write |-> !full)
  `PLT_ASSERT(reserved_count, reserve_level <= ReserveLevelW'(ReserveDepth))
`ifndef SYNTHESIS
  logic [DerandAddrW-1:0] reserve_distance;
  assign reserve_distance = reserve_addr - read_addr_q;
  `PLT_ASSERT(reserved_slot_unread, reserve_valid |-> {1'b0, reserve_distance} < level_q)
`endif
  `PLT_ASSERT(seal_has_slot, seal_pending_q |-> reserve_valid)
  `PLT_ASSERT(never_read_open_slot, read_pending_q |-> !ram_rdata.open)
  `PLT_ASSERT(stage_fill_when_empty, read_pending_q |-> !stage_valid_q)
  `PLT_ASSERT(offer_from_full_stage, link_valid_o && offer_stage_q |-> stage_valid_q)
  `PLT_ASSERT(data_slot_in_range, state_q == LinkData |-> slot_q < SlotIndexW'(BlockDataWords))
  `PLT_ASSERT(parity_slot_in_range,
              state_q == LinkParity |-> slot_q < SlotIndexW'(BlockParityWords))
  `PLT_ASSERT(encoder_ready, $rose(link_valid_o) |-> !encode_busy)
  `PLT_ASSERT_KNOWN(link_valid_known, link_valid_o)
  `PLT_ASSERT_KNOWN(body_ready_known, body_ready_o)
  `PLT_COVER(derand_full, full)
  `PLT_COVER(seal_while_full, full && seal_write)
  `PLT_COVER(link_stalled, hold_q)

endmodule
