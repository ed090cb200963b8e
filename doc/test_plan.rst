Top-level test plan
===================

The top-level testbench runs the whole chip among behavioral models of its surroundings and
checks what comes out of its ports against one transaction-level reference model. The model and the tests
are written from the interface specification and the register map only, never from the RTL.

Testbench
---------

The chip is surrounded by these models:

- The pixel matrix fires Poisson hits over the whole chip, 300-hit clusters and hot pixels. Every hit is
  stamped with the Gray bin on ``bin_gray_o`` at the time it fires. The hits of a cluster fire in one bin
  and are spread with standard deviations of 32 columns and 16 rows, so a cluster reaches three or four
  regions. Draws that fall off the chip are repeated, and so are draws into a region whose waiting hits,
  plus half the age in cycles of the oldest of them, reach 160. No region then keeps a hit waiting for
  more than 1 us, even for a cluster at the chip edge or two clusters in one region close in time.
- Each region serves its waiting hits in row-priority order after a readout delay, one hit every two cycles
  at most. A small fraction of hits can be held back 51 to 140 bins, which makes them late or beyond the
  horizon. While ``hit_valid_i`` is low, ``hit_i`` carries random bits.
- The matrix holds the mask latches and one 256-bit shift register per region and answers the configuration
  chain. Hits of pixels whose latch is set are suppressed. Latch upsets can be injected at a given rate.
  ``cfg_data_i`` shows the shift register only in a shift cycle and random bits in every other cycle.
- The column fast-OR lines follow the matrix hits. A test can also pulse single column lines for 2 to 8
  cycles at a given rate or period without a hit.
- The layer fast-OR lines carry particles that cross three or four layers, with a cable delay of 0 to 3
  cycles per layer. The pulse length (4 to 12 cycles) and the jitter (up to 2 cycles) can be set per test.
  A test can also drive a line high for a given number of cycles.
- Every layer and column line stays high and then low for at least 2 cycles, because the chip may miss a
  shorter pulse or gap. A rise that would follow a fall by one cycle waits one cycle more, and a check
  fails the test if any line breaks the rule. Only ``fastor_pulse`` drives single-cycle column pulses, on
  purpose, and there only the low time is checked.
- The tower drives ``accept_i`` high for 2 to 6 cycles, and for 7 to 40 cycles in one pulse out of ten,
  and low for at least 2. Where the next planned accept is closer, the high time is cut so that the
  accept keeps its cycle. Bursts at the minimum spacing are 2 cycles high and 2 low. ``sync_i`` is high
  and then low for 2 to 6 cycles each. A check fails the test if any driver holds either line for less
  than 2 cycles.
- ``ext_busy_i`` toggles at random in slave mode, for 1 to 3 cycles in three runs out of ten and for 4 to
  600 otherwise, until the test first writes master mode. It must change nothing there.
- The serializer raises ``link_ready_i`` at random, can stall for a given number of cycles, and flips up to 8
  code bytes per block. It logs every word as sent and as received in ``<test>.link``. In reset the
  ready is random.
- An APB4 host programs the configuration and reads the status registers and the counters. Between
  transfers it drives random values on every host input except ``psel_i`` and ``penable_i``. Every
  access draws ``pprot_i``, and a read draws ``pwdata_i``. A configuration write sets the reserved bits at
  random and drops the strobe of each byte that keeps its value with a probability of one half. The value
  kept is taken from both the configuration record and the writes seen on the host port.
- A reset in mid-test is asserted at a random point in a cycle and lasts from 1 cycle to twice the length
  that the test names. It is released between a rising and a falling clock edge. Where a host access
  must fall in the reset, ``regs`` keeps it at least 6 or 8 cycles long.

Reference model
---------------

The model sees only the ports. It follows the bin counter on ``bin_gray_o``, the region transfers, the
accepts, syncs and resets. Each hit is judged in its list-write cycle, 4 cycles after the transfer, with
the rules of the interface specification (section "Region ports"): masked, not live, late, region buffer
full, or stored. For each accept the model derives the event number, E, W and the late limit, and marks the
window bins that are not live.

The specification leaves a few outcomes to the design. There the model keeps both outcomes, and the frame
must carry the flag that explains a missing hit. This applies to:

- the bin in which the bin count starts after the ports open, which is known to one bin,
- the free entries of a region buffer, which the model bounds from both sides because held bins are freed
  at a time the ports do not show,
- the hold table, which the model counts as full once eight window bins of events without a trailer on the
  link have left the horizon,
- a hit that meets a bin already read, which happens only after the late limit was raised,
- an accept that may find the trigger queue full while older events wait for their seal.

Checks
------

Frames are rebuilt from the link. A block must start with the marker, every 64 words from a reset, and its
first data slot must hold a frame word. Pad words must be zero and are dropped. For every frame we check:

- One frame per accept, in event-number order, with the right event number, chip ID, E and W.
- In a window bin without a flag, exactly the hits the model stored. In a flagged bin, a subset. Hits are
  in bin, then column, then arrival order.
- Every flag the model requires is present, and no flag is set without a possible cause.
- The trailer hit count matches, and bits at and above W are zero.
- The trailer of a frame that is not skipped leaves on the link only after E has reached age 128, unless a
  sync came after its accept.
- A skipped frame has no hits, all W truncated bits and no late bit. A frame with the window-unknown flag
  appears only once 16 skipped events are unsent. It repeats the window of the youngest event held, which
  is the last event before it in the frame order whose window is known (a queued event or a skip record).

The testbench builds and reads port, frame and register words through the design's packages. At the start
of every test it therefore packs each of these words with known field values and compares the result, the
register addresses, the counter offsets and the reset values with the numbers of the specification.

The link checker decodes every block from the flipped words with reedsolo, compares the result with
the sent data, and compares the sent parity with reedsolo's encoding. It also compares 4,096 GF(2^8)
products and the generator polynomial between reedsolo and galois.

The testbench also checks at the ports:

- ``hit_ready_o`` is low in reset and until the ports open, at least 256 cycles after reset release, and
  after that it is low exactly in the cycle after each transfer.
- A register read started in the first cycle after reset release is answered once the reset synchronizer
  has let go, at most 3 cycles after the release, while ``STATUS.init_done`` is still low. A ``MASK_DATA``
  read that follows is answered no earlier than 256 cycles after the release and reads 0.
- A bin lasts 8 cycles, and bin 0 appears 3 cycles after a sync edge.
- ``link_valid_o`` rises only at a word slot start and holds its word until ``link_ready_i``.
- ``busy_o`` is high while 12 or more events are certainly queued, and low while the model bounds the queue
  below 12 and the derandomizer at 1,536 words.
- ``fast_or_o`` in each cycle is the OR of the column lines sampled 4 cycles before, less the masked and
  the throttled columns, and it stays high in the cycle after every rise. A line that is high or low for
  a single sampled cycle may count either way, and so may a column whose ``COL_MASK`` bit changed less than
  12 cycles ago or whose throttle state can change at the current interval boundary.
- Every ``THROTTLED`` bit the model is sure of matches, except for masked columns.
- In slave mode ``accept_o`` stays low. In master mode it rises exactly 8L cycles after the completing layer
  edge and stays high for 4 cycles, and never rises for a coincidence the test expects to be vetoed. The
  cycle 8L before each rise must hold a rising edge of a layer line that was enabled then.
- ``CNT_VETO`` equals the number of vetoes the test planned, read after each part of a master-mode test.
- Each chain strobe comes alone, a step on one column has a capture and 32 shifts, an update loads the
  golden column, and every injected latch upset is repaired within 8 us.
- A step that overlaps host writes to its column may load any value that each golden word held in the
  last 200 cycles, so old and new words can mix. The column must then hold the golden value within 8 us
  of the later of that update and its last golden change. A word that matches no recent golden value fails
  at once.
- The chain strobes, ``cfg_col_o`` and ``cfg_data_o`` are low in reset.
- After the drain at the end of each test, the counters of stored, overflow, late and masked hits, accepts,
  frames and skipped accepts agree with the model.

The model also keeps ``IRQ_STATUS`` and ``IRQ_ENABLE`` and checks ``irq_o`` in every cycle. It takes the
host accesses from the APB port. A write of ``IRQ_ENABLE`` is in force, and a W1C write has cleared its
bits, from the cycle after the access phase. A source seen in cycle t sets its bit in cycle t + 2, and
``irq_o`` in cycle t must be the OR of the enabled bits of cycle t - 1. In reset ``irq_o`` must be low,
except in the first cycle of a reset, which may still show the level before it.

Where the ports do not show the cycle of a source, the model keeps a window of cycles for it, and
``irq_o`` may take either level while that window can still set an enabled bit. Every ``IRQ_STATUS`` read
must agree with the model in its setup phase, and a bit it shows clear narrows the windows of that bit.

=====================  ================================================================  =======
Source                 Cycle the model takes                                             Check
=====================  ================================================================  =======
``busy``               the first cycle with ``busy_o`` high                              exact
``tmr``                the cycle after the edge at which the testbench upsets a copy,    exact
                       open for an upset of the written field in the cycle of the write
``hit_overflow``       the list-write cycle, 4 cycles after the transfer, of a hit the   exact
                       model drops for a full buffer. A hit that may or may not find
                       its buffer full leaves the bit open from that cycle on.
``skipped``            0 to 5 cycles after the accept is sampled on ``accept_i``, or     bounded
                       after the first cycle of ``accept_o`` in master mode
``init_done``          from 256 cycles after reset release to the cycle the ports open,  bounded
                       narrowed by ``STATUS`` reads
``ecc_double``         within 3,200 cycles (8 us) of the planted double-bit error, and   bounded
                       before the read that shows ``CNT_ECC_UNCORRECTABLE`` risen
``census_overflow``    from the first census enable until a ``STATUS`` read shows the    bounded
                       flag
``census_log``         any cycle from the first census enable until reset, and for       bounded
                       certain in the setup phase of a ``CENSUS_LOG`` read that returns
                       an entry
=====================  ================================================================  =======

The skip decision is bounded because the specification places the registration of an accept only
through the writes that may fall on either side of it. A write whose access phase comes 5 cycles after the
sample must not reach the accept and is in force one cycle later, so the accept is registered at most 5
cycles after its sample. The census masks and logs pixels at times the ports do not show, so while
the census has run since the last reset, ``census_log`` is never required clear.

The model follows the hot-column throttle once the test has found one interval boundary. It counts the
rising edges of every column line per interval and removes a column for the next interval when the count
exceeds the programmed limit. Edges within 6 cycles of a boundary may belong to either interval, so a
column whose decision depends on them is left open until the next decision, and every column that can
change is open within those 6 cycles.

After a write of the throttle count, the decision that ends the interval of the write may use the old or the
new count, and every later decision uses the new one. After a write of the interval, the interval in progress
ends no later than its old end or one new interval after the write, whichever is later, and all later
intervals have the new length. The test finds that boundary with a probe column that gets one edge more than
the count just before the write, so it must be throttled at that boundary and freed one new interval
later, to within the spacing of the reads. Until then the model leaves every column open.

In master mode with noise on the layer lines, the testbench finds every coincidence from the sampled
``layer_or_i`` with the enable mask, stretch and layer count in force, and decides its outcome. Three cases
are open: a coincidence exactly D cycles after the previous taken one, and one within 8 cycles of a change of
``busy_o`` or of ``ext_busy_i``. An open case splits the prediction in two, and each ``accept_o`` edge, or a
missing one, removes the predictions that disagree. At least one prediction must survive, and ``CNT_VETO``
must equal its vetoes.

An accept sampled within 4 cycles of a sync, or of the access phase of a ``TRIGGER`` write, may be ordered
either way. Outside that band the order follows the cycles. For an accept in the band the testbench keeps both
outcomes and takes the one that the frame's event number (sync) or E and W (write) shows. L and W of one write
are taken in one cycle, so they must come from the same side. Ordered before the sync, the frame's window bins
may be truncated and must be late where the model requires it. Ordered after it, every window bin must be
truncated. An accept sampled after bin 0 appeared but ordered before the sync has E in the new time base, for
which the specification defines no horizon, so its late flags are left open. The events after the sync are
renumbered to follow the chosen order.

The late limit of an accept in that band shows in its frame only through the header, and only when the
same write changed W. Until the header arrives, the model therefore gives such an event the lower of the
two limits, so that every hit its earlier close could make late may be missing from a late bin. Once W
shows the side, the event takes that side's late limit and the model judges again every hit of its window
that only a closed event could have made late. A hit that no event could have read by its list-write cycle
is then required. Because an event is read only after its window has closed, no hit word of its frame may
reach the link before the tick at which the age of E passes its late limit.

In master mode L is fixed at the coincidence, since a change of L waits for the delay line. W is taken
in the first cycle of ``accept_o``, where the accept is registered. ``master_write_order`` therefore
requires the W in force at ``accept_o`` for every accept, also when the W write lies between the
coincidence and ``accept_o``, and also when it was written together with an L that still waits for a
coincidence in flight. Only a write within 4 cycles of ``accept_o`` may fall on either side. A write within
8 cycles of a completing layer edge may fall on either side of the coincidence, as for the busy vetoes. A
coincidence in slave mode may or may not be counted in ``CNT_VETO``, because the specification defines
vetoes in master mode only. Each other coincidence that gives no ``accept_o`` must be counted.

Target 1 is measured over every transferred hit whose bin lies in a window. The fraction that appears in
frames must be at least 99.9%, and every missing hit must lie in a flagged bin. A target-1 run is only valid
if no hit took longer than 1 us to leave the matrix, so the test also checks that.

Tests
-----

Each test has its own seed in the test list. Unless noted, L = 50, W = 4 and the late limit is 50.

Every test starts by writing all configuration registers through the host and reading them back. The
model takes its configuration from the same record as the host writes. After each reset in mid-run,
``reset_traffic`` and ``reset_master`` read every configuration register at its reset value and then
program the configuration again, and ``regs`` programs it once before its own reset. Fields that a test
does not use are set away from their reset values where its stimulus cannot feel them, so that a lost
write shows:

- about a quarter of the columns are masked in the fast-OR,
- the throttle is on with an interval of 400 cycles and a count of 250, which no column line can exceed,
- in slave mode the layer enable, stretch, layer count and dead time differ from reset, and in master
  mode the dead time is 24 cycles,
- the census dwell and threshold differ from reset with the census off, and some interrupts are enabled.

=======================  ==========================================================  =====================
Test                     Stimulus                                                    Requirement or case
=======================  ==========================================================  =====================
``smoke``                12 hits in four bins and one accept                         end to end
``random_traffic``       20 Mhit/s, clusters, hot pixels, held-back hits, latch      random traffic with
                         upsets, random accepts, random link ready with stalls       backpressure
``gray_wrap``            windows whose bins cross from bin 255 to bin 0              Gray wrap
``accept_expiry``        L = 100, W = 8, a cluster in the oldest bin, and a second   accept while a window
                         accept registered within 4 cycles of the tick at which      bin expires, R5
                         that bin leaves the horizon
``overlap``              accepts 1 to 4 bins apart with clusters in shared bins      overlapping windows
``derand_full``          link stopped for 60,000 cycles while 14 cluster events      full derandomizer,
                         and 10 more accepts arrive                                  busy, no hang
``skip_order``           L = 60, 96 accepts against a full queue and full skip       R4, S6
                         records
``hold_exhaust``         L = 100, W = 8, clusters in 12 consecutive bins, six        R5
                         overlapping events
``link_stall``           link stopped for 40,000 cycles, events wait far longer      R6
                         than 256 bins
``sync_traffic``         sync with an event pending, hits stamped before the sync,   R8, S1, S5
                         windows before the sync and in the quarantine, two syncs
                         at the minimum spacing of 4 cycles in the second round
``reset_traffic``        three resets in mid-traffic, a hit and an APB read in the   reset under traffic
                         first cycle after each, then a ``MASK_DATA`` read during
                         the mask initialization
``late_ages``            L = 40, W = 1, hits at list-write ages 49 to 51 around the  R1
                         close and 126 to 128 around the expiry tick
``late_limit_change``    L = 30, W = 1, late limit raised from 25 to 100 after the   R2
                         event was read
``reverse_columns``      five hits per region and bin in falling column order, two   R3
                         in one column
``buffer_full``          280 hits into one region within 70 bins, twice              buffer overflow flag
``master_latency``       master mode at L = 25, 50, 73 and 100, then L changed       target 2, R7, S4
                         both ways with a coincidence in flight
``master_veto``          L = 25, W = 2, stretch 4, 2-cycle layer pulses without      dead time, busy and
                         jitter. Dead times 8, 57, 300 and 1023 with coincidences    external busy vetoes
                         one cycle inside and outside the dead time and a veto
                         halfway, 13 coincidences that raise ``busy_o`` and two
                         more while it is high, two while ``ext_busy_i`` is high
``fastor_mask``          two rounds of random column masks with one whole region     column mask, hot-column
                         masked and random pulses on all lines, then the throttle    throttle
                         at 800 cycles and 8 edges with a hot column (40 edges per
                         interval) that later stops, 12 warm columns near the
                         limit, light background and active masked columns
``target1``              20 Mhit/s, 300-hit clusters at 5 kHz, triggers at 20 kHz    target 1
``target1_mid``          as ``target1`` at L = 75, W = 6                              target 1
``target1_l100_w8``      as ``target1`` at L = 100, W = 8                             target 1, R5
``target1_master``       target-1 traffic in master mode, particles with jitter and  target 1, target 2
                         cable delay on the layer lines, L = 100, W = 8
``target1_master_mid``   as target1_master at L = 75, W = 6                          target 1, target 2
``queue_full_slave``     link stalled, two bursts of 40 accepts 4 cycles apart       R4, skip records
``queue_full_master``    40 coincidences 9 cycles apart all in flight with the link  queue full from the
                         stalled, 3 more while busy_o is high                        delay line, busy veto
``sync_coinc``           sync during a read with coincidences in flight and hits in  R8, S1, S5
                         the capture pipeline, three rounds
``reset_master``         three resets in master mode with coincidences in flight, a  reset under traffic
                         CTRL read and an accept right after release
``skip_sync``            queue and skip records full across two syncs with more      C5
                         accepts after each
``mode_change``          master to slave with coincidences in flight, accept_i       C7, C15
                         edges and coincidences while the change is pending
``burst_l100_w8``        target-1 hits, accepts in bursts of 4 at the minimum        X1, X6, minimum
                         spacing, L = 100, W = 8                                     accept spacing
``burst_pair_l100_w8``   L = 100, W = 8, link always ready, 20 Mhit/s, a 300-hit     target 1 (missed),
                         cluster in bin B, a burst of 4 accepts from bin B + L and   hold entries full
                         a second burst 64 cycles later, eight rounds
``extract_timing``       one empty event and one with a 300-hit cluster in its       extraction figures
                         oldest bin, L = 100, W = 8, quiet chip
``regs``                 reset values and access types of every register, strobes,   host interface
                         unmapped addresses, waited MASK_DATA accesses, back-to-
                         back transfers, reset in an access
``counters_hits``        every hit and trigger counter driven by its event, LEVEL,   counters, irq
                         busy, counter clear during hits
``counters_mask``        latch upsets, single and double errors planted in the bank  mismatch and ECC
                         RAM                                                         counters, ECC_DOUBLE
``counters_tmr``         an upset of every field in each copy, whole copies, an      TMR voting, CNT_TMR
                         upset next to a write, two copies of one bit
``census_skew``          census at L = 100, W = 8 with in-window hits 41 to 50 bins  C1
                         late behind fresh hits
``census_top``           target-1 traffic, 1 % noisy pixels at 100 kHz, narrow       C2, target 3 under
                         clusters on the watched column inside and outside windows   traffic
``throttle_change``      throttle at 800 cycles and 8 edges with a hot column, warm  throttle settings in
                         columns and light hits and accepts, then the count changed  flight
                         to 12, 5 and 9 and the interval to 1300, 500 and 700
``layer_noise``          master mode, L = 40, W = 4, random pulses of 2 to 12        coincidence and
                         cycles on all 16 layer lines and particles over one to      vetoes under noise,
                         four layers, four settings of stretch, layer count, dead    CNT_VETO
                         time and layer enable, and ``ext_busy_i`` raised once for
                         each and in short pulses of 1 to 8 cycles
``accept_order``         accepts 8 cycles before to 8 cycles after a sync, then 16   order left free
                         cycles before to 16 cycles after a write of L and W, each
                         offset once with L and W raised and once with them lowered
``late_change_accept``   L = 30, 34 accepts with the late limit written 8 cycles     late limit taken with
                         before to 8 cycles after each, raised and lowered in turn   the accept, R2
                         between 25 and 100, W written with it in three rounds of
                         four, hits stored before the accept and between the two
                         limits, hits beyond both in every other window bin,
                         background with held-back hits
``master_write_order``   master mode, L = 25 to 40, W written near coincidences and  settings in flight,
                         near accept_o, L and W written before, at and after a       CNT_VETO
                         coincidence and near its accept_o, a layer disabled near
                         and after a coincidence, master to slave near and after a
                         coincidence with coincidences and accept_i echoes while it
                         waits
``quarantine_limit``     syncs with the late limit at 90 and at 30, the limit        quarantine of the
                         changed after each sync, then a reset with the limit        larger of the late
                         written at 90 before the ports open, three hits in every    limit and 50 bins
                         bin around the first live bin, and windows that end 20
                         and 2 bins before it and 1, 3 and 10 bins after it
``mode_echo``            L = 25, the change to slave mode written with a             echo of the last
                         coincidence in flight and one ``accept_i`` edge 2, 10, 17,  master accept
                         18, 19 or 30 cycles after ``accept_o`` rose, then a slave
                         accept
``census_control``       a quiet sweep, census drops against the 8-entry queue,      census stop and
                         stops during the dwell and in the wait for the queue,       restart, drops,
                         restarts, hits of a masked pixel, the log interrupt with    log and sweep
                         an entry held, 320 hits that saturate the drops, hits
                         waiting at a sync and in its quarantine, 40 pixels masked
                         at threshold 0 without reading the log, and 257 dwells of
                         4 bins
``no_room``              one event with the link stopped and ``LEVEL`` read before   seal, ``LEVEL``, no
                         and after its seal, then the queue, the skip records and    room for an accept
                         the 16 spare records filled through 16 syncs, and four
                         ``accept_i`` edges with no room, ``CNT_VETO`` read around
                         every edge
``late_overlap``         L = 40, three windows over one bin and a hit of that bin    late flag in every
                         at list-write age 60, three rounds                          frame of the bin
``event_wrap``           queue, skip records and spare records full with the link    wrap of the event
                         stopped, a sync, 65,532 ``accept_i`` edges vetoed for lack  number
                         of room, then eight accepts with hits once there is room
``repeat_limit``         one spare record left, 65,535 repeats of the event taken    limit of 65,535
                         after the last sync, then three more accepts with           repeats, no room
                         ``CNT_VETO`` read around each, a reset and one event
``trailer_count``        L = 60, W = 8, late limit 60, 256 hits in every region      largest frame, top
                         buffer within one window, 28 of each region in bins E - 7   bit of the trailer
                         to E - 1 and 228 in bin E, ``LEVEL`` polled during the      hit count
                         read
``census_stop_mask``     threshold 0, sweep off, two pixels with one hit in every    census stop while a
                         golden word of the column, one dwell run to the end to      column is masked
                         time the first log entry on ``irq_o``, then stops from 40
                         cycles before to 40 cycles after that time
``census_log_depth``     threshold 0, 16, 20 and 3 pixels masked in three dwells,    census log depth and
                         the log drained after each                                  overflow
``census_threshold``     threshold 255 with two pixels of one column at 260 and 255  census threshold
                         counted hits, then threshold 254 on the next column with    255 and 254, no
                         two at 255 and 254, dwell 4,000 bins, hits 80 bins old in   clamp
                         groups of eight with the late limit at 100, sweep off
``mask_write_burst``     24 bursts of host writes to the golden words of one         host mask writes
                         column with no idle cycle between the transfers, all eight  during reloads
                         words, one word six times or twelve random words, the
                         sweep on and off in turn, three hot pixels of the column
                         and accepts
``irq_sources``          one interrupt enabled at a time: skipped accepts with       interrupt timing
                         IRQ_STATUS polled, the busy bit enabled, cleared while
                         ``busy_o`` stays high and set by its next rise, enable
                         writes with and without the byte-0 strobe, and init_done
                         enabled in the first access after a reset with STATUS
                         polled
``coinc_write``          master mode, first L = 25, W = 2, stretch 32 with layers 4  no coincidence from a
                         and 5 held while the group size is written from 3 to 2,     register write,
                         and layer 1 enabled while high next to a stretched layer    CNT_VETO
                         0. Then rounds with L from 25 to 64 that write the group
                         size from 4 or 3 to a smaller one, lengthen the stretch
                         over a partner's edge, or enable a disabled line inside a
                         group, each at a random point while lines of the group are
                         high or stretched, with random pulses on isolated lines
                         and a real coincidence before and after the write
``fastor_pulse``         3,000 pulses on single open column lines, one at a time, a  fast_or_o delay and
                         third of them 1 cycle long and the rest 2 to 8, with gaps   width
                         of 2 to 40 cycles, then masked columns pulsing at random
                         during the second half
=======================  ==========================================================  =====================

A quarter of the target-1 triggers come from the clusters. Half of these put the cluster bin in the oldest
window bin and the other half anywhere in the window. The rest of the triggers are Poisson.

Running
-------

``make top`` builds the testbench and runs every test of the list. A test passes when the simulation
prints PASS and the link checker passes. The long run ``target1_long`` over 10 ms of chip time has a list
of its own (``make top TOP_LIST=dv/top/long_tests.txt``). It takes about 14 minutes and is not part of the
suite. The log of each test ends with a summary of the hits, frames, flags, link and counters, and
``+trace`` prints every accept and frame.

Results
-------

We ran ``make -k -j4 top`` on the design as it stood when this plan was first written. The tests added
since then are not in the table below, and those that measure a target or a design figure give it in
"Pallet-ROC digital periphery", section "Measured results". The suite takes about 2.5 minutes on four
cores once the testbench is built. In-window hits count every transferred hit whose bin lies in a
window, once per frame, so overlapping windows count a hit twice.

=====================  ======  =========  ==================  ==============================================
Test                   Result  Accepts    In-window hits in   Remarks
                                          frames
=====================  ======  =========  ==================  ==============================================
``smoke``              pass    1          12 of 12
``random_traffic``     pass    13         623 of 623          4 latch upsets repaired, worst 842 cycles
``gray_wrap``          pass    6          367 of 367
``accept_expiry``      pass    18         1,810 of 1,810      no bin truncated
``overlap``            pass    9          1,520 of 1,520
``derand_full``        pass    24         879 of 4,285        busy raised, 4 skipped, 128 of 160 bins
                                                              truncated while the link was stopped
``skip_order``         pass    96         19 of 36            66 skipped frames, 50 with window unknown,
                                                              each with the window of the youngest event
                                                              held
``hold_exhaust``       pass    18         2,201 of 13,015     131 of 144 bins truncated, within the
                                                              model's hold bound
``link_stall``         pass    20         2,188 of 3,027      46 of 80 bins truncated, within the
                                                              model's hold bound
``sync_traffic``       pass    18         515 of 773          24 bins lost to the quarantine, 12 late flags
                                                              from the syncs
``reset_traffic``      pass    16         322 of 323          register read answered 3 cycles and
                                                              ``MASK_DATA`` read 264 cycles after each
                                                              release, 3 events cut by resets
``late_ages``          pass    16         24 of 48            12 late flags, all required
``late_limit_change``  pass    3          3 of 9              every raised-limit hit flagged late
``reverse_columns``    pass    4          768 of 768
``buffer_full``        pass    8          72 of 120           48 overflow drops, 12 bins truncated
``master_latency``     pass    15         8 of 8              every accept exactly 8L cycles after the edge,
                                                              2 vetoes counted
``mask_leak``          pass    30         22 of 22            24 masked hits, 12 upsets repaired, worst 222
                                                              cycles
``target1``            pass    14         1,217 of 1,217      100%
``target1_mid``        pass    16         934 of 934          100%
``target1_l100_w8``    pass    25         2,786 of 2,786      100%
``master_veto``        pass    28         23 of 23            14 vetoes counted as planned, every taken
                                                              coincidence accepted exactly 8L cycles after
                                                              its edge
``fastor_mask``        pass    0          none                about 170 cycles per mask round with only
                                                              masked lines active, 16,768 throttle states
                                                              compared, hot column seen throttled 41 and
                                                              free 23 times
=====================  ======  =========  ==================  ==============================================

Every test of that run passed.

The target-1 runs in the suite are short. Each holds 900 to 2,800 in-window hits, which cannot resolve
99.9% on its own. We therefore also ran ``target1_long``, which is ``target1_l100_w8`` with ``+seed=121
+length=4000000 +cycles=6000000`` (10 ms of chip time, 14 minutes). All 12,383 in-window hits of its 197
frames were in the frames, and the link checker decoded its 355 blocks. The other two settings have not
been run at that length.

Limits of the testbench
-----------------------

- The free entries and the hold table are bounded, not modelled. In the stress tests almost every truncated
  flag is therefore allowed, and only the target-1 runs and ``accept_expiry`` show that bins are not
  truncated without need.
- Whether an accept finds the queue full, and whether a skipped event gets a record, is left open whenever
  older events may be waiting for their seal. Either frame type is then accepted.
- ``busy_o`` is only required high from the queue count. The derandomizer side is checked by ``derand_full``
  seeing busy rise.
- Only ``accept_order`` places accepts within 8 cycles of a sync or 16 cycles of a write of L, and only
  ``late_change_accept`` within 8 cycles of a write of the late limit. When the late limit changes alone,
  the frame does not show the side of an accept in the band, and the model keeps the lower limit.
- The specification bounds when an event is read from below only. An accept that takes the lower of two
  late limits but is read as late as the higher one would close is therefore not caught.
- Apart from ``layer_noise``, master mode is run with clean coincidences on quiet layer lines, and
  ``ext_busy_i`` stays low there except where a test raises it on purpose.
- A reset pulse that falls between two clock edges is not run at the top level, because the model sees
  the reset only at the edges.
- The host keeps the spacing that each test gives its accesses, so the idle cycles between transfers
  are those of the tests' own waits.
- The specification does not say whether the dead time ends before or after the cycle D cycles after a
  taken coincidence. The directed tests place coincidences one cycle inside or outside, and
  ``layer_noise`` accepts either outcome at exactly D.
- Outside ``throttle_change`` the throttle is enabled once per test and its settings are never changed
  afterwards. The interval phase is taken from a ``THROTTLED`` change and every boundary is open for 6
  cycles either side, so an interval one cycle longer than programmed is only seen after about six
  intervals. After an interval write the model is open until the probe column has found the new phase.
- Whether the throttle counts the edges of masked columns is not specified, so the ``THROTTLED`` bits of
  masked columns are not compared.
- The census queue is bounded, not modelled. A hit counts toward a required census mask only if fewer than
  8 earlier hits of its column can still wait in the queue, so pixels hit by a cluster in the watched
  column are mostly left open.
- Directed hits bypass the row-priority order of the matrix.
- Once the queue and all 32 records are in use, ``no_room`` expects every accept to be vetoed, even one
  that could repeat the event of the last spare record (Events and frames, Queue).
- The link may take one frame word from the derandomizer while its marker waits for ``link_ready_i``, so
  ``no_room`` accepts a ``LEVEL.derand_words`` one below the words written.
- ``repeat_limit`` checks the 65,535 repeats through the room they leave, not through their frames,
  which would take some 8.5 million cycles on the link. A reset ends the run, and the model drops the
  repeats as they are accepted.
- The specification orders the census writes of a column only as earlier and later words, so
  ``census_stop_mask`` checks that every golden word is written whole or not at all and that the
  written ones are logged, but not which words come first.
- A trailer hit count above 4,095 cannot occur. Every hit of a frame is stored before its event closes,
  no window bin leaves the horizon before then, and the buffers hold 2,048 hits. ``trailer_count``
  runs the largest frame instead.
- The specification does not say whether a stretch already running takes a new stretch length, or
  whether a layer disabled and enabled again within its stretch is still stretched. ``coinc_write``
  therefore lets every stretch of its group end before the next edge in the group.
- The chip may miss a single-cycle column pulse, so ``fastor_pulse`` accepts either outcome for each one
  and only reports how many were seen.
- Counter saturation is not run. No register loads a counter, and the fastest counters grow by at most
  4 a cycle, since each port takes a hit every two cycles. Reaching 0xFFFFFFFF would take at least
  1.07 billion cycles, some 50 hours at the speed of the testbench.
- A master-mode accept due without room is not run. The spare records are taken only after syncs,
  and a sync expires every bin and stops every read, so only a full derandomizer then keeps the queued
  events from their seal. ``busy_o`` is high from 1,537 words and vetoes every coincidence, so the
  coincidences must be taken before the derandomizer fills, at most 8L = 800 cycles before they are
  due, and some 38 of them with 16 syncs between their accepts. At the tightest spacing (dead time 8,
  syncs 5 cycles from each accept) about 635 cycles are left for the last 512 words. The read must
  then keep 0.81 words a cycle throughout, and ``trailer_count`` averaged 0.82, so we have not built
  this stimulus.
