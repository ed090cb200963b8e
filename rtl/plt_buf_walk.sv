// Hit SRAM port and list walker of one region buffer.
`include "plt_assert.svh"

module plt_buf_walk
  import plt_pkg::*;
#(
    parameter int unsigned Depth = BufDepth,
    parameter int unsigned Slots = NumSlots,
    parameter int unsigned Holds = HoldDepth,
    localparam int unsigned PtrW = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned SlotIdxW = $clog2(Slots),
    localparam int unsigned HoldW = (Holds > 1) ? $clog2(Holds) : 1,
    localparam int unsigned LocationW = (SlotIdxW > HoldW) ? SlotIdxW : HoldW
) (
    input logic      clk_i,
    input logic      rst_ni,
    input timebase_t tb_i,

    // HIT WRITE
    input logic                write_i,
    input logic     [PtrW-1:0] write_addr_i,
    input logic     [BinW-1:0] write_bin_i,
    input buf_hit_t            write_hit_i,

    // REQUEST AND STREAM
    input  logic          walk_req_valid_i,
    input  walk_request_t walk_req_i,
    output logic          walk_req_ready_o,
    output logic          walk_valid_o,
    output walk_beat_t    walk_beat_o,
    input  logic          walk_ready_i,

    // LIST TABLES
    output logic                          read_set_o,
    output logic [SlotIdxW-1:0]           read_slot_o,
    output logic [SlotIdxW-1:0]           slot_index_o,
    input  logic [    PtrW-1:0]           slot_head_i,
    input  logic [  CountW-1:0]           slot_count_i,
    input  logic                          slot_truncated_i,
    input  logic [   Holds-1:0]           hold_valid_i,
    input  logic [   Holds-1:0][BinW-1:0] hold_bin_i,
    output logic [   HoldW-1:0]           hold_index_o,
    input  logic [    PtrW-1:0]           hold_head_i,
    input  logic [  CountW-1:0]           hold_count_i,
    input  logic                          hold_truncated_i,
    output logic [    PtrW-1:0]           ptr_o,
    input  logic [    PtrW-1:0]           next_ptr_i,
    output logic                          read_o,

    // LIST EVENTS
    input  logic             move_i,
    input  logic [HoldW-1:0] move_index_i,
    input  logic [Holds-1:0] timeout_i,
    output logic             release_o,
    output logic [HoldW-1:0] release_index_o,

    output logic                 location_valid_o,
    output logic                 location_hold_o,
    output logic [LocationW-1:0] location_index_o
);

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoLevelW = $clog2(FifoDepth + 1);
  localparam int unsigned SpareW = WordW - 1 - BinW - ColW - RowW - TotW;

  typedef struct packed {
    logic              parity;
    logic [SpareW-1:0] spare;
    logic [BinW-1:0]   bin;
    buf_hit_t          hit;
  } ram_word_t;

  typedef enum logic [2:0] {
    WalkIdle,
    WalkStart,
    WalkRead,
    WalkDrain,
    WalkRelease
  } walk_state_e;

  walk_state_e state_q, state_d;
  logic ready_q;
  logic last_q;
  logic location_valid_q, location_valid_d;
  logic location_hold_q, location_hold_d;
  logic [LocationW-1:0] location_index_q, location_index_d;
  logic [PtrW-1:0] ptr_q, ptr_d;
  logic [CountW-1:0] remaining_q, remaining_d;
  logic truncated_q, truncated_d;
  logic parity_error_q;
  logic stage_valid_q;
  logic stage_eos_q;
  logic stage_expired_q;

  // HIT SRAM
  ram_word_t write_word;
  ram_word_t read_word;
  logic issue_read;
  logic issue_eos;

  always_comb begin
    write_word = '0;
    write_word.bin = write_bin_i;
    write_word.hit = write_hit_i;
    write_word.parity = ^{write_bin_i, write_hit_i};
  end

  plt_ram_1p #(
      .Depth(Depth),
      .Width(WordW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (write_i || issue_read),
      .we_i   (write_i),
      .addr_i (write_i ? write_addr_i : ptr_q),
      .wdata_i(write_word),
      .rdata_o(read_word)
  );

  // REQUEST
  logic unused_word_tick;
  logic accept;
  logic [BinW-1:0] request_age;
  logic request_live;
  logic request_in_slot;
  logic [Holds-1:0] hold_hit;
  logic [HoldW-1:0] hold_hit_index;

  // Requests wait out tick and sync cycles, so a request never meets a list that moves in its
  // own accept cycle.
  assign walk_req_ready_o = ready_q && !tb_i.tick && !tb_i.sync;
  assign unused_word_tick = tb_i.word_tick;
  assign accept = walk_req_valid_i && walk_req_ready_o;

  assign request_age = tb_i.bin - walk_req_i.bin;
  assign request_live = tb_i.live_any && (request_age <= tb_i.live_max)
      && (32'(request_age) < Slots);
  assign request_in_slot = !walk_req_i.held && request_live;

  always_comb begin
    hold_hit = '0;
    hold_hit_index = '0;
    for (int unsigned h = 0; h < Holds; h++) begin
      hold_hit[h] = hold_valid_i[h] && (hold_bin_i[h] == walk_req_i.bin);
      if (hold_hit[h]) begin
        hold_hit_index = HoldW'(h);
      end
    end
  end

  assign read_set_o  = accept && request_in_slot;
  assign read_slot_o = walk_req_i.bin[SlotIdxW-1:0];

  // LOCATION
  logic [SlotIdxW-1:0] expire_slot;
  logic location_expiring;
  logic location_timed_out;

  assign expire_slot = tb_i.bin[SlotIdxW-1:0];
  assign location_expiring = tb_i.tick && location_valid_q && !location_hold_q
      && (location_index_q[SlotIdxW-1:0] == expire_slot);
  assign location_timed_out = location_valid_q && location_hold_q
      && timeout_i[location_index_q[HoldW-1:0]];

  always_comb begin
    location_valid_d = location_valid_q;
    location_hold_d  = location_hold_q;
    location_index_d = location_index_q;

    if (accept) begin
      location_hold_d  = !request_in_slot;
      location_index_d = '0;
      if (request_in_slot) begin
        location_valid_d = 1'b1;
        location_index_d[SlotIdxW-1:0] = walk_req_i.bin[SlotIdxW-1:0];
      end else begin
        location_valid_d = (walk_req_i.held || (32'(request_age) >= Slots)) && (hold_hit != '0);
        location_index_d[HoldW-1:0] = hold_hit_index;
      end
    end else if (location_expiring) begin
      location_valid_d = move_i;
      location_hold_d = 1'b1;
      location_index_d = '0;
      location_index_d[HoldW-1:0] = move_index_i;
    end else if (location_timed_out) begin
      location_valid_d = 1'b0;
    end

    if (tb_i.sync || (state_d == WalkIdle)) begin
      location_valid_d = 1'b0;
    end
  end

  assign slot_index_o = location_index_q[SlotIdxW-1:0];
  assign hold_index_o = location_index_q[HoldW-1:0];
  assign location_valid_o = location_valid_q;
  assign location_hold_o = location_hold_q;
  assign location_index_o = location_index_q;

  // CURSOR
  logic [FifoLevelW-1:0] fifo_level;
  logic room;
  logic eos_out;

  assign room = (32'(fifo_level) + 32'(stage_valid_q)) < FifoDepth;
  assign issue_eos = (state_q == WalkRead) && room && (!location_valid_q || (remaining_q == '0));
  assign issue_read = (state_q == WalkRead) && room && location_valid_q && (remaining_q != '0)
      && !write_i;
  assign ptr_o = ptr_q;
  assign read_o = issue_read;
  assign eos_out = walk_valid_o && walk_ready_i && walk_beat_o.eos;

  always_comb begin
    state_d = state_q;
    ptr_d = ptr_q;
    remaining_d = remaining_q;
    truncated_d = truncated_q;
    release_o = 1'b0;
    release_index_o = location_index_q[HoldW-1:0];

    case (state_q)
      WalkIdle: begin
        if (accept) begin
          state_d = WalkStart;
        end
      end
      WalkStart: begin
        ptr_d = location_hold_q ? hold_head_i : slot_head_i;
        remaining_d = location_hold_q ? hold_count_i : slot_count_i;
        truncated_d = location_hold_q ? hold_truncated_i : slot_truncated_i;
        state_d = WalkRead;
      end
      WalkRead: begin
        if (issue_read) begin
          ptr_d = next_ptr_i;
          remaining_d = remaining_q - 1'b1;
        end
        if (issue_eos) begin
          state_d = WalkDrain;
        end
      end
      WalkDrain: begin
        // A release that falls on a tick waits a cycle, so that it follows a list moved to
        // hold by that tick and never joins the free list together with a time-out.
        if (eos_out) begin
          if (last_q && (tb_i.tick || tb_i.sync)) begin
            state_d = WalkRelease;
          end else begin
            release_o = last_q && location_valid_q && location_hold_q;
            state_d   = WalkIdle;
          end
        end
      end
      WalkRelease: begin
        if (!tb_i.tick) begin
          release_o = location_valid_q && location_hold_q && !tb_i.sync;
          state_d   = WalkIdle;
        end
      end
      default: state_d = WalkIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WalkIdle;
      ready_q <= 1'b0;
      last_q <= 1'b0;
      location_valid_q <= 1'b0;
      location_hold_q <= 1'b0;
      location_index_q <= '0;
      ptr_q <= '0;
      remaining_q <= '0;
      truncated_q <= 1'b0;
      parity_error_q <= 1'b0;
      stage_valid_q <= 1'b0;
      stage_eos_q <= 1'b0;
      stage_expired_q <= 1'b0;
    end else begin
      state_q <= state_d;
      ready_q <= (state_d == WalkIdle);
      if (accept) begin
        last_q <= walk_req_i.last;
      end
      location_valid_q <= location_valid_d;
      location_hold_q <= location_hold_d;
      location_index_q <= location_index_d;
      ptr_q <= ptr_d;
      remaining_q <= remaining_d;
      truncated_q <= truncated_d;
      if (accept) begin
        parity_error_q <= 1'b0;
      end else if (stage_valid_q && !stage_eos_q && (^read_word)) begin
        parity_error_q <= 1'b1;
      end
      stage_valid_q <= issue_read || issue_eos;
      stage_eos_q <= issue_eos;
      stage_expired_q <= !location_valid_q;
    end
  end

  // OUTPUT FIFO
  logic push;
  logic push_ready;
  walk_beat_t push_beat;

  // A hit with a parity error is dropped and its stream ends truncated.
  assign push = stage_valid_q && (stage_eos_q || !(^read_word));

  always_comb begin
    push_beat = '0;
    if (stage_eos_q) begin
      push_beat.eos = 1'b1;
      if (stage_expired_q) begin
        push_beat.status = WalkExpired;
      end else if (truncated_q || parity_error_q) begin
        push_beat.status = WalkTruncated;
      end else begin
        push_beat.status = WalkComplete;
      end
    end else begin
      push_beat.hit = read_word.hit;
    end
  end

  plt_fifo #(
      .Width($bits(walk_beat_t)),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (push_ready),
      .in_data_i  (push_beat),
      .out_valid_o(walk_valid_o),
      .out_ready_i(walk_ready_i),
      .out_data_o (walk_beat_o),
      .level_o    (fifo_level)
  );

  // ASSERTIONS
  `PLT_ASSERT(push_has_room, push |-> push_ready)
  `PLT_ASSERT(accept_when_idle, accept |-> state_q == WalkIdle)
  `PLT_ASSERT(read_not_on_write, issue_read |-> !write_i)
  `PLT_ASSERT(eos_ends_walk, eos_out |-> state_q == WalkDrain)
  `PLT_ASSERT_KNOWN(walk_valid_known, walk_valid_o)
  `PLT_ASSERT_KNOWN(walk_req_ready_known, walk_req_ready_o)
  `PLT_COVER(walk_moved_to_hold, location_expiring && move_i)
  `PLT_COVER(walk_expired_in_flight, issue_eos && !location_valid_q && (remaining_q != '0))

`ifndef SYNTHESIS
  logic stream_waits;
  logic request_waits;
  logic [BinW-1:0] request_bin_q;

  assign stream_waits  = walk_valid_o && !walk_ready_i;
  assign request_waits = walk_req_valid_i && !walk_req_ready_o;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      request_bin_q <= walk_req_i.bin;
    end
  end

  `PLT_ASSERT(stream_stable, stream_waits |=> walk_valid_o && $stable(walk_beat_o))
  `PLT_ASSERT(request_stable, request_waits |=> walk_req_valid_i && $stable(walk_req_i))
  `PLT_ASSERT(hit_bin_matches,
              stage_valid_q && !stage_eos_q && !(^read_word) |-> read_word.bin == request_bin_q)
`endif

endmodule
