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

  initial begin
    rng = new(3);
    layer_or_o = '0;
    for (int l = 0; l < NumLayers; l++) cable_delay[l] = l % 4;
  end

  function automatic void seed(longint value);
    rng = new(value);
  endfunction

  function automatic void set_shape(int low, int high, int jitter_cycles);
    width_low  = low;
    width_high = high;
    jitter     = jitter_cycles;
  endfunction

  function automatic void set_noise(real pulses_per_second);
    noise_rate = pulses_per_second / CyclesPerSecond;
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
    return completing;
  endfunction

  always @(posedge clk_i) begin
    cycle++;
    for (int l = 0; l < NumLayers; l++) begin
      if (noise_rate > 0.0 && rng.chance(noise_rate)) rise_at[l].push_back(cycle + 1);
      if (rise_at[l].size() > 0 && rise_at[l][0] <= cycle) begin
        void'(rise_at[l].pop_front());
        if (fall_at[l] <= cycle) pulses++;
        fall_at[l] = cycle + rng.range(width_low, width_high);
      end
      layer_or_o[l] <= cycle < fall_at[l];
    end
  end

endmodule
