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
  that writes the hit list, and a quarantine after sync and reset so that no old stamp is stored as new.
- Per region a 256-hit SRAM with 128 bin lists, a free list with one-step splicing at expiry, and 8 hold
  entries that keep bins still needed by pending events beyond the 2.56 us horizon.
- A 16-entry trigger queue with skipped-event records, window extraction across all regions, a
  double-buffered column sorter, and frames in bin, column and arrival order, with truncated and late
  flags per bin.
- A 2,048-word derandomizer with busy at three quarters, and fixed 64-word link blocks (marker, 59 data
  words, 4 parity words) coded RS(255,239) over GF(2^8) with x^8+x^4+x^3+x^2+1.
- A fast-OR of 256 masked columns with a hot-column throttle, and in master mode a 16-layer coincidence
  with stretch, dead time, vetoes and an accept at exactly 8L cycles.
- A golden pixel mask with SEC-DED, scrub, a latch sweep with immediate reloads, and a noise census that
  masks hot pixels on its own.
- APB4 registers with triplicated configuration and 32-bit saturating counters.

The specification is in `doc/interface.rst` and `doc/registers.rst`, and the C register header is
`sw/plt_regs.h`.

## Build and test

The test command, which CI runs through `.ci/run`, is

```
make -j"$(nproc)" lint elab test formal mutants coverage
```

It needs Verilator 5, slang, Yosys with `read_slang`, Python 3 with `venv`, and a C++ compiler. `make`
creates a Python virtual environment in `build/venv` with reedsolo and galois, which check the link code.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make test` | every unit test in `dv/unit` and every top-level test in `dv/top/tests.txt` |
| `make unit-<name>` | one unit test |
| `make top` | the top-level tests |
| `make mutants` | the mutant table in `mutants/table.csv` |
| `make synth` | ASAP7 synthesis of the full design and static timing at the slow corner |
| `make pnr PNR_UNIT=<module>` | layout of one unit with the stock OpenROAD flow, from one config and SDC, because the whole block is past 40,000 cells |

## Measured results

Every figure below was measured by the make target named with it. The targets are the figures of the
requirements.

| Target | Required | Measured | Make target |
|---|---|---|---|
| 1. In-window hits in frames (20 Mhit/s Poisson, 300-hit clusters at 5 kHz, triggers at 20 kHz) | at least 99.9 %, every missing hit in a flagged bin | 100 % in each of `target1` (L = 50, W = 4), `target1_mid` and `target1_l100_w8`, 900 to 2,800 hits each | `make top` |
| 1, long run at L = 100, W = 8 (10 ms of chip time) | as above | 12,388 of 12,388 hits in 197 frames | `make top TOP_LIST=dv/top/long_tests.txt` |
| 2. Accept latency after the coincidence | exactly 8L cycles | offset from 8L: minimum 0, maximum 0 cycles over 7,242 accepts, L from 25 to 100 | `make unit-trig` |
| 3. Census with 1 % of pixels noisy at 100 kHz, the rest at 1 Hz | at least 99 % of noisy pixels masked within three sweeps, no quiet pixel masked | 152 of 152 noisy pixels masked, 0 of 64,881 quiet pixels masked (dwell 2,500 bins, threshold 1, census over columns 0 to 63) | `make unit-mask` |
| 4. Repair of a single mask latch upset | within 8 us | worst 1,121 cycles (2.8 us) over 400 upsets, 2,205 cycles (5.5 us) with the host rewriting one column without pause | `make unit-mask` |

| Check | Result | Make target |
|---|---|---|
| Line and branch coverage of the RTL | 99.3 % (877 of 883 points), every cover property hit | `make coverage` |
| List conservation of the hit buffer at 16 entries and 8 bins | proved by 1-step k-induction (unbounded) | `make formal` |
| Synthesis of the full design, slow corner, 2.5 ns, before placement | 613,142 cells, worst setup slack +1,102 ps, TNS 0 | `make synth` |
| Mutants (30 one-line faults, `mutants/table.csv`) | 28 killed, 2 waived with reasons in `mutants/waived.csv` | `make mutants` |

The census test of target 3 covers the first 64 columns to keep CI short. With the test parameter
`CensusSweepColumns` set to 256 it masked 655 of 655 noisy pixels and no quiet pixel, in a run outside CI.
Coverage is Verilator line coverage, which counts the branches of `if` and `case` but does not instrument
continuous assignments, so the figure overstates how much combinational logic the tests exercise.

## Known issues

Each line is a missed target, a weakness found by a test or by reading the design, or a check that is
not run, with its reason.

- Synthesis and timing of the full design: `make synth` maps it to 613,142 cells, 72,073 flops and 19
  RAM macros in about two hours, with a worst setup slack of +1,102 ps and no failing endpoint at the
  slow corner. That figure is taken before placement, without wires, so it is not a sign-off number.
  The worst paths run from the capture bin register into the buffers' next pointers through large
  fanout trees.
- All 369 configuration bits keep three flops and three separate voters after synthesis (checked by
  `make synth`). A register write loads every copy from voter 0 for the fields it does not change, so a
  glitch in voter 0 in that cycle reaches all three copies.
- Layout: only `plt_frame` has been laid out (`make pnr PNR_UNIT=plt_frame`). It routed with no unrouted
  net and no router DRC violation, with setup and hold slack of +776 ps and +73 ps at the slow corner
  and +1,059 ps and +13 ps at the fast corner, at 2.5 ns. The synthesized netlist has not been run in a
  top-level test, nor started from X in Icarus.
- The census checks a queued hit against the accept coverage only when the hit reaches the head of its
  queue. With L + W above about 77 bins and hits skewed by up to 50 bins, a hit behind an older one can be
  checked after its bin has left the horizon, against a coverage bit that already belongs to a newer bin.
  Not tested.
- The census runs in no top-level test. Its unit test leaves two branches uncovered: the wait clamp at
  126 bins (L + W above 126) and clearing the census enable in mid-sweep.
- Extraction costs about 8 cycles per bin and region even for an empty stream, so an event with W = 4
  takes about 260 cycles. Accepts closer than about 32 bins apart use up the hold entries, and the frames
  then flag bins truncated (seen in `skip_order`). Target-1 traffic is far from this.
- A read that ends in the two cycles before a bin tick can cost a hold entry that is no longer needed,
  because the hold request is registered.
- The trailer hit count saturates at 4,095 and the repeat count of skipped events at 65,535. Accepts
  beyond that get no frame.
- If the queue and the skip records stay full across a sync, the repeated skipped frames keep counting
  from the old event number instead of restarting at 0. Not tested. A simulation assertion on the frame
  order would fire.
- While a change from master to slave mode waits for the delay line to empty, edges on `accept_i` are
  ignored.
- Two upsets in two copies of one configuration bit in the same cycle install the wrong value, counted
  once. This is outside what triplication protects.
- Not run at the top level: the census, ECC and TMR upsets, throttle settings changed during traffic,
  layer noise in master mode, and accepts within 8 cycles of a sync or 16 cycles of a register write
  (where the specification leaves the order free). The top-level model bounds the free buffer space and
  the hold table rather than modelling them, so in the stress tests most truncated flags are accepted.
- The mask unit test reaches into the bank RAM and arbiter to plant ECC errors and to time its races.
- Coverage is line and branch coverage from Verilator, which does not instrument continuous assignments.
  Toggle and expression coverage are not run.
- The two waived mutants are reset values of registers that are loaded before use. Their equivalence
  was found by reading the code, not proved with eqy.
