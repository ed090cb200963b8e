// Testbench of the derandomizer and link blocks, checked against reedsolo.
module tb_frame;
  import plt_pkg::*;

  localparam int unsigned RandomFrames = 220;
  localparam int unsigned TailFrames = 60;
  localparam int unsigned StallLimit = 400;  // cycles of a refused beat that count as stalled
  localparam int unsigned BlockWords = 1 + BlockDataWords + BlockParityWords;
  localparam int unsigned WatchdogCycles = 3_000_000;

  typedef enum int {
    LinkRandom,
    LinkStopped,
    LinkOpen,
    LinkLate
  } link_mode_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  timebase_t tb;
  logic body_valid;
  body_word_t body;
  logic body_ready;
  logic seal_valid;
  logic [WordW-1:0] seal_data;
  logic seal_ready;
  logic derand_high;
  logic [DerandLevelW-1:0] derand_level;
  logic [WordW-1:0] link_data;
  logic link_valid;
  logic link_ready;

  // STIMULUS STATE
  body_word_t body_queue[$];
  logic [WordW-1:0] trailer_queue[$];
  int frames_to_make = 0;
  int min_hits = 0;
  int max_hits = 12;
  int body_percent = 80;
  bit seals_enabled = 1'b1;
  int seal_gap_max = 200;
  int next_seal_cycle = 0;
  link_mode_e link_mode = LinkRandom;
  int event_number = 0;

  // MODEL
  logic [WordW-1:0] expected[$];
  bit sealed[$];
  int reserved_index[$];
  int written = 0;
  int reserves = 0;
  int seals = 0;
  int delivered = 0;
  int max_outstanding = 0;
  int refused_cycles = 0;
  int refused_reserve_cycles = 0;

  // LINK MONITOR
  logic [WordW-1:0] link_words[$];
  int block_position = 0;
  int last_transfer_cycle = -1000;
  int pads = 0;
  int stalls = 0;
  logic [WordW-1:0] held_word;
  bit was_valid = 1'b0;
  bit was_held = 1'b0;

  int cycles = 0;
  int resets = 0;
  bit in_reset = 1'b0;
  int word_phase = 0;
  int seed;
  int errors = 0;
  int level_checks = 0;
  int high_cycles = 0;
  int full_cycles = 0;

  always #1 clk = ~clk;

  plt_frame u_dut (
      .clk_i         (clk),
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
      .link_data_o   (link_data),
      .link_valid_o  (link_valid),
      .link_ready_i  (link_ready)
  );

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycles, what);
  endtask

  // FRAME GENERATOR
  function automatic logic [WordW-1:0] random_word(word_type_e kind);
    logic [WordW-1:0] word = $urandom();
    word[WordW-1-:2] = kind;
    return word;
  endfunction

  function automatic void make_frame();
    int hits = $urandom_range(min_hits, max_hits);
    bit skipped = ($urandom_range(0, 9) == 0);
    header0_t header0 = '0;
    trailer_t trailer = '0;
    header0.kind = WordHeader;
    header0.chip_id = 8'h3C;
    header0.event_num = EventW'(event_number);
    event_number++;
    body_queue.push_back('{reserve: 1'b0, data: header0});
    body_queue.push_back('{reserve: 1'b0, data: random_word(WordHeader)});
    trailer.kind = WordTrailer;
    trailer.truncated = WindowMax'($urandom());
    trailer.late = WindowMax'($urandom());
    if (skipped) begin
      trailer.skipped = 1'b1;
      body_queue.push_back('{reserve: 1'b0, data: trailer});
    end else begin
      for (int h = 0; h < hits; h++) begin
        body_queue.push_back('{reserve: 1'b0, data: random_word(WordHit)});
      end
      body_queue.push_back('{reserve: 1'b1, data: $urandom()});
      trailer.hit_count = HitCountW'(hits);
      trailer_queue.push_back(trailer);
    end
  endfunction

  // TIME BASE
  always @(posedge clk) begin
    if (!rst_n) begin
      word_phase <= 0;
      tb <= '0;
    end else begin
      word_phase <= (word_phase == int'(WordCycles) - 1) ? 0 : word_phase + 1;
      tb.word_tick <= (word_phase == int'(WordCycles) - 1);
      tb.tick <= (cycles % int'(BinCycles) == 0);
      if (cycles % int'(BinCycles) == 0) tb.bin <= tb.bin + 1'b1;
    end
  end

  // DRIVERS AND CHECKERS
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > int'(WatchdogCycles)) $fatal(1, "watchdog expired");

    if (!rst_n) begin
      // Ports stay closed in reset, and a beat waits for the first cycle after it
      if (cycles > 0 && (body_ready || seal_ready || link_valid)) fail("port open in reset");
      if (!in_reset) begin
        resets++;
        body_queue.delete();
        trailer_queue.delete();
        expected.delete();
        sealed.delete();
        reserved_index.delete();
        link_words.delete();
        written = 0;
        reserves = 0;
        seals = 0;
        delivered = 0;
        block_position = 0;
        last_transfer_cycle = -1000;
        was_valid = 1'b0;
        was_held = 1'b0;
        body_valid <= 1'b0;
      end else if (!body_valid) begin
        if (body_queue.size() == 0 && frames_to_make > 0) begin
          make_frame();
          frames_to_make--;
        end
        if (body_queue.size() != 0) begin
          body_valid <= 1'b1;
          body <= body_queue.pop_front();
        end
      end
      in_reset = 1'b1;
      seal_valid <= 1'b0;
      next_seal_cycle <= 0;
    end else begin
      in_reset = 1'b0;

      // Level and busy
      level_checks++;
      if (int'(derand_level) > written - delivered || int'(derand_level) < written - delivered - 1)
      begin
        fail($sformatf("level %0d, %0d written and %0d delivered", derand_level, written, delivered
             ));
      end
      if (derand_high !== (derand_level > DerandLevelW'(DerandBusyLevel))) begin
        fail($sformatf("derand_high %0b at level %0d", derand_high, derand_level));
      end
      if (derand_high) high_cycles++;
      if (derand_level == DerandLevelW'(DerandDepth)) begin
        full_cycles++;
        if (body_ready) fail("body ready while full");
      end

      // Body
      if (body_valid && body_ready) begin
        written++;
        if (body.reserve) begin
          reserved_index.push_back(expected.size());
          expected.push_back('0);
          sealed.push_back(1'b0);
          reserves++;
        end else begin
          expected.push_back(body.data);
          sealed.push_back(1'b1);
        end
        refused_cycles = 0;
        refused_reserve_cycles = 0;
      end else if (body_valid) begin
        refused_cycles++;
        if (body.reserve) refused_reserve_cycles++;
      end

      // Seal
      if (seal_valid && seal_ready) begin
        int index;
        index = reserved_index.pop_front();
        expected[index] = seal_data;
        sealed[index] = 1'b1;
        seals++;
        next_seal_cycle <= cycles + $urandom_range(0, seal_gap_max);
      end
      if (reserves - seals > max_outstanding) max_outstanding = reserves - seals;
      if (reserves - seals > int'(QueueDepth)) begin
        fail($sformatf("%0d reserved slots outstanding", reserves - seals));
      end

      // Link handshake
      if (link_valid && !was_valid && !tb.word_tick) fail("link valid rose outside a word tick");
      if (was_held && (!link_valid || link_data !== held_word))
        fail("link word dropped or changed");
      if (link_valid && last_transfer_cycle == cycles - 1 && !tb.word_tick) begin
        fail("link valid again right after a transfer, outside a word tick");
      end
      if (link_valid && !link_ready) stalls++;
      was_valid = link_valid;
      was_held  = link_valid && !link_ready;
      held_word = link_data;

      if (link_valid && link_ready) begin
        last_transfer_cycle = cycles;
        link_words.push_back(link_data);
        if (block_position == 0) begin
          if (link_data !== LinkMarker) fail($sformatf("marker expected, got %08x", link_data));
        end else if (block_position <= int'(BlockDataWords)) begin
          if (link_data == PadWord) begin
            pads++;
          end else if (delivered >= expected.size()) begin
            fail($sformatf("word %08x sent, nothing written", link_data));
          end else begin
            if (!sealed[delivered]) fail($sformatf("word %0d sent before its seal", delivered));
            else if (link_data !== expected[delivered]) begin
              fail($sformatf(
                   "word %0d is %08x, expected %08x", delivered, link_data, expected[delivered]));
            end
            delivered++;
          end
        end
        block_position = (block_position == int'(BlockWords) - 1) ? 0 : block_position + 1;
      end

      // Next beats
      if (body_queue.size() == 0 && frames_to_make > 0) begin
        make_frame();
        frames_to_make--;
      end
      if (body_valid && !body_ready) begin
        body_valid <= 1'b1;
      end else if (body_queue.size() != 0 && $urandom_range(0, 99) < body_percent) begin
        body_valid <= 1'b1;
        body <= body_queue.pop_front();
      end else begin
        body_valid <= 1'b0;
        body <= '{reserve: 1'($urandom()), data: $urandom()};
      end

      if (seal_valid && !seal_ready) begin
        seal_valid <= 1'b1;
      end else if (seals_enabled && seals < reserves && cycles >= next_seal_cycle
                   && !(seal_valid && seal_ready)) begin
        seal_valid <= 1'b1;
        seal_data  <= trailer_queue[seals];
      end else begin
        seal_valid <= 1'b0;
        seal_data  <= $urandom();
      end

      case (link_mode)
        LinkStopped: link_ready <= 1'b0;
        LinkOpen: link_ready <= 1'b1;
        LinkLate: link_ready <= (word_phase >= int'(WordCycles) - 5) && ($urandom_range(0, 1) == 0);
        default: link_ready <= ($urandom_range(0, 99) < 55);
      endcase
    end
  end

  // PHASES
  task automatic wait_drained();
    wait (frames_to_make == 0 && body_queue.size() == 0 && !body_valid && seals == reserves
          && delivered == expected.size());
    wait (block_position == 0);
  endtask

  task automatic wait_stalled(bit on_reserve);
    refused_cycles = 0;
    refused_reserve_cycles = 0;
    wait ((on_reserve ? refused_reserve_cycles : refused_cycles) >= int'(StallLimit));
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 5;
    void'($urandom(seed));
    body_valid = 1'b0;
    body = '0;
    seal_valid = 1'b0;
    seal_data = '0;
    link_ready = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Reset in mid-traffic
    frames_to_make = RandomFrames;
    repeat (30000) @(posedge clk);
    $display("reset after %0d words, level %0d, %0d seals pending", delivered, derand_level,
             reserves - seals);
    if (derand_level == 0) fail("reset found the derandomizer empty");
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Random traffic
    frames_to_make = RandomFrames;
    wait_drained();
    $display("random traffic: %0d words, %0d pads, %0d link stalls", delivered, pads, stalls);

    // Full derandomizer with every seal held back
    link_mode = LinkStopped;
    seals_enabled = 1'b0;
    min_hits = 100;
    max_hits = 180;
    body_percent = 100;
    frames_to_make = 40;
    wait_stalled(1'b0);
    if (derand_level != DerandLevelW'(DerandDepth) || !derand_high) begin
      fail($sformatf("stalled at level %0d, high %0b", derand_level, derand_high));
    end
    repeat (2000) @(posedge clk);
    if (derand_level != DerandLevelW'(DerandDepth)) fail("level moved while the link was stopped");
    $display("full: level %0d with %0d seals pending", derand_level, reserves - seals);
    link_mode = LinkRandom;
    repeat (20000) @(posedge clk);
    seals_enabled  = 1'b1;
    frames_to_make = 0;
    wait_drained();

    // Reserved-slot limit
    min_hits = 0;
    max_hits = 2;
    body_percent = 90;
    seals_enabled = 1'b0;
    frames_to_make = 40;
    wait_stalled(1'b1);
    if (reserves - seals != int'(QueueDepth)) begin
      fail($sformatf("reserve refused with %0d slots outstanding", reserves - seals));
    end
    $display("reserve limit: refused with %0d slots outstanding", reserves - seals);
    seals_enabled = 1'b1;
    wait_drained();

    // Link taking each word in the last cycles before the next word tick
    link_mode = LinkLate;
    seal_gap_max = 20;
    min_hits = 0;
    max_hits = 30;
    frames_to_make = TailFrames;
    wait_drained();

    // Open link, fast seals
    link_mode = LinkOpen;
    frames_to_make = TailFrames;
    wait_drained();

    // Nothing readable, so no block may start
    repeat (int'(WordCycles) * 4) @(posedge clk);
    if (block_position != 0 || link_valid) fail("block started with nothing to send");

    check_link();
    if (errors != 0) $fatal(1, "FAIL %0d errors", errors);
    if (full_cycles == 0 || high_cycles == 0 || max_outstanding < int'(QueueDepth) || resets != 2)
    begin
      $fatal(1, "FAIL: a scenario did not happen (full %0d, high %0d, outstanding %0d, resets %0d)",
             full_cycles, high_cycles, max_outstanding, resets);
    end
    $display("PASS tb_frame: %0d words in %0d blocks, %0d pads, %0d level checks, %0d full cycles",
             delivered, link_words.size() / BlockWords, pads, level_checks, full_cycles);
    $finish;
  end

  // REEDSOLO CHECK
  task automatic check_link();
    string src;
    string command;
    int fd;
    if (!$value$plusargs("src=%s", src)) $fatal(1, "+src=<dv/unit/frame> missing");
    fd = $fopen("link.hex", "w");
    foreach (link_words[i]) $fdisplay(fd, "%08x", link_words[i]);
    $fclose(fd);
    fd = $fopen("expected.hex", "w");
    foreach (expected[i]) $fdisplay(fd, "%08x", expected[i]);
    $fclose(fd);
    command = $sformatf("python3 %s/check_link.py link.hex expected.hex", src);
    if ($system(command) != 0) fail("check_link.py found errors");
  endtask

endmodule
