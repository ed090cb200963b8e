# Pallet-ROC digital periphery

Pallet-ROC is the digital periphery of a 256 x 256 pixel readout chip for a gamma-ray pair-conversion
telescope. It takes discriminator hits from eight region ports, keeps them for 128 time bins, matches
them to trigger accepts at a fixed latency and ships the hits of every trigger window as an event frame in
Reed-Solomon protected blocks on a 320 Mb/s link. It runs on one 400 MHz clock and targets ASAP7.

```
  region ports x8 ──► plt_cap x8 ──► plt_buf x8 ──► plt_match ──► plt_frame ──► link
  (col,row,bin,ToT)    Gray decode     hit SRAM       trigger queue   derandomizer   marker + 59 words
                       mask check      bin lists      window read     RS(255,239)    + 4 parity
                          │   ▲        holds          column sort
                          ▼   │                          ▲
  config chains x8 ◄── plt_mask ◄── census tap       accept │
                       golden mask, SEC-DED,             plt_trig ◄── col_or_i, layer_or_i, accept_i
                       sweep, scrub, census              fast-OR, coincidence, latency
  APB4 ◄──────────────► plt_ctl: registers, triplicated configuration, counters, irq_o
                        plt_timebase: bin counter, bin_gray_o, sync
```

## Features

- Eight region ports at one hit per two cycles each, Gray time stamps, late-hit detection in the cycle
  that writes the hit list, and a quarantine of at least the 1 us delivery limit after sync and reset,
  so that no old stamp is stored as new.
- Per region a 256-hit SRAM with 128 bin lists, a free list with one-step splicing at expiry, and 8 hold
  entries that keep bins still needed by pending events beyond the 2.56 us horizon.
- A list walker per region that queues the next request while its stream drains, answers an empty bin in
  2 cycles and streams one hit per cycle, with requests prefetched per region, so an empty W = 8 event is
  read in 79 cycles.
- A 16-entry trigger queue with 16 skipped-event records and 16 spare records, so that every accept gets
  exactly one frame with the right event number across syncs, window extraction across all regions, a
  double-buffered column sorter, and frames in bin, column and arrival order, with truncated and late
  flags per bin.
- A 2,048-word derandomizer with busy at three quarters, and fixed 64-word link blocks (marker, 59 data
  words, 4 parity words) coded RS(255,239) over GF(2^8) with x^8+x^4+x^3+x^2+1.
- A fast-OR of 256 masked columns with a hot-column throttle, and in master mode a 16-layer coincidence
  with stretch, dead time, vetoes and an accept at exactly 8L cycles.
- A golden pixel mask with SEC-DED, scrub, a latch sweep with immediate reloads, and a noise census that
  checks every hit against its own bin's trigger coverage and masks hot pixels on its own.
- APB4 registers with triplicated configuration, each copy reloaded and written from its own voter, and
  32-bit saturating counters.

The specification is in two documents in `doc`, the Pallet-ROC interface specification and Registers.
The Top-level test plan and the Design review are there too, and the C register header is in `sw`.

## Build and test

The test command, which CI runs through `.ci/run`, is

```
make -j"$(nproc)" lint elab test formal mutants coverage
```

It needs Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with bitwuzla, Python 3 with `venv`, and
a C++ compiler. Where ccache is installed, the unit and top-level simulations compile through it, with
the cache in `build/ccache`, and `.ci/run` installs it. Mutant rows compile only what their changed line
touches, after the unit simulations have filled the cache, and the top-level rows compile at `-O0`. The
top-level testbench writes each chip output in every cycle where it changes with `+port_log=<file>`, so
that two RTL versions can be compared cycle by cycle on the same stimulus. `make` creates a Python
virtual environment in `build/venv` with reedsolo and galois, which check the link code.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make test` | every unit test in `dv/unit` and every top-level test in `dv/top/tests.txt` |
| `make unit-<name>` | one unit test |
| `make top` | the top-level tests |
| `make formal` | the buffer ownership and frame order proofs |
| `make formal-long` | the frame order proof at 26 cycles, outside CI |
| `make mutants` | the mutant table in `mutants/table.csv`, each row against its unit test |
| `make mutants-top` | each mutant against its top-level test, outside CI |
| `make mutants-equiv` | the equivalence proofs of the waived mutants, outside CI |
| `make coverage` | line, branch and cover-point coverage of the RTL over all tests |
| `make target3-full` | target 3 over all 256 columns, outside CI |
| `make synth` | ASAP7 synthesis of the full design, outside CI |
| `make pnr` | layout of every unit, outside CI (`PNR_UNIT=<module>` for one) |
| `make gate-x` | the netlist of `make synth` started from unknown state in Icarus, outside CI |
| `make gate-cells` | the cell models made from the ASAP7 Liberty files against the stock models, for every cell type of the netlist, in Icarus, outside CI |
| `make gate-test` | the `smoke` and `random_traffic` tests under the top-level testbench on the netlist of `make synth`, and `smoke` with one configuration copy upset, outside CI |

## Measured results

Every figure below was measured by the make target named with it. The targets are the figures of the
requirements.

| Target | Required | Measured | Make target |
|---|---|---|---|
| 1. In-window hits in frames (20 Mhit/s Poisson, 300-hit clusters at 5 kHz, triggers at 20 kHz) | at least 99.9 %, every missing hit in a flagged bin | 100 % in each of `target1` (1,217 hits, 4 clusters in windows, L = 50, W = 4), `target1_mid` (1,530 hits, 5 clusters, L = 75, W = 6) and `target1_l100_w8` (3,079 hits, 10 clusters), with accepts on `accept_i` | `make top` |
| 1, accepts from the coincidence logic in master mode | as above | 100 % in `target1_master` (1,602 hits, 5 clusters, L = 100, W = 8) and `target1_master_mid` (3,357 hits, 11 clusters, L = 75, W = 6), every accept exactly 8L cycles after its completing edge | `make top` |
| 1, accepts in bursts of 4 at the minimum spacing, L = 100, W = 8 | as above | 1,296 of 1,298 hits (99.85 %), 1 of 288 window bins flagged truncated and both missing hits in it, all 64 hold entries in use, 1 cluster in a window | `make top-burst_l100_w8` |
| 1, two bursts of 4 at the minimum spacing 64 cycles apart, a 300-hit cluster in the first burst's windows, L = 100, W = 8 | as above | 9,714 of 9,821 hits (98.91 %) over eight rounds, 266 of 512 window bins flagged truncated, every missing hit in them, all 64 hold entries in use. Missed, see known issues | `make top-burst_pair_l100_w8` |
| 2. Accept latency after the coincidence | exactly 8L cycles | offset from 8L: minimum 0, maximum 0 cycles over 8,538 master accepts, L from 25 to 100 | `make unit-trig` |
| 3. Census with 1 % of pixels noisy at 100 kHz, the rest at 1 Hz | at least 99 % of noisy pixels masked within three sweeps, no quiet pixel masked | 655 of 655 noisy pixels masked, 0 of 64,881 quiet pixels masked, all 256 columns over three sweeps (dwell 2,500 bins, threshold 1), about 6 minutes | `make target3-full` |
| 3, first 64 columns (in CI) | as above | 166 of 166 noisy pixels masked, 0 of 64,881 quiet pixels masked | `make unit-mask` |
| 3, census under target-1 traffic with 1 % noisy pixels and clusters in the watched column | no quiet pixel masked | 0 of 2,282 quiet pixels of the watched columns masked, 17 of 17 pixels that must be masked masked, 5 left open near dwell edges | `make top-census_top` |
| 4. Repair of a single mask latch upset | within 8 us | worst 1,121 cycles (2.8 us) over 400 upsets, 2,205 cycles (5.5 us) with the host rewriting one column without pause | `make unit-mask` |

| Extraction figure | Design figure | Measured | Make target |
|---|---|---|---|
| From the accept, 3 cycles after `accept_i` is first sampled high, to the reservation of the frame's trailer word in the derandomizer, event with no hits, L = 100, W = 8 | at most 100 cycles, no hold entry | 79 cycles, no hold entry | `make top-extract_timing` |
| As above, event with a 300-hit cluster in its oldest bin, L = 100, W = 8 | | 504 cycles | `make top-extract_timing` |
| Peak hold entries in use over the eight regions in `target1_l100_w8` | | 18 of 64 (8 per region) | `make top-target1_l100_w8` |
| Walker, quiet region | | 1.00 cycles per empty stream, status beat 2 cycles after the request, 1.00 hits per cycle, no idle cycle between queued streams | `make unit-buf` |

| Check | Result | Make target |
|---|---|---|
| Largest frame | 2,048 hits, trailer count 2,048, no bin flagged | `make top-trailer_count` |
| Event number wrap | after 65,532 vetoed edges, frames numbered 65,532 to 65,535, then 0 to 3 | `make top-event_wrap` |
| Repeat limit | none of 65,535 repeats vetoed, the next accept takes the last spare record, the two after it are vetoed | `make top-repeat_limit` |
| Census stop while a column is masked | stops from 40 cycles before to 40 after the first log entry leave 0 to 6 golden words written, each whole and logged | `make top-census_stop_mask` |
| Census log depth | 16 of 16 pixels logged without overflow, 16 of 20 logged with overflow and its interrupt | `make top-census_log_depth` |
| Census threshold at the top of its range | at threshold 255, pixels with 256, 260 and 520 counted hits masked, logged and reloaded and one with 255 left alone, and at 254 the same for 255 and 254 hits | `make unit-mask`, `make top-census_threshold` |
| W of a master accept | taken in the first cycle of `accept_o` in all 32 accepts with a W write between the coincidence and `accept_o` | `make top-master_write_order` |
| Top-level stimulus at the ranges of the specification: `accept_i` 2 to 40 cycles high, `sync_i` 2 to 6, `layer_or_i` and `col_or_i` at least 2 cycles high and low (single-cycle column pulses only in `fastor_pulse`), random `ext_busy_i` in slave mode, random values on idle host, matrix and chain inputs, asynchronous resets of 1 cycle and up | 59 of 59 pass at their own seeds on the final tree. Earlier, with 55 tests, 53 passed at seed 3000 + line after two testbench faults were fixed (`event_wrap` and `repeat_limit` not run there) | `make top` |
| Seed sweep of the 53 top-level tests of that time at seeds 1000 + line and 2000 + line of `dv/top/tests.txt` | 104 of 106 runs passed; both failures were testbench faults (two clusters close in time overloaded one region in `census_top`, too few coincidences drawn in `target1_master_mid`), fixed, and both runs pass since | the `make top` simulator, each test with its seed replaced |
| Seed sweep of all 55 top-level tests at seeds 3000 + line and 4000 + line of `dv/top/tests.txt` | 110 of 110 runs passed, with the stimulus before it was widened. At seed 4020 `target1_l100_w8` used all 64 hold entries at its peak and put 3,419 of 3,419 hits in frames with no bin truncated, and at seed 3024 `target1_master_mid` drew no cluster into any window (23 in-window hits) | `make top TOP_LIST=<list>`, each line of `dv/top/tests.txt` with its seed replaced |
| Host writes to one column back to back with its reloads running | latches equal the golden column within 8 us of each round, at seeds 175, 1054 and 2054 | `make top-mask_write_burst` |
| Line and branch coverage of the RTL | 99.8 % (1,047 of 1,049 points), every cover property hit | `make coverage` |
| Exclusive list ownership of the hit buffer at 16 entries and 8 bins (2 hold entries, 3-bin hold time-out, walker cut free apart from its release gating), with per-entry owner and rank checks against heads, tails, counts and next pointers | no violation within 8 cycles from reset (bounded, about 2 minutes), and a cover task shows that the bound reaches a full hold table, a time-out on a move and a release, but not an empty free list | `make formal` |
| Frame order: one frame item per accept, in accept order, with its own event number, and E and W where it heads the item, across the trigger queue, the skip records, syncs and vetoed accept edges, at 4 entries and 2 skip records | no violation within 24 cycles from reset (bounded), about 7 minutes on a loaded machine, and a cover task at 26 cycles reaches a sync with events queued, a vetoed edge, and finished items of accepts after each | `make formal` |
| Frame order as above, at the first bound that reaches a frame after a vetoed edge | no violation within 26 cycles from reset (bounded), 21 minutes | `make formal-long` |
| Mutants (105 one-line faults on 31 RTL files, 40 control, 40 data and 25 reset, `mutants/table.csv`, deliberate test bugs applied to copies) | 93 killed by the test named in their row, 10 proved equivalent (`make mutants-equiv`), 2 equivalent by reading (M58, M59); rows that do not build or whose lines are gone are in `mutants/removed.csv` | `make mutants` |
| Mutants at the top level, 18 control and data rows, one per unit file (deliberate test bugs applied to copies) | 18 killed: 8 first by an RTL assertion, 9 by a testbench check and 1 by the cycle watchdog alone. With the RTL assertions removed in a copy, the 8 are still killed by a check at the ports | `make mutants-top MUTANT_IDS="M02 M05 M07 M11 M17 M23 M25 M26 M27 M31 M37 M43 M64 M83 M86 M91 M93 M106"` |

The figures of `make top` come from short runs of 1,200 to 3,400 in-window hits each, which cannot resolve
99.9 % alone. The long run `make top TOP_LIST=dv/top/long_tests.txt` (`target1_long`, 10 ms of chip time)
gives 13,287 of 13,287 in-window hits in its 197 frames, with 42 clusters in windows, no bin flagged, at
most 24 of 64 hold entries in use and all 370 link blocks decoded.
Coverage is Verilator line coverage, which counts the branches of `if` and `case` but does not instrument
continuous assignments, so the figure overstates how much combinational logic the tests exercise.

## Layout and synthesis

`make synth` takes the full design through the flow's synthesis with the slang frontend and
`SYNTH_ARGS = -noabc`. The hook `syn/hierarchy.tcl` maps instances with equal bodies onto one module and
keeps every unit (`plt_timebase`, `plt_cap`, `plt_buf`, `plt_match`, `plt_frame`, `plt_mask`, `plt_trig`,
`plt_ctl`) and, inside them, `plt_mask_bank`, `plt_mask_sweep` and the configuration voters `plt_tmr_vote`
as instances. The netlist so has the unit boundaries of the unit layouts, each region unit is synthesized
once, and the three voters of every configuration bit stay apart. `syn/sta.tcl` then reads the flow's
reports and checks that each of the 369 configuration bits keeps three flops, each reloaded only through
its own voter, with no net shared between the three paths. The figures below and the netlist tests are
from the final RTL. The synth stage reads the asynchronous bounds back from the SDC but times them only
in the unit layouts.

| Figure | `make synth` |
|---|---|
| Cells | 640,574 |
| Flops | 75,058 |
| RAM macros | 19 |
| Area | 93,325 um^2 |
| Worst setup slack before placement, WC / BC, with 100 ps uncertainty | +940 ps / +1,539 ps |
| Configuration bits without three flops, voters and reload paths | 0 of 369 |
| Boundary nets that no unit layout bounds | 0 of 2,300 |
| Kept unit instances with cells | 22 of 22 |
| Run time and peak memory | 11 minutes of CPU in synthesis (13 minutes of wall time in all), 2 minutes for the checks, 5.2 GB |

`syn/sta.tcl` also checks every net between two units against the port budgets of the unit layouts (600
ps input and 600 ps output delay). A unit run times the part of a boundary path in its own unit against
the other unit's budget, so the run of the receiving unit bounds the whole path when the part in the
driving unit is at most 600 ps, and the run of the driving unit bounds it when the part in the receiving
unit is at most 600 ps. The check takes both parts at each load past the boundary, counts the delay of
the cell that drives the net in the receiving part (the driving unit's run saw only the port load of the
SDC), and fails on a net that meets neither budget. Where a path starts or ends in the glue of `plt_top`,
the part in the unit must fit alone. This covers setup to data pins at both corners, before placement,
with ideal clocks and no wire delay. It does not cover hold, the skew between the trees of two units, the
wires between them, the input slew at the receiving unit, the resets or the asynchronous inputs. It also
does not bound the layouts themselves: a unit layout holds the part that passed here only to its own
budget of 1,800 ps, not to 600 ps. A load without a timed path passes only as an asynchronous set or
reset (63,945) or behind a constant (13: two AND3x1 inputs held at 0, the two inputs those gates block,
and the 9 copy flops of the top bit of the live age, which `plt_timebase` drives with a constant 0), and
any other fails. `busy_o`, which also feeds `plt_ctl`, is named as not checked.

On the final RTL no boundary net is over. The worst part in a driving unit is 844 ps (`accept_room_o` of
`plt_match` into `plt_trig`, 121 ps behind it), and the worst in a receiving unit 1,289 ps (the appends
from `plt_cap` into `plt_buf`, 112 ps before it). `plt_buf` and `plt_match` keep their own copy of the
time base, loaded from the next value that `plt_timebase` computes, so its fan-out starts at a local flop.
Before this, the time base passed through `plt_match` into `plt_buf` (`walk_req_valid`, 608 to 665 ps in
`plt_match` and 950 ps in `plt_buf`). The 54 top-level tests of that time give the same chip outputs in
every cycle on the RTL with and without the copies (port logs of `+port_log`, compared at the default
seeds).

The block is past 40,000 cells, so `make pnr` lays out each unit alone, one after another, at full size
and one instance each, from `syn/config.mk` and `syn/constraint.sdc`, with the stock OpenROAD flow at
2.5 ns and the WC and BC corners, and 100 ps setup and 20 ps hold uncertainty. `PNR_UNIT=<unit>` on the
command line lays out one unit. The target fails when a unit fails its sign-off or stops before it. The
ports are timed against a virtual clock whose source latency `syn/cts.tcl` sets, once the clock tree is
built and before timing is repaired, to the mean insertion delay of the unit's own tree at WC, so that a
unit-boundary path sees both ends on trees of equal depth, as in the assembled block. Hold is repaired to
0 ps, except in `plt_ctl` (50 ps to spare) and `plt_frame` (20 ps), set by `HOLD_SLACK_MARGIN`. The flow
reruns its stages when the RTL or the SDC changes, but not when `syn/config.mk`, `syn/cts.tcl`,
`syn/hierarchy.tcl` or `rtl/plt.f` does, so `make synth` and `make pnr` remove a flow folder with a result
older than one of these and start it again. The glue of `plt_top` (the reset synchronizer and the gates
that gather the interrupt events) lies in no unit and is not laid out.

The sign-off step of `make pnr` (`syn/sta.tcl` on the final database) measures the routed tree again in
each corner and times that corner with the mean early and late clock arrival at the register clock pins
as the port clock latency. One figure at WC would judge output hold at BC against a capture up to 172 ps
late and input hold against a launch as late, which hid input hold margins of 10 to 31 ps behind figures
of 79 to 192 ps. The step reads the clock period, the uncertainty, the port delays, and the bounds and
hold cuts of the asynchronous inputs back from the final SDC and fails when one is missing or off or
when the SDC holds any other command (a derate or an uncertainty between two clocks, for example), runs
`check_setup` and fails on any finding other than pins behind a constant, and counts unrouted nets,
drivers whose extracted wire misses a load (open), DRC violations against the router's report, and the
supply grids. The slacks below are from OpenSTA on the final database at the per-corner latency.

Each asynchronous input is bounded to its first synchronizer flop by a max delay that ignores clock
latency, so that the delay from the pin to the flop, setup time included, is at most one period less the
setup uncertainty (2,400 ps) in each corner. Lines that change together at the pins are so sampled at most
one cycle apart. Hold on these paths is cut, because the second flop absorbs a metastable first one. The
sign-off fails unless every asynchronous input starts a path timed by its bound. The worst slack of the
bounds is +2,311 ps at WC and +2,360 ps at BC in `plt_trig` (274 paths, `col_or_i[223]`), and +2,353 ps
and +2,377 ps in `plt_timebase` (`sync_i`).

| Unit | Cells | Area (um^2) | Port clock latency, WC / BC (ps) | WC setup / hold (ps) | BC setup / hold (ps) | DRC | Unrouted / open | Make target |
|---|---|---|---|---|---|---|---|---|
| `plt_timebase` | 394 | 51 | 84.8 / 42.6 | +618 / +38 | +935 / +11 | 0 | 0 / 0 | `make pnr`, `make pnr PNR_UNIT=plt_timebase` |
| `plt_cap` | 582 | 86 | 117.8 / 54.3 | +1,089 / +18 | +1,150 / +22 | 0 | 0 / 0 | `make pnr`, `make pnr PNR_UNIT=plt_cap` |
| `plt_buf` | 62,008 | 7,995 | 337.6 / 202.9 | +66 / +26 | +918 / +19 | 0 | 0 / 0 | `make pnr` |
| `plt_trig` | 25,824 | 3,667 | 201.4 / 122.4 | +574 / +20 | +1,109 / +4 | 0 | 0 / 0 | `make pnr` |
| `plt_match` | 84,937 placed | 11,514 | 466.1 at WC, clock-tree step | +274.5 / +0.05, flow figures after global routing | | 12,823 at 90 % of the first routing pass, killed for memory | | `make pnr` (stopped) |
| `plt_frame` | 3,311 | 3,911 | 201.5 / 127.2 | +868 / +30 | +1,043 / +7 | 0 | 0 / 0 | `make pnr`, `make pnr PNR_UNIT=plt_frame` |
| `plt_mask` | 55,895 | 12,416 | 340.5 / 207.5 | +211 / +62 | +951 / +16 | 0 | 0 / 0 | `make pnr`, at an earlier commit, see below |
| `plt_ctl` | 21,156 | 2,387 | 181.4 / 101.8 | +761 / +32 | +1,110 / +28 | 0 | 0 / 0 | `make pnr PNR_UNIT=plt_ctl NUM_CORES=8` |

We ran one plain `make pnr` on this 8-core, 24 GB machine, from a clean clone of the commit that gave
`plt_frame` its hold margin. The commits after it change the Makefile, the sign-off and a comment in
`syn/config.mk`, so its layouts read the final settings, and from `plt_buf` on their sign-off ran with the
final `syn/sta.tcl`. It passed `plt_timebase`, `plt_cap`, `plt_buf`, `plt_trig` and `plt_frame`, and
`plt_match` stopped in detailed routing, killed for memory (below). We stopped the run when it had
started `plt_mask`. The rows of `plt_timebase`, `plt_cap` and `plt_frame` were measured again with
`make pnr PNR_UNIT=<unit>` on the final tree, with the same figures. `plt_ctl` was laid out alone on the
final tree on 8 threads (1,597 + 690 hold buffers with its 50 ps margin, detailed routing in 14 minutes
at a peak of 8.2 GB), and the triplication check passes there with all 369 configuration bits kept
apart. `plt_mask` was not laid out again after the last change, which leaves its RTL, SDC and settings as
they were. Its row is from a plain `make pnr` of 461482f from a clean checkout on another 8-core machine
with the same flow. That run gave the same rows as the table for `plt_timebase`, `plt_cap`, `plt_buf`,
`plt_trig` and `plt_ctl`, ended `plt_frame` at -3 ps of hold at BC before its hold margin, and passed
`plt_match` (+254 / +21 ps at WC, +1,077 / +16 ps at BC), whose router fitted there. The `plt_mask` row
was not checked with the sign-off's test for SDC commands it does not read, which came later.

`plt_frame` had missed hold at BC by 2.6 ps when it was repaired to 0 ps, from `read_addr_q[3]` into the
address of the derandomizer macro, a path between its own flop and macro that the port clock does not
touch. Detailed routing had taken that margin after the repair against global routing. With 20 ps to
spare it takes 89 hold buffers after the clock tree and 193 after global routing, and it routes in
18 minutes at a peak of 3.7 GB. The worst hold path at BC is now `seal_word_q[5]` into the write data of
the macro (+7 ps), and at WC `rst_ni` into an output flop (+30 ps). An earlier run with 50 ps to spare
stopped at the resizer's buffer limit after 1,049 hold buffers, as the first run of `plt_trig` did with
50 ps (5,123 hold buffers, design review P6).

`plt_buf` is placed at a target density of 0.45. Its clock-tree step added 111 hold buffers and global
routing 183, with no overflow. Detailed routing went from 21,603 violations after its first pass to
3,757, 2,602, 22, 1, 1 and 0, in 2 hours 10 minutes on 4 threads with a peak of 20.9 GB. At the routed
tree of each corner the worst setup path is `append_i` into the slot table (+66 ps) and the worst hold
paths are `tb_next_i` into the time base copy at WC (+26 ps) and `append_i` into the write data of the
hit RAM at BC (+19 ps). At the clock-tree figure of 435.3 ps, from placement parasitics, the flow's own
figures end at -31 ps of setup at WC and -53 ps of hold at BC, so `plt_buf` passes only at the routed
tree. `plt_trig` took 283 + 858 hold buffers and routed to no violation in four passes, 30 minutes at a
peak of 9.2 GB.

`plt_match` does not fit this machine's memory as one unit. Its clock-tree step added 1,839 hold buffers
and global routing 1,250, and after global routing the flow's own worst figures were +274.5 ps of setup
and +0.05 ps of hold at the clock-tree latency of 466.1 ps. Detailed routing then grew to 24.3 GB in 54
minutes on 4 threads and was killed by the kernel at 90 % of its first pass, with 12,823 violations
left. The `plt_frame` layout ran beside it for about its first 15 minutes and had ended about 40 minutes
before the kill. The router's memory follows the pins and the die area of a unit, not its thread count or
placement density, and the second pass adds up to 10 %. `plt_match` so needs a machine with 32 GB, or a
layout in parts (`plt_sort`, `plt_match_queue`, `plt_match_fetch`, `plt_match_write` and the rest), which
the block's size allows.

Each large unit needs the machine to itself. An earlier run of `plt_buf` at density 0.55 was stopped past
22 GB in its second pass.

### Netlist tests

`make gate-x` passes on the netlist of `make synth` of the final RTL. Started from unknown state in
Icarus, the netlist leaves reset with every ready, valid, busy, accept, irq and chain control output
known, and they stay known for the 426 cycles checked (4.5 minutes, 7.2 GB). On a netlist
before an earlier control fix it failed, because `cfg_data_o` was not low in reset.

`make gate-test` passes on the same netlist. `smoke` runs its 5,158 cycles (12 hits, one accept and one
frame) with no error. `random_traffic` runs 163,256 cycles with 8,822 hits, 13 accepts and 13 frames,
and puts all 623 in-window hits in frames with no bin flagged. Both links decode with reedsolo. With
copy 1 of configuration bit 368 upset at clock edge 1000 in a second `smoke` run, the copies disagree for
one cycle, the only error is the one TMR correction that the counter check does not expect, and the link
still decodes. The whole target took 13 minutes with `VJOBS=2`, at a peak of 4.1 GB.

The whole netlist in one Verilator run had not been built after 60 minutes at 13.4 GB. The eight
`plt_buf` are one module, so it is built once as a Verilator library that the rest of the netlist links.
As a hierarchical block it also passed on an earlier netlist, but needed 9.4 GB, because the first
Verilator run keeps 3.5 GB while the blocks are built. The cell models are written by yosys from the
Liberty files, and Verilator reads them faster than the stock models (98 s against 148 s for `plt_buf`).
`make gate-cells` checks them against the stock models for all 69 cell types of the netlist, with every
input combination of the combinational cells and 4,000 random steps of each flop, including the
asynchronous set and reset of `DFFASRHQNx1`. All 7,259 checks agree.

## Known issues

Each line is a missed target, a weakness found by a test, a review or by reading the design, or a check
that is not run, with its reason.

- `make pnr` fails on this machine. `plt_match` does not fit its 24 GB as one unit, and its router was
  killed for memory at 24.3 GB in the first pass of detailed routing. Its best figures are those after
  global routing (+274.5 ps of setup and +0.05 ps of hold in the flow's own figures, at the clock-tree
  latency), and a run on another 8-core machine passed it. A layout in parts, which the block's size
  allows, or a machine with 32 GB is needed.
- No plain `make pnr` has run from start to end on the final tree. The plain run here was stopped when
  it reached `plt_mask`, which was not laid out again after the last change (its row is from the
  461482f run, and was not checked against SDC commands the sign-off does not read).
- `make pnr` counts the router's DRC violations. No DRC deck is run on the final layout.
- The unit list of `make pnr` and the kept modules of `syn/config.mk` are written apart, and nothing
  compares them. The sign-off does not read back the port load and driving cell of the SDC.
- The layouts repair timing against one port clock latency, the WC figure of the clock-tree step from
  placement parasitics, while the sign-off times each corner at its routed tree. `plt_buf` passes only
  at the routed tree, and at the clock-tree figure it ends at -31 ps of setup at WC and -53 ps of hold at
  BC. Input hold at BC is +22 ps in `plt_frame`, +24 ps in `plt_trig` and +19 ps in `plt_buf`. The mean
  arrival also hides the spread of the far unit's tree, whose earliest registers take from these margins.
- The boundary check of `make synth` reads the synthesized netlist. A unit layout holds the part of a
  path that passed there only to its own budget of 1,800 ps, so the check does not bound the layouts. A
  net that leaves a unit and comes back into it would not be seen, because the netlist is linked flat
  (`plt_top` has none), and `busy_o`, which also feeds `plt_ctl`, has a load in the block that the
  `plt_trig` run did not time.
- The top-level tests check `irq_o` in every cycle against a model of `IRQ_STATUS` and `IRQ_ENABLE`, but
  time only the busy, tmr and hit_overflow sources exactly. Skipped accepts, the end of the mask
  initialization, ECC double errors and the census sources are checked within a window, because the
  ports do not show their cycle. With `irq_o` planted one cycle late in a copy of the RTL, 18 of the 55
  tests fail (`make top`).
- The asynchronous inputs bounded to their synchronizers are named in both `syn/constraint.sdc` and
  `syn/sta.tcl`. The bound is given from the ports, so the check confirms that each input starts a bounded
  path but not that the path ends at a synchronizer flop. The bound of `rst_ni` at the top is never timed
  against a routed path, because `plt_top` is not laid out, and the skew between the trees of the first
  flops is covered only by the setup uncertainty. The open check sees the connectivity that extraction wrote into `6_final.spef`, so it
  cannot find an open that the extraction bridges.
- A voter gate cloned by the resizer in a later layout would take a name outside its voter instance, and
  the triplication check of `syn/sta.tcl` would count its bit as lost although the three paths are still
  apart. The `plt_ctl` layout has no such clone.
- A CI run from a clean clone took 64 minutes on two cores of an 8-core machine (`taskset -c 0,1`) beside
  layouts and other builds, with 123 minutes of CPU time, against 215 before the mutant builds shared a
  compiler cache. `make test` and `make coverage` build and run every test on two models and take about 76
  of those minutes, and `make mutants` about 36. On all 8 cores, with little else
  running, a clean clone (README aside) passed in 22 minutes with 155 minutes of CPU
  time. With the cluster checks and the widened stimulus, a clean clone passed in 45 minutes on four
  cores (`taskset -c 0-3`) beside two layouts, with 163 minutes of CPU time. It has not been measured on a
  quiet 2-core machine.
- The unbounded proof of buffer list conservation is a miss. k-induction (yices, bitwuzla, z3, boolector)
  and abc pdr stayed undecided in two attempts on the owner and rank checks, because the induction step
  needs sums over the counts of lists picked by a symbolic bin or hold index. The bounded run reaches 8
  cycles and does not reach an empty free list (18 cycles or more) or a walk of a full list, and each
  further step costs three to four times the last. The walker is cut free, so its reads, release timing
  and `expire_done` are checked only in simulation. The simulation twin (`make unit-proofs`) fails unless
  it reaches an empty free list, a full hold table, a time-out on a move and a release.
- The frame order proof in CI stops at 24 cycles, one short of the first frame after a vetoed edge, which
  only `make formal-long` reaches. It lets ticks fall in any cycle away from a sync and accepts come 2
  cycles apart where the specification guarantees 4, and it counts an accept in the cycle of a sync as
  after it, although the specification allows either order. Both proofs are bounded.
- A vetoed `accept_i` edge during a pending change from master to slave mode, which lasts until
  `accept_o` has been low for 16 cycles, takes no event number, so the tower must send a sync after a mode
  change before it relies on the chip's event numbers. An echo of `accept_o` first sampled on `accept_i`
  more than 17 cycles after the first cycle of `accept_o` is taken as a slave accept.
- Once the 16 spare skip records are used up (16 syncs or vetoed edges while the queue and the records
  stay full), accepts are vetoed and counted until an entry or a record is freed.
- A 300-hit cluster in the oldest window bin at L = 100, W = 8 takes 504 cycles to extract, so its bin
  still needs a hold entry, because the column sorter needs a region's whole stream before it drains it.
- A census hit that finds the 8-entry census queue full, or whose bin is not live, is dropped and counted
  in `STATUS.census_drops`, so heavy cluster traffic in the watched column can delay the masking of a
  noisy pixel there. A shower that lies in no trigger window is counted as noise.
- Accepts in bursts of 4 at the minimum spacing at L = 100, W = 8 miss the 99.9 % of target 1. A window
  bin takes a hold entry in every region that has not read it when it leaves the horizon, with or without
  hits there, so one burst whose windows hold a 300-hit cluster keeps all 8 entries of every region busy
  while its frames are read (up to 2,254 cycles), and loses 1 or 2 of its own 32 window bins. A second
  burst that starts less than about 1,984 cycles after the first finds no entry, and within 1,024 cycles
  31 or 32 of its 32 window bins are flagged truncated, so its frames carry almost no hits. Where a burst
  follows within a few tens of cycles the one that holds the cluster, the reads of the first frames can
  also take the cluster's bin past age 382, and a frame then loses all 8 bins. `burst_pair_l100_w8`
  (second burst 64 cycles after the first, eight rounds) puts 98.9 % of its in-window hits in frames at
  its own seed and 98.70 % to 99.42 % at eight other seeds, 98.48 % at worst over the spacings tried
  (second burst 512 cycles later, four rounds, `+burst_gap=512 +rounds=4`), and it fails below 98.7 %. The fraction hides how much
  is lost, because most in-window hits are cluster hits of the first burst, and the test bounds no count
  of truncated bins. `burst_l100_w8` (random bursts at 5 kHz) puts 99.85 % in frames at its own seed and
  99.76 % to 100 % at six other seeds. Every missing hit lies in a truncated bin in all of these runs.
- Each target-1 test fails unless at least half the clusters its length gives on average, and at least
  one, lie in windows of framed events. A run short of aimed clusters goes on in steps of 20,000 cycles
  while 100,000 cycles remain before its cycle limit, so its run time varies with the seed
  (`burst_l100_w8` ran 991,798 cycles at seed 3031). At the specified rates about 2 % of the seeds of the
  250,000-cycle tests and 3 % of those of `burst_l100_w8` would still fall short and fail (a Poisson
  estimate, not a run).
- `target1_master` used all 64 hold entries at its own seed and at seed 3023, with 2 bins flagged
  truncated there and no hit missing, and `target1_l100_w8` used all 64 at seed 4020 (18 at its own seed)
  with no bin truncated, so target 1 at L = 100, W = 8 has no hold margin at every seed.
- `accept_expiry`, `sync_traffic` and `sync_coinc` predict the bin of a cluster from the cycle after the
  one that requests it, so one cluster in eight lands a bin before the bin they aim at.
- The trailer hit count saturates at 4,095. A frame holds at most the 2,048 hits of the buffers, so the
  saturation is never reached (`trailer_count` runs a frame of 2,048 hits).
- The specification does not say which group size, stretch and layer enables apply to a layer edge
  sampled within a few cycles of a `COINC` or `CTRL` write. The design takes a coincidence whose
  completing edge was sampled 3 cycles before a group-size write takes effect under the new size.
  `coinc_write` therefore keeps its random edges at least 10 cycles before each write, and its fixed
  rounds follow the cases of the specification. Its rounds that write the stretch pass on the RTL
  before the edge rule too, so only the group-size and layer-enable rounds show that rule.
- `fast_or_o` has no minimum low time. Pulses of two columns that leave a one-cycle gap can merge into
  one pulse at the tower's 2-cycle input rule.
- `CENSUS.dwell` = 0 acts as 1 and `THROTTLE.interval` = 0 acts as 1 cycle. The register document gives
  no meaning to 0 in either field.
- Two upsets in two copies of one configuration bit in the same cycle install the wrong value, counted
  once. This is outside what triplication protects. A voter 0 glitch shows on the configuration output
  for its own cycle.
- `late_change_accept` can tell which side of a late-limit write an accept fell on only when W changes
  with it. With the late limit alone, an accept within 4 cycles of the write is judged with the lower
  limit. The specification bounds the read of an event from below only, so an accept that takes the lower
  limit but is read as late as the higher one would allow is not caught.
- Not run at the top level: counter saturation, because no register loads a counter and the fastest grows
  by at most 4 a cycle, so 0xFFFFFFFF takes at least 1.07 billion cycles, and a master accept due with
  no room, because the derandomizer would have to gain 512 words in about 635 cycles between the last
  coincidence and the first sync, which leaves the stimulus no margin.
- The top-level and `unit-ctl` builds waive MULTIDRIVEN on the three configuration copy flops, because
  Verilator counts the release of a forced flop as a second writer and the upset tests force them. In
  those two builds the waiver would also hide a second writer in the RTL, which `make lint` still finds.
- The matrix model adds no more cluster hits to a region once its waiting hits, plus half the age in
  cycles of the oldest of them, reach 160, so that every hit leaves the matrix within the 1 us the
  specification assumes. Without it, a cluster at the chip edge, or two clusters close in time in one
  region, would overload the region, which the testbench reports as invalid stimulus.
- In a reload that overlaps host mask writes, the matrix model accepts any value that each 32-bit golden
  word held in the last 200 cycles, and requires the golden column within 8 us of the later of the load
  and the last change, because the specification does not say when a reload reads its words.
  `mask_write_burst` does not count reloads per write (208 writes gave 65 to 74 reloads), because the
  specification does not say whether pending reloads of one column merge.
- The top-level model bounds the free buffer space and the hold table rather than modelling them, so in
  the stress tests most truncated flags are accepted.
- The mask unit test and the top-level counter tests reach into the bank RAM to plant ECC errors, and the
  unit tests of the buffer and match reach internal state for their checks.
- Coverage is line and branch coverage from Verilator, which does not instrument continuous assignments.
  Toggle and expression coverage are not run.
- Mutants M58 and M59 (the ECC double-error address of `plt_mask`) are equivalent by reading, not
  proved, because a miter of `plt_mask` with its bank RAMs was too large to finish. The proofs of M32 and
  M35 run at 16 entries, 8 slots and 2 hold entries.
- `make mutants-top` has been run on 23 of the 105 rows: M36, M67, the three rows of `plt_top`, and 18
  control and data rows drawn one per unit file (`plt_cap`, `plt_buf`, `plt_buf_walk`, `plt_match`,
  `plt_match_queue`, `plt_match_write`, `plt_match_fetch`, `plt_sort`, `plt_frame`, `plt_rs_enc`,
  `plt_mask`, `plt_mask_sweep`, `plt_census`, `plt_trig`, `plt_coinc`, `plt_ctl`, `plt_counters`,
  `plt_timebase`), all killed. M02, M07, M25, M91 and M106 first survived the test their row named, which
  does not run the feature their fault changes, and their rows now name one that does. The other rows,
  all reset rows among them, have not been run at the top level.
- M02 is caught at the top level only by `accept_expiry`, and M07 only by `census_control` and
  `census_stop_mask`, because the tests check that a column reaches the golden mask within 8 us, not
  that a census decision reloads it at once. The mutant rows have not been run again since the
  top-level tests drive `accept_i` high for 2 to 40 cycles.
- The top level runs no reset pulse between two clock edges, because the model sees reset only at the
  edges. The host keeps each test's own spacing of accesses, and `ext_busy_i` is random only in slave mode
  and in `layer_noise`.
- `plt_sync` has one mutant, `plt_tmr_vote` one, and `plt_gf256` and `plt_ram_1p` two each, because no
  further line of theirs matches an operator of the fixed list. The RAM macro wrappers get none.
- The `plt_rst_sync` assertions sample `rst_ni` at the clock edges, so they check nothing after a reset
  pulse that falls between two edges. The unit test of the synchronizers (`make unit-sync`) checks such
  pulses against its model.
