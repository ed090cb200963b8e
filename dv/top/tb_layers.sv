// Fast-OR lines of the neighbouring layers, with cable delay and jitter.
module tb_layers
  import plt_pkg::*;
  import tb_top_pkg::*;
(
    input  logic                 clk_i,
    output logic [NumLayers-1:0] layer_or_o
);

  localparam real CyclesPerSecond = 400.0e6;

  tb_random rng;
  longint cycle;
  real noise_rate;  // pulses per cycle on each line
  int jitter = 2;
  int width_low = 4;  // pulse length in cycles
  int width_high = 12;
  int cable_delay[NumLayers];
  longint rise_at[NumLayers][$];
  longint fall_at[NumLayers];
  longint pulses;

  // directed pulses, by layer in rise order
  longint drive_rise[NumLayers][$];
  int drive_length[NumLayers][$];

  // coincidence finder
  bit finder_on;
  int finder_stretch = 8;
  int finder_needed = 3;
  logic [NumLayers-1:0] finder_enable = '1;
  logic [NumLayers-1:0] line_last;
  longint sampled_rise[NumLayers];
  bit run_last;
  longint claimed[$];  // completing edges promised by particle()
  longint found;
  longint unclaimed;

  initial begin
    rng = new(3);
    layer_or_o = '0;
    for (int l = 0; l < NumLayers; l++) begin
      cable_delay[l]  = l % 4;
      sampled_rise[l] = -1000;
    end
  end

  function automatic void seed(longint value);
    rng = new(value);
  endfunction

  // A pulse shorter than the minimum may be missed by the chip, so none is drawn.
  function automatic void set_shape(int low, int high, int jitter_cycles);
    width_low  = low < LinePulseMin ? LinePulseMin : low;
    width_high = high < width_low ? width_low : high;
    jitter     = jitter_cycles;
  endfunction

  // A pulse of length cycles on one line, first sampled at the end of cycle rise. On a line that is
  // already high it only stretches the pulse, and it has no rising edge.
  function automatic void drive(int layer, longint rise, int length);
    int index = drive_rise[layer].size();
    while (index > 0 && drive_rise[layer][index-1] > rise) index--;
    drive_rise[layer].insert(index, rise);
    drive_length[layer].insert(index, length);
  endfunction

  function automatic bit line_idle(int layer);
    return drive_rise[layer].size() == 0 && rise_at[layer].size() == 0 && fall_at[layer] <= cycle;
  endfunction

  function automatic void set_noise(real pulses_per_second);
    noise_rate = pulses_per_second / CyclesPerSecond;
  endfunction

  // Checks that every coincidence the lines make is one that particle() promised, for stimulus that
  // relies on knowing the completing edge. It ignores dead time and busy, which only veto. Only the
  // rising edge of an enabled line starts its stretch, and a coincidence needs the edge that
  // completes its group.
  function automatic void set_finder(int stretch, int needed, logic [NumLayers-1:0] enable);
    finder_on = 1'b1;
    finder_stretch = stretch;
    finder_needed = needed;
    finder_enable = enable;
    claimed.delete();
  endfunction

  function automatic void stop_finder();
    finder_on = 1'b0;
    claimed.delete();
  endfunction

  // A particle that crosses count layers from first, seen after each line's cable delay and a jitter.
  // Gives the cycle of the edge that completes the first run of needed consecutive layers, assuming
  // the edges lie within the stretch of each other.
  function automatic longint particle(int first, int count, longint at, int needed);
    longint rise[NumLayers];
    longint completing = -1;
    for (int l = first; l < first + count && l < NumLayers; l++) begin
      rise[l] = at + cable_delay[l] + rng.range(0, jitter);
      rise_at[l].push_back(rise[l]);
    end
    for (int l = first; l + needed <= first + count && l + needed <= NumLayers; l++) begin
      longint last = rise[l];
      for (int m = l + 1; m < l + needed; m++) if (rise[m] > last) last = rise[m];
      if (completing < 0 || last < completing) completing = last;
    end
    if (finder_on) claimed.push_back(completing);
    return completing;
  endfunction

  // The value set here is first sampled by the chip at the end of the model cycle numbered cycle.
  always @(posedge clk_i) begin
    logic [NumLayers-1:0] line;
    logic [NumLayers-1:0] stretched;
    bit run;
    bit completed;
    run = 1'b0;
    completed = 1'b0;
    cycle++;
    for (int l = 0; l < NumLayers; l++) begin
      // A rise waits until the line has been low for the minimum.
      automatic bit rested = fall_at[l] > cycle || cycle - fall_at[l] >= LinePulseMin;
      if (noise_rate > 0.0 && rng.chance(noise_rate)) rise_at[l].push_back(cycle + 1);
      if (rested && rise_at[l].size() > 0 && rise_at[l][0] <= cycle) begin
        void'(rise_at[l].pop_front());
        if (fall_at[l] <= cycle) pulses++;
        fall_at[l] = cycle + rng.range(width_low, width_high);
      end
      if (rested && drive_rise[l].size() > 0 && drive_rise[l][0] <= cycle) begin
        automatic int length = drive_length[l].pop_front();
        void'(drive_rise[l].pop_front());
        if (fall_at[l] <= cycle) pulses++;
        if (fall_at[l] < cycle + length) fall_at[l] = cycle + length;
      end
      line[l] = cycle < fall_at[l];
      layer_or_o[l] <= line[l];
    end

    // COINCIDENCE FINDER
    for (int l = 0; l < NumLayers; l++) begin
      if (line[l] && !line_last[l] && finder_enable[l]) sampled_rise[l] = cycle;
      stretched[l] = finder_enable[l] && cycle - sampled_rise[l] < finder_stretch;
    end
    for (int l = 0; l + finder_needed <= NumLayers; l++) begin
      bit all;
      bit edge_in;
      all = 1'b1;
      edge_in = 1'b0;
      for (int m = l; m < l + finder_needed; m++) begin
        all &= stretched[m];
        edge_in |= sampled_rise[m] == cycle;
      end
      run |= all;
      completed |= all && edge_in;
    end
    if (finder_on) begin
      while (claimed.size() > 0 && claimed[0] < cycle) begin
        fail("layers", cycle, $sformatf("no coincidence in cycle %0d as planned", claimed[0]));
        void'(claimed.pop_front());
      end
      if (run && !run_last && completed) begin
        found++;
        if (claimed.size() > 0 && claimed[0] == cycle) begin
          void'(claimed.pop_front());
        end else begin
          unclaimed++;
          fail("layers", cycle, "coincidence that no particle planned");
        end
      end
    end
    run_last  = run;
    line_last = line;
  end

endmodule
