// Testbench of the column sorter against a stable-sort model.
module tb_sort;
  import plt_pkg::*;

  localparam int unsigned RandomStreams = 300;
  localparam int unsigned FastStreams = 120;
  localparam int unsigned FlushStreams = 150;
  localparam int unsigned ResetStreams = 150;
  localparam int unsigned EmptyStreams = 400;
  localparam int unsigned MixedStreams = 300;
  localparam int unsigned StreamLatency = 5;  // status beat in to first beat out
  localparam int unsigned MaxHits = 256;
  localparam int unsigned WatchdogCycles = 2_000_000;

  typedef enum int {
    PhaseRandom,
    PhaseFast,
    PhaseFlush,
    PhaseReset,
    PhaseEmpty,
    PhaseMixed,
    PhaseDone
  } phase_e;

  typedef struct {
    buf_hit_t hits[$];
    walk_status_e status;
  } stream_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush;
  logic in_valid;
  walk_beat_t in_beat;
  logic in_ready;
  logic out_valid;
  walk_beat_t out_beat;
  logic out_ready;

  phase_e phase = PhaseRandom;
  stream_t streams[$];
  stream_t current;
  bit have_current = 1'b0;
  int beat_index = 0;
  walk_beat_t expected[$];

  int cycles = 0;
  int seed;
  int errors = 0;
  int hits_checked = 0;
  int streams_checked = 0;
  int flushes = 0;
  int resets = 0;
  bit in_reset = 1'b0;
  int gaps_checked = 0;
  int last_hit_cycle = -1;

  // Throughput checks: input cycle of every status beat, output gaps between streams
  int end_cycles[$];
  bit stream_start = 1'b1;
  int last_out_cycle = -1;
  int stream_gaps_checked = 0;
  int empty_first_cycle = -1;
  int empty_last_cycle = -1;
  int empty_out = 0;

  always #1 clk = ~clk;

  plt_sort u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_beat_i  (in_beat),
      .in_ready_o (in_ready),
      .out_valid_o(out_valid),
      .out_beat_o (out_beat),
      .out_ready_i(out_ready)
  );

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycles, what);
  endtask

  // STREAM GENERATOR
  function automatic stream_t make_stream();
    stream_t s;
    int kind = $urandom_range(0, 99);
    int length;
    int pattern = $urandom_range(0, 3);
    logic [ColW-1:0] base_col = ColW'($urandom());
    if (phase == PhaseEmpty) length = 0;
    else if (phase == PhaseMixed) length = (kind < 60) ? 0 : $urandom_range(1, 40);
    else if (kind < 8) length = 0;
    else if (kind < 45) length = $urandom_range(1, 8);
    else if (kind < 75) length = $urandom_range(9, 64);
    else if (kind < 93) length = $urandom_range(65, MaxHits - 1);
    else length = MaxHits;
    for (int i = 0; i < length; i++) begin
      buf_hit_t hit;
      hit.row = RowW'($urandom());
      hit.tot = TotW'($urandom());
      case (pattern)
        0: hit.col = ColW'($urandom());
        1: hit.col = base_col;
        2: hit.col = ColW'(RegionCols - 1 - (i % RegionCols));
        default: hit.col = base_col + ColW'($urandom_range(0, 3));
      endcase
      s.hits.push_back(hit);
    end
    s.status = walk_status_e'($urandom_range(0, 2));
    return s;
  endfunction

  // MODEL
  function automatic void expect_stream(stream_t s);
    for (int c = 0; c < RegionCols; c++) begin
      foreach (s.hits[i]) begin
        if (s.hits[i].col == ColW'(c)) begin
          walk_beat_t beat = '0;
          beat.hit = s.hits[i];
          expected.push_back(beat);
        end
      end
    end
    begin
      walk_beat_t beat = '0;
      beat.eos = 1'b1;
      beat.status = s.status;
      expected.push_back(beat);
    end
  endfunction

  function automatic walk_beat_t beat_of(stream_t s, int index);
    walk_beat_t beat = '0;
    if (index < s.hits.size()) begin
      beat.hit = s.hits[index];
      beat.status = walk_status_e'($urandom_range(0, 2));
    end else begin
      beat.eos = 1'b1;
      beat.status = s.status;
    end
    return beat;
  endfunction

  // DRIVER AND MONITOR
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > int'(WatchdogCycles)) $fatal(1, "watchdog expired");

    if (!rst_n) begin
      // Ports stay closed in reset, and a beat waits for the first cycle after it
      if (cycles > 0 && (in_ready || out_valid)) fail("port open in reset");
      expected.delete();
      end_cycles.delete();
      stream_start = 1'b1;
      last_out_cycle = -1;
      last_hit_cycle = -1;
      if (!in_reset) begin
        have_current = 1'b0;
        resets++;
      end else if (!have_current && streams.size() != 0) begin
        current = streams.pop_front();
        have_current = 1'b1;
        beat_index = 0;
      end
      in_reset = 1'b1;
      in_valid <= have_current;
      in_beat <= beat_of(current, 0);
      flush <= 1'b0;
      out_ready <= ($urandom_range(0, 99) < 60);
    end else begin
      in_reset = 1'b0;

      // Output side
      if (flush) begin
        expected.delete();
        end_cycles.delete();
        stream_start = 1'b1;
        last_out_cycle = -1;
        last_hit_cycle = -1;
      end else if (out_valid && out_ready) begin
        if (expected.size() == 0 || end_cycles.size() == 0) begin
          fail("output beat with nothing expected");
        end else begin
          walk_beat_t want;
          want = expected.pop_front();

          // With both sides always ready, a stream may only start late if it was itself late
          if (fast_phase() && stream_start && last_out_cycle >= 0) begin
            stream_gaps_checked++;
            if (cycles - last_out_cycle > 1 && cycles > end_cycles[0] + int'(StreamLatency)) begin
              fail($sformatf("idle cycle before a stream that was complete at cycle %0d",
                             end_cycles[0]));
            end
          end
          stream_start = want.eos;
          last_out_cycle = cycles;
          if (want.eos) begin
            void'(end_cycles.pop_front());
          end
          if (phase == PhaseEmpty) begin
            if (empty_first_cycle < 0) empty_first_cycle = cycles;
            empty_last_cycle = cycles;
            empty_out++;
          end

          if (out_beat.eos !== want.eos) begin
            fail($sformatf("eos %0b, expected %0b", out_beat.eos, want.eos));
          end else if (want.eos) begin
            streams_checked++;
            if (out_beat.status !== want.status) begin
              fail($sformatf("status %s, expected %s", out_beat.status.name(), want.status.name()));
            end
            last_hit_cycle = -1;
          end else begin
            hits_checked++;
            if (out_beat.hit !== want.hit) begin
              fail($sformatf("hit %h, expected %h", out_beat.hit, want.hit));
            end
            if (fast_phase() && last_hit_cycle >= 0) begin
              gaps_checked++;
              if (cycles - last_hit_cycle != 1) begin
                fail($sformatf("gap of %0d cycles inside a stream", cycles - last_hit_cycle));
              end
            end
            last_hit_cycle = cycles;
          end
        end
      end

      // Input side
      if (flush) begin
        have_current = 1'b0;
      end else if (in_valid && in_ready) begin
        beat_index++;
        if (in_beat.eos) begin
          expect_stream(current);
          end_cycles.push_back(cycles);
          have_current = 1'b0;
        end
      end

      if (!have_current && streams.size() != 0) begin
        current = streams.pop_front();
        have_current = 1'b1;
        beat_index = 0;
      end

      // Next cycle
      if (in_valid && !in_ready && !flush) begin
        in_valid <= 1'b1;
      end else if (have_current && (fast_phase() || $urandom_range(0, 99) < 70)) begin
        in_valid <= 1'b1;
        in_beat  <= beat_of(current, beat_index);
      end else begin
        in_valid <= 1'b0;
        in_beat  <= walk_beat_t'($urandom());
      end
      out_ready <= fast_phase() || ($urandom_range(0, 99) < 60);
      flush <= (phase == PhaseFlush) && ($urandom_range(0, 299) == 0);
      if (flush) flushes++;
    end
  end

  function automatic bit fast_phase();
    return (phase == PhaseFast) || (phase == PhaseEmpty) || (phase == PhaseMixed);
  endfunction

  task automatic run_phase(phase_e next, int count);
    wait (streams.size() == 0 && !have_current && expected.size() == 0);
    repeat (10) @(posedge clk);
    phase = next;
    for (int i = 0; i < count; i++) streams.push_back(make_stream());
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 3;
    void'($urandom(seed));
    flush = 1'b0;
    in_valid = 1'b0;
    in_beat = '0;
    out_ready = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    run_phase(PhaseRandom, RandomStreams);
    run_phase(PhaseFast, FastStreams);
    run_phase(PhaseFlush, FlushStreams);
    run_phase(PhaseReset, ResetStreams);
    while (phase == PhaseReset && (streams.size() != 0 || have_current)) begin
      repeat ($urandom_range(50, 3000)) @(posedge clk);
      rst_n <= 1'b0;
      repeat ($urandom_range(2, 4)) @(posedge clk);
      rst_n <= 1'b1;
    end
    run_phase(PhaseEmpty, EmptyStreams);
    run_phase(PhaseMixed, MixedStreams);
    run_phase(PhaseDone, 0);

    // Back-to-back empty streams must leave at one status beat per cycle
    if (empty_out != int'(EmptyStreams)
        || empty_last_cycle - empty_first_cycle + 1 != int'(EmptyStreams)) begin
      fail($sformatf("%0d empty streams left in %0d cycles", empty_out,
                     empty_last_cycle - empty_first_cycle + 1));
    end
    if (hits_checked == 0 || gaps_checked == 0 || stream_gaps_checked == 0 || flushes == 0
        || resets < 2) begin
      $fatal(1, "FAIL: nothing checked (%0d hits, %0d gaps, %0d flushes, %0d resets)",
             hits_checked, gaps_checked, flushes, resets);
    end
    if (errors != 0) $fatal(1, "FAIL %0d errors", errors);
    $display(
        "PASS tb_sort: %0d streams, %0d hits in order, %0d back-to-back hits, %0d stream starts on time, %0d empty streams in %0d cycles, %0d flushes, %0d resets",
        streams_checked, hits_checked, gaps_checked, stream_gaps_checked, empty_out,
        empty_last_cycle - empty_first_cycle + 1, flushes, resets - 1);
    $finish;
  end

endmodule
