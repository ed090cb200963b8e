// Behavioral pixel matrix with region readout, mask latches and configuration chains.
module tb_matrix
  import plt_pkg::*;
  import tb_top_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   in_reset_i,
    input  logic                                   active_i,       // ports open
    input  logic      [      BinW-1:0]             bin_gray_i,
    input  logic      [NumRegions-1:0]             hit_ready_i,
    output logic      [NumRegions-1:0]             hit_valid_o,
    output port_hit_t [NumRegions-1:0]             hit_o,
    output logic      [   NumCols-1:0]             col_or_o,
    input  logic      [NumRegions-1:0][  ColW-1:0] cfg_col_i,
    input  logic      [NumRegions-1:0]             cfg_capture_i,
    input  logic      [NumRegions-1:0]             cfg_shift_i,
    input  logic      [NumRegions-1:0]             cfg_update_i,
    input  logic      [NumRegions-1:0][ChainW-1:0] cfg_data_i,
    output logic      [NumRegions-1:0][ChainW-1:0] cfg_data_o
);

  localparam longint RepairLimit = 3200;  // 8 us
  localparam longint ReadoutLimit = 400;  // 1 us
  localparam int ClusterRegionLimit = 160;  // hits waiting in one region after a cluster
  localparam longint StepLimit = 200;  // cycles a sweep step may take
  localparam int ChainShifts = NumRows / ChainW;
  localparam int ColumnWords = NumRows / 32;
  localparam real CyclesPerSecond = 400.0e6;

  typedef struct {
    int col;  // in region
    int row;
    int stamp;  // Gray
    int tot;
    longint eligible;
    longint fired;
    bit held_back;  // deliberately delivered past the late limit
  } pixel_hit_t;

  typedef struct {
    pixel_hit_t hit;
    longint at;
    bit exact;
  } directed_hit_t;

  typedef struct {
    int region;
    int col;
    int row;
    longint cycle;
  } upset_t;

  typedef struct {
    logic [31:0] value;
    longint replaced;  // cycle in which the word took another value
  } past_word_t;

  typedef struct {
    int  col;   // global
    int  row;
    real rate;  // per cycle
  } hot_pixel_t;

  tb_random rng;
  tb_random idle_rng;  // values on the ports where the chip must not look
  longint cycle;
  int bin_phase;
  logic [BinW-1:0] gray_last;

  // TRAFFIC SETTINGS
  real background_rate;  // hits per cycle, whole chip
  int skew_max = 40;  // cycles of readout delay on top of the ToT
  real late_fraction;
  real idle_fraction;
  real upset_rate;  // per cycle
  // Wide enough that a cluster away from the chip edge needs three or four regions.
  real cluster_spread_col = 32.0;
  real cluster_spread_row = 16.0;
  hot_pixel_t hot[$];
  hot_pixel_t noisy[$];  // one shared rate for the whole set
  real noisy_rate;  // per cycle, whole set
  int cluster_requests[$];  // size, col, row and the spreads in thousandths

  // PIXELS AND PORTS
  pixel_hit_t pool[NumRegions][$];
  directed_hit_t directed[NumRegions][$];
  pixel_hit_t shown[NumRegions];
  bit shown_directed[NumRegions];
  longint shown_at[NumRegions];
  bit presenting[NumRegions];
  logic [NumRows-1:0] latch[NumRegions][RegionCols];
  logic [NumRows-1:0] golden[NumRegions][RegionCols];
  past_word_t golden_past[NumRegions][RegionCols][ColumnWords][$];
  longint golden_changed[NumRegions][RegionCols];
  logic [NumRows-1:0] shadow[NumRegions];
  longint col_or_from[NumCols];
  longint col_or_until[NumCols];
  longint col_or_fell[NumCols];  // end of the pulse before the one in col_or_from

  // GOLDEN CHANGES MADE BY THE CHIP
  // The census and the double-error rewrite change the golden mask at a time the testbench cannot see,
  // so the first update that loads such a value into the column is taken as the new golden value.
  bit census_adopt;  // an update may add masked pixels
  int census_masked[$];  // col * 256 + row, in the order seen
  logic [NumRows-1:0] rewrite_allowed[int];  // keyed by global column

  // CHAIN CHECK STATE
  bit in_step[NumRegions];
  int step_col[NumRegions];
  int shifts[NumRegions];
  upset_t upsets[$];
  longint stale[int];  // load cycle, keyed by global column

  // STATISTICS
  longint generated;
  longint suppressed;
  longint delivered;
  longint delayed_late;
  longint upsets_injected;
  longint upsets_repaired;
  longint repair_worst;
  longint chain_updates;
  longint directed_late;
  longint readout_worst;
  longint readout_slow;
  longint clusters_limited;
  longint mixed_updates;
  longint stale_worst;

  initial begin
    rng = new(1);
    idle_rng = new(5);
    for (int r = 0; r < NumRegions; r++)
    for (int c = 0; c < RegionCols; c++) begin
      latch[r][c]  = '0;
      golden[r][c] = '0;
    end
  end

  // SETTINGS
  function automatic void seed(longint value);
    rng = new(value);
    idle_rng = new(value * 29 + 3);
  endfunction

  function automatic void set_traffic(real hits_per_second, int skew_cycles, real late, real idle);
    background_rate = hits_per_second / CyclesPerSecond;
    skew_max = skew_cycles;
    late_fraction = late;
    idle_fraction = idle;
  endfunction

  function automatic void set_upsets(real per_second);
    upset_rate = per_second / CyclesPerSecond;
  endfunction

  function automatic void add_hot_pixel(int col, int row, real hits_per_second);
    hot_pixel_t pixel;
    pixel.col  = col;
    pixel.row  = row;
    pixel.rate = hits_per_second / CyclesPerSecond;
    hot.push_back(pixel);
  endfunction

  // Picks count distinct noisy pixels, each firing at hits_per_second.
  function automatic void add_noisy_pixels(int count, real hits_per_second);
    bit taken[int];
    while (taken.size() < count) begin
      hot_pixel_t pixel;
      pixel.col  = rng.below(NumCols);
      pixel.row  = rng.below(NumRows);
      pixel.rate = hits_per_second / CyclesPerSecond;
      if (taken.exists(pixel.col * NumRows + pixel.row)) continue;
      taken[pixel.col*NumRows+pixel.row] = 1'b1;
      noisy.push_back(pixel);
    end
    noisy_rate = real'(count) * hits_per_second / CyclesPerSecond;
  endfunction

  function automatic void quiet();
    background_rate = 0.0;
    upset_rate = 0.0;
    hot.delete();
    noisy_rate = 0.0;
  endfunction

  function automatic void allow_rewrite(int col, logic [NumRows-1:0] value);
    rewrite_allowed[col] = value;
  endfunction

  function automatic logic [NumRows-1:0] golden_column(int col);
    return golden[col/RegionCols][col%RegionCols];
  endfunction

  function automatic logic [NumRows-1:0] latch_column(int col);
    return latch[col/RegionCols][col%RegionCols];
  endfunction

  function automatic void cluster(int size, int col, int row, real spread_col = cluster_spread_col,
                                  real spread_row = cluster_spread_row);
    cluster_requests.push_back(size);
    cluster_requests.push_back(col);
    cluster_requests.push_back(row);
    cluster_requests.push_back(int'(spread_col * 1000.0));
    cluster_requests.push_back(int'(spread_row * 1000.0));
  endfunction

  // A directed hit is shown from cycle at. An exact one must also transfer then, and the test keeps
  // its port free for it.
  function automatic void inject(int col, int row, int stamp, int tot, longint at,
                                 bit exact = 1'b1);
    directed_hit_t item;
    int region = col / RegionCols;
    item.hit.col = col % RegionCols;
    item.hit.row = row;
    item.hit.stamp = int'(gray_encode(BinW'(stamp)));
    item.hit.tot = tot;
    item.hit.eligible = at;
    item.hit.fired = at;
    item.hit.held_back = 1'b0;
    item.at = at;
    item.exact = exact;
    directed[region].push_back(item);
  endfunction

  // Raises a column fast-OR line for width cycles from the next clock edge, without a hit.
  function automatic void pulse(int col, int width);
    raise_line(col, cycle + 1, width);
  endfunction

  function automatic bit col_or_busy(int col);
    return col_or_until[col] > cycle;
  endfunction

  // GOLDEN HISTORY
  // A step reads the golden words of its column at times the ports do not show, so a host write
  // during a step can leave it with old words next to new ones. Each word therefore keeps the values
  // it held within the last StepLimit cycles.
  function automatic void store_golden(int region, int col, logic [NumRows-1:0] value);
    for (int word = 0; word < ColumnWords; word++) begin
      past_word_t past;
      while (golden_past[region][col][word].size() > 0 &&
             cycle - golden_past[region][col][word][0].replaced >= StepLimit)
        void'(golden_past[region][col][word].pop_front());
      if (value[32*word+:32] == golden[region][col][32*word+:32]) continue;
      past.value = golden[region][col][32*word+:32];
      past.replaced = cycle;
      golden_past[region][col][word].push_back(past);
    end
    golden_changed[region][col] = cycle;
    golden[region][col] = value;
  endfunction

  // Every word of the value is its golden word now or was so within StepLimit cycles.
  function automatic bit recently_golden(int region, int col, logic [NumRows-1:0] value);
    for (int word = 0; word < ColumnWords; word++) begin
      bit found = value[32*word+:32] == golden[region][col][32*word+:32];
      foreach (golden_past[region][col][word][i])
      if (cycle - golden_past[region][col][word][i].replaced < StepLimit &&
            value[32*word+:32] == golden_past[region][col][word][i].value)
        found = 1'b1;
      if (!found) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void set_golden(int col, int row, bit value);
    logic [NumRows-1:0] column = golden[col/RegionCols][col%RegionCols];
    column[row] = value;
    store_golden(col / RegionCols, col % RegionCols, column);
  endfunction

  function automatic void set_golden_word(int col, int word, logic [31:0] value);
    logic [NumRows-1:0] column = golden[col/RegionCols][col%RegionCols];
    column[32*word+:32] = value;
    store_golden(col / RegionCols, col % RegionCols, column);
  endfunction

  function automatic void clear_golden();
    for (int r = 0; r < NumRegions; r++)
    for (int c = 0; c < RegionCols; c++) store_golden(r, c, '0);
  endfunction

  function automatic void upset(int col, int row);
    upset_t item;
    item.region = col / RegionCols;
    item.col = col % RegionCols;
    item.row = row;
    item.cycle = cycle;
    latch[item.region][item.col][row] = ~latch[item.region][item.col][row];
    upsets.push_back(item);
    upsets_injected++;
  endfunction

  function automatic int waiting();
    int count = 0;
    for (int r = 0; r < NumRegions; r++)
    count += pool[r].size() + directed[r].size() + int'(presenting[r]);
    return count + cluster_requests.size();
  endfunction

  function automatic bit latch_masked(int col, int row);
    return latch[col/RegionCols][col%RegionCols][row];
  endfunction

  // HIT GENERATION
  function automatic void fire(int col, int row, int stamp, longint when, bit allow_late);
    pixel_hit_t item;
    int region = col / RegionCols;
    int width;
    generated++;
    if (latch[region][col%RegionCols][row]) begin
      suppressed++;
      return;
    end
    item.col = col % RegionCols;
    item.row = row;
    item.stamp = stamp;
    item.tot = rng.below(64);
    item.eligible = when + 1 + item.tot / 8 + rng.below(skew_max + 1);
    item.fired = when;
    item.held_back = 1'b0;
    if (allow_late && late_fraction > 0.0 && rng.chance(late_fraction)) begin
      item.eligible += longint'(rng.range(51, 140)) * BinCycles;
      item.held_back = 1'b1;
      delayed_late++;
    end
    pool[region].push_back(item);
    width = 3 + item.tot / 8;
    raise_line(col, when + 1, width - 1);
  endfunction

  // Raises a column line from cycle at for width cycles, or stretches the pulse it is in. A pulse
  // that is still running or waiting to start is merged with the new one, because one line keeps a
  // single pulse and a later start would cut the running one short. A line that fell in the cycle
  // before would be low for a single cycle, which the chip may miss, so the rise then waits one
  // cycle more.
  function automatic void raise_line(int col, longint at, int width);
    if (col_or_until[col] >= at || col_or_until[col] > cycle) begin
      if (col_or_fell[col] == at - 1) at++;
      if (col_or_from[col] > at) col_or_from[col] = at;
      if (col_or_until[col] < at + width) col_or_until[col] = at + width;
    end else begin
      if (col_or_until[col] == at - 1) at++;
      col_or_fell[col]  = col_or_until[col];
      col_or_from[col]  = at;
      col_or_until[col] = at + width;
    end
  endfunction

  function automatic void make_cluster(int size, int center_col, int center_row, real spread_col,
                                       real spread_row);
    bit taken[int];
    int in_region[NumRegions] = '{default: 0};
    int tries = 0;
    bit limited = 1'b0;

    // Hits still waiting count toward the limit, and so does half the age of the oldest of them,
    // because the new hits can pass it in row order. Two clusters close in time would otherwise keep
    // one region's oldest hit waiting for more than 1 us.
    for (int r = 0; r < NumRegions; r++) begin
      longint oldest = cycle;
      foreach (pool[r][i])
      if (!pool[r][i].held_back) begin
        in_region[r]++;
        if (pool[r][i].fired < oldest) oldest = pool[r][i].fired;
      end
      in_region[r] += int'((cycle - oldest) / 2);
    end
    while (taken.size() < size && tries < 20 * size) begin
      int col = center_col + int'($floor(spread_col * rng.gaussian() + 0.5));
      int row = center_row + int'($floor(spread_row * rng.gaussian() + 0.5));
      tries++;
      if (col < 0 || col >= NumCols || row < 0 || row >= NumRows || taken.exists(
              col * NumRows + row
          ))
        continue;

      // Draws into a region that holds the limit are repeated like off-chip draws. Without the limit a
      // wide cluster at the chip edge puts about 200 hits into the edge region, more than its port
      // can deliver within 1 us.
      if (in_region[col/RegionCols] >= ClusterRegionLimit) begin
        limited = 1'b1;
        continue;
      end
      in_region[col/RegionCols]++;
      taken[col*NumRows+row] = 1'b1;
      fire(col, row, int'(gray_last), cycle + rng.below(BinCycles - bin_phase), 1'b1);
    end
    if (limited) clusters_limited++;
  endfunction

  function automatic int pick(int region);
    int best = -1;
    foreach (pool[region][i])
    if (pool[region][i].eligible <= cycle &&
          (best < 0 || pool[region][i].row < pool[region][best].row ||
           (pool[region][i].row == pool[region][best].row && pool[region][i].col < pool[region][best].col)))
      best = i;
    return best;
  endfunction

  // Takes an unexpected update as a golden change by the chip where that is allowed.
  function automatic void adopt_golden(int region, int col);
    int global_col = region * RegionCols + col;
    logic [NumRows-1:0] added = shadow[region] & ~golden[region][col];
    logic [NumRows-1:0] removed = golden[region][col] & ~shadow[region];
    if (rewrite_allowed.exists(global_col) && shadow[region] == rewrite_allowed[global_col]) begin
      rewrite_allowed.delete(global_col);
    end else if (census_adopt && removed == 0) begin
      for (int row = 0; row < NumRows; row++)
      if (added[row]) census_masked.push_back(global_col * NumRows + row);
    end else begin
      fail("chain", cycle - 1, $sformatf(
           "region %0d column %0d loaded with a value that is not golden", region, col));
      return;
    end
    store_golden(region, col, shadow[region]);
  endfunction

  // CLOCKED BEHAVIOUR
  always @(posedge clk_i) begin
    cycle++;
    if (bin_gray_i != gray_last) bin_phase = 0;
    else if (bin_phase < BinCycles - 1) bin_phase++;
    gray_last = bin_gray_i;

    // background, hot pixels, clusters
    if (background_rate > 0.0) begin
      automatic int count = rng.poisson(background_rate);
      repeat (count)
      fire(rng.below(NumCols), rng.below(NumRows), int'(bin_gray_i), cycle - 1, 1'b1);
    end
    foreach (hot[i])
    if (rng.chance(hot[i].rate)) fire(hot[i].col, hot[i].row, int'(bin_gray_i), cycle - 1, 1'b1);
    if (noisy_rate > 0.0) begin
      automatic int count = rng.poisson(noisy_rate);
      repeat (count) begin
        automatic hot_pixel_t pixel = noisy[rng.below(noisy.size())];
        fire(pixel.col, pixel.row, int'(bin_gray_i), cycle - 1, 1'b1);
      end
    end
    while (cluster_requests.size() >= 5) begin
      automatic int  size = cluster_requests.pop_front();
      automatic int  col = cluster_requests.pop_front();
      automatic int  row = cluster_requests.pop_front();
      automatic real spread_col = real'(cluster_requests.pop_front()) / 1000.0;
      automatic real spread_row = real'(cluster_requests.pop_front()) / 1000.0;
      make_cluster(size, col, row, spread_col, spread_row);
    end

    // region ports
    for (int r = 0; r < NumRegions; r++) begin
      if (presenting[r] && hit_ready_i[r]) begin
        presenting[r] = 1'b0;
        delivered++;
        if (!shown_directed[r] && !shown[r].held_back) begin
          if (cycle - 1 - shown[r].fired > readout_worst)
            readout_worst = cycle - 1 - shown[r].fired;
          if (cycle - 1 - shown[r].fired > ReadoutLimit) readout_slow++;
        end
        if (shown_directed[r] && shown_at[r] != cycle - 1) begin
          directed_late++;
          fail("matrix", cycle - 1, $sformatf(
               "directed hit of region %0d sent %0d cycles late", r, cycle - 1 - shown_at[r]));
        end
      end
      if (!presenting[r]) begin
        if (directed[r].size() > 0 && directed[r][0].at <= cycle) begin
          automatic directed_hit_t item = directed[r].pop_front();
          shown[r] = item.hit;
          shown_directed[r] = item.exact;
          shown_at[r] = item.at;
          presenting[r] = 1'b1;
        end else if (!rng.chance(idle_fraction)) begin
          automatic int best = pick(r);
          if (best >= 0) begin
            shown[r] = pool[r][best];
            pool[r].delete(best);
            shown_directed[r] = 1'b0;
            presenting[r] = 1'b1;
          end
        end
      end
      hit_valid_o[r] <= presenting[r];
      if (presenting[r])
        hit_o[r] <= '{
            col: ColW'(shown[r].col),
            row: RowW'(shown[r].row),
            bin_gray: BinW'(shown[r].stamp),
            tot: TotW'(shown[r].tot)
        };
      else hit_o[r] <= port_hit_t'(idle_rng.next());
    end

    // column fast-OR lines
    for (int c = 0; c < NumCols; c++)
      col_or_o[c] <= cycle >= col_or_from[c] && cycle < col_or_until[c];

    // configuration chains
    for (int r = 0; r < NumRegions && cycle > 2; r++) begin
      automatic int col = int'(cfg_col_i[r]);
      automatic int strobes = int'(cfg_capture_i[r]) + int'(cfg_shift_i[r]) + int'(cfg_update_i[r]);
      if (in_reset_i) begin
        in_step[r] = 1'b0;
        if (strobes != 0)
          fail("chain", cycle - 1, $sformatf("region %0d chain strobe in reset", r));
        continue;
      end
      if (strobes > 1)
        fail("chain", cycle - 1, $sformatf("region %0d has %0d chain strobes at once", r, strobes));
      if (in_step[r] && shifts[r] < ChainShifts && col != step_col[r])
        fail("chain", cycle - 1, $sformatf("region %0d column select moved during a step", r));
      if (cfg_capture_i[r]) begin
        shadow[r] <= latch[r][col];
        in_step[r]  = 1'b1;
        step_col[r] = col;
        shifts[r]   = 0;
      end else if (cfg_shift_i[r]) begin
        shadow[r] <= {cfg_data_i[r], shadow[r][NumRows-1:ChainW]};
        if (!in_step[r])
          fail("chain", cycle - 1, $sformatf("region %0d shifts without a capture", r));
        shifts[r]++;
      end else if (cfg_update_i[r]) begin
        chain_updates++;
        if (!in_step[r] || shifts[r] != ChainShifts || col != step_col[r])
          fail("chain", cycle - 1, $sformatf("region %0d update after %0d shifts", r, shifts[r]));
        // A step that overlapped a host write may load old words, so the column must then reach
        // the golden value within 8 us of its last change.
        if (shadow[r] != golden[r][col]) begin
          if (recently_golden(r, col, shadow[r])) begin
            mixed_updates++;
            if (!stale.exists(r * RegionCols + col)) stale[r*RegionCols+col] = cycle;
          end else begin
            adopt_golden(r, col);
          end
        end
        latch[r][col] = shadow[r];
        in_step[r] = 1'b0;
      end
    end

    // latch upsets and their repair
    if (upset_rate > 0.0 && active_i && rng.chance(upset_rate))
      upset(rng.below(NumCols), rng.below(NumRows));
    if (!active_i) begin
      upsets.delete();
      stale.delete();
    end
    begin
      automatic int settled[$];
      foreach (stale[key]) begin
        automatic int region = key / RegionCols;
        automatic int col = key % RegionCols;
        automatic longint since = stale[key] > golden_changed[region][col] ?
            stale[key] : golden_changed[region][col];
        if (latch[region][col] == golden[region][col]) begin
          if (cycle - stale[key] > stale_worst) stale_worst = cycle - stale[key];
          settled.push_back(key);
        end else if (cycle - since > RepairLimit) begin
          fail("chain", cycle, $sformatf(
               "region %0d column %0d differs from the golden mask 8 us after its last load and change",
               region, col));
          settled.push_back(key);
        end
      end
      foreach (settled[i]) stale.delete(settled[i]);
    end
    for (int i = 0; i < upsets.size(); i++) begin
      automatic upset_t item = upsets[i];
      if (latch[item.region][item.col][item.row] == golden[item.region][item.col][item.row]) begin
        upsets_repaired++;
        if (cycle - item.cycle > repair_worst) repair_worst = cycle - item.cycle;
        upsets.delete(i);
        i--;
      end else if (cycle - item.cycle > RepairLimit) begin
        fail("chain", cycle, $sformatf(
             "latch upset of column %0d row %0d not repaired within 8 us",
             item.region * RegionCols + item.col,
             item.row
             ));
        upsets.delete(i);
        i--;
      end
    end
  end

  // The chain data are defined only in a shift cycle, so any other cycle shows random bits.
  logic [NumRegions-1:0][ChainW-1:0] chain_idle;

  always @(posedge clk_i)
    for (int r = 0; r < NumRegions; r++)
      chain_idle[r] <= ChainW'(idle_rng.next());

  for (genvar r = 0; r < NumRegions; r++) begin : gen_chain_data
    assign cfg_data_o[r] = cfg_shift_i[r] ? shadow[r][ChainW-1:0] : chain_idle[r];
  end

  function automatic void report();
    $display(
        "  matrix: %0d hits fired, %0d suppressed by latches, %0d delivered, %0d held back past the late limit",
        generated, suppressed, delivered, delayed_late);
    $display(
        "  readout: worst delay %0d cycles, %0d hits later than 1 us without being held back, %0d clusters held to %0d hits per region",
        readout_worst, readout_slow, clusters_limited, ClusterRegionLimit);
    $display("  latches: %0d upsets injected, %0d repaired (worst %0d cycles), %0d chain updates",
             upsets_injected, upsets_repaired, repair_worst, chain_updates);
    $display("  reloads: %0d loaded old golden words, golden column reached within %0d cycles",
             mixed_updates, stale_worst);
  endfunction

endmodule
