Design review
=============

The design plan was read before design work, with concrete cases worked through it, and only faults that
a case could show are listed. A second reading of the plan added cases S1 to S6. Each fault
below is given with its failing case, its severity, the fix in the design where there is one, and the
test or run that covers it. Test names are those of the top-level test list (``make top``) and of the
unit tests (``make unit-<name>``).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Late limit 50, L = 40, W = 1. A hit of bin e is transferred in the last cycle of bin e + 50 and
       reaches its list after the tick that closed the event. It is in no frame and its bin is not flagged.
       The same race at age 127 sets a late bit after the bin was sampled.
     - high
     - The late decision is made in the list-write cycle against that cycle's bin counter. A hit for a bin
       that was already read is late.
     - ``late_ages``
   * - R2
     - Late limit 25, L = 30. After the event is read, the late limit is raised to 100 and a hit of the
       window bin arrives at age 40. It is stored in a bin already read and lost without a flag.
     - high
     - The read bit of R1 makes the hit late.
     - ``late_limit_change``
   * - R3
     - Hits of one bin leave a region in arrival order, not column order, so a frame is out of order.
     - high
     - A double-buffered column sorter on every (bin, region) stream.
     - ``reverse_columns``, ``unit-sort``
   * - R4
     - With a full queue, a skipped frame is written only after its owner seals, after a younger event.
     - high
     - Skipped frames are written right after the owner's trailer slot, in event-number order.
     - ``skip_order``, ``unit-match``
   * - R5
     - L = 100, W = 8. A 300-hit bin at the old end of the window expires 168 cycles after the accept,
       before a one-word-per-cycle path can read it.
     - high
     - A bin that a pending event needs is moved to a hold entry at the horizon and freed after its last
       reader. Only a full hold table truncates.
     - ``hold_exhaust``, ``accept_expiry``, ``target1_l100_w8``, ``unit-buf``
   * - R6
     - An event waits longer than the 256-bin wrap behind a stalled link, and a mod-256 age makes an old
       bin look live.
     - high
     - Every event keeps a saturating age and sticky per-bin states. No decision recomputes a wrapped age.
     - ``link_stall``, ``unit-match``
   * - R7
     - A latency change with coincidences in the delay line gives one accept the wrong window or duplicates
       accepts.
     - high
     - A new L takes effect only when the delay line is empty. Coincidences are vetoed and counted until
       then.
     - ``master_latency``, ``unit-trig``
   * - R8
     - After a sync, an accept whose coincidence came before it reads old bins as live and empty, hits
       stamped in the old time base are stored as new ones, and walkers follow freed pointers.
     - high
     - Bins older than the bins since the sync are expired everywhere. The accept window is computed from
       the accept bin and L, so a pre-sync coincidence lands on expired bins. A sync frees every list and
       stops every walker.
     - ``sync_traffic``, ``unit-buf``, ``unit-match``
   * - R9
     - A scrub write-back overwrites a newer census or host mask write to the same word.
     - medium
     - Every bank write is an atomic read-modify-write in the bank arbiter.
     - ``unit-mask``
   * - R10
     - A host rewriting one column keeps its reload pending at every column boundary and starves the sweep.
     - medium
     - At most one reload runs between two sweep columns.
     - ``unit-mask``
   * - R11
     - The header needs 37 bits.
     - low
     - Two header words.
     - every top-level test (frame parser)
   * - R12
     - The platform has no 256 x 39 macro for a mask bank.
     - low
     - Each bank uses a 256 x 64 macro with 25 bits unused.
     - ``make synth``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - The bin counter is at 12 when a sync clears it. A hit stamped 10 before the sync arrives at bin 30
       with an apparent age of 20 and is stored as a hit of the new bin 10. The same happens to hits the
       matrix still holds when the ports open after reset.
     - high
     - For a quarantine of one late limit after a sync or after the ports open, no bin is live. Later, only
       bins stamped after the quarantine are live. Window bins inside it are flagged truncated.
     - ``sync_traffic``, ``reset_traffic``, ``unit-cap``
   * - S2
     - Synthesis merges the three copies of a configuration bit into one flop, so one upset changes the
       configuration for good and is never counted.
     - high
     - The copies and voters carry keep attributes, and the synthesis run counts three flops and three
       voters per configuration bit. A register write loads each copy from its own voter (C6).
     - ``unit-ctl``, ``make synth``
   * - S3
     - After a chip reset in mid-block, the receiver cannot find the block boundary because nothing marks
       the first word of a block.
     - high
     - A marker word, outside the code, starts every block. The receiver locks to its 64-word spacing.
     - ``reset_traffic``, ``unit-frame``
   * - S4
     - ``accept_i`` and ``sync_i`` enter from another chip without a synchronizer or pulse rule, so one
       flop can see an edge that another misses.
     - high
     - Both are synchronized and edge detected, with minimum high and low times of 2 cycles.
       ``accept_o`` is high for 4 cycles, and the minimum dead time is 8 cycles.
     - ``master_latency``, ``unit-trig``, ``unit-cap``
   * - S5
     - A sync expires every bin at once. The late flags of bins that were already read are never reported,
       and the frame is sealed without a flag.
     - medium
     - At a sync, every pending event flags late every window bin still within the horizon.
     - ``sync_traffic``, ``unit-match``
   * - S6
     - A skip count cannot supply the header of a skipped frame, and a sync during a full queue numbers the
       skipped events wrongly.
     - medium
     - Up to 16 skipped accepts are recorded with their event number, E and W. Beyond that, frames repeat
       the youngest record's window with the window-unknown flag.
     - ``skip_order``, ``unit-match``

Review of the RTL
-----------------

The landed RTL was read against the specification and its failing cases were worked through the code. A
second reading covered the census, the skip records and the configuration writes after they were changed.
The new extraction path, which changes the architecture, was reviewed in the same way.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - L = 100, W = 8. A census hit of bin b arrives at age 0 and heads the census queue until age 109. A
       hit of bin b - 50 queued behind it is checked at age 159, against the coverage slot that now holds
       bin b + 78.
     - high
     - Each queued hit is checked when its own bin reaches age 109, which is past every allowed L + W, and
       a ready entry is picked each cycle. An entry whose bin stops being live first is dropped and
       counted in ``STATUS.census_drops``.
     - ``unit-mask`` (census skew), ``census_skew``
   * - C2
     - A 40-hit cluster in the census column inside a trigger window fills the 8-entry census queue. The
       other hits are counted at once, unchecked, and quiet pixels are masked.
     - high
     - A hit that finds the queue full, or whose bin is not live, is dropped uncounted and counted in
       ``STATUS.census_drops``.
     - ``unit-mask`` (census cluster), ``census_top``
   * - C3
     - The census check age followed the programmed L + W, so raising L during a dwell checked waiting hits
       before later accepts could cover them.
     - medium
     - The check age is fixed at 109 bins.
     - ``unit-mask`` (census skew), assertion ``check_own_bin``
   * - C4
     - Target 3 was measured over 64 columns only.
     - medium
     - ``make target3-full`` measures all 256 columns over three full sweeps, outside CI.
     - ``make target3-full``
   * - C5
     - Link stalled, queue and 16 skip records full, then a sync and more accepts. The repeated skipped
       frames continue the old event numbers (60 where 0 is due), so the tower combines frames of
       different events.
     - high
     - A repeat is taken only if no sync has come since the youngest event held. Otherwise the accept
       takes one of 16 spare records with its own event number. With all 32 records in use an accept is
       vetoed and counted in ``CNT_VETO``.
     - ``skip_sync``, ``unit-match`` (sync while full), ``unit-trig``
   * - C6
     - A register write with some ``pstrb`` bytes low, or to another field of the same register, loads every
       copy's unchanged bits from voter 0, so a voter 0 glitch in that cycle reaches all three copies.
     - medium
     - Each copy's write value is built from its own voter.
     - ``unit-ctl`` (voter glitch, which fails on the earlier RTL for voter 0)
   * - C7
     - Master to slave with coincidences in flight. ``accept_i`` edges during the wait are ignored and
       counted nowhere.
     - high
     - Every ``accept_i`` edge while a change is pending is vetoed and counted in ``CNT_VETO``.
     - ``mode_change``, ``unit-trig``
   * - C8
     - The buffer proof showed that list counts add up, which holds while one entry sits on two lists and
       another on none.
     - high
     - The proof now shows that every entry is on exactly one list, with heads, tails, counts and ranks
       consistent, at 16 entries, 8 bins and 2 hold entries. It is bounded at 8 cycles from reset, and a
       cover task shows that the bound reaches a full hold table, a time-out on a move and the release of
       a held list. It does not reach an empty free list, which takes 18 cycles. The walker is cut free
       apart from its release gating, so its reads and release timing are checked in simulation only.
       Induction stayed undecided.
     - ``make formal``, ``unit-proofs`` (which also reaches an empty free list)
   * - C9
     - No proof covered frame order across the trigger queue and the skip records.
     - medium
     - A proof that each accept yields exactly one frame item in accept order, with its own event number,
       across syncs and vetoed ``accept_i`` edges, at 4 queue entries and 2 skip records. It is bounded at
       24 cycles from reset, one short of the first frame after a vetoed edge, and at 26 cycles outside
       CI. It also found C11.
     - ``make formal``, ``make formal-long``, ``unit-proofs``
   * - C10
     - The RS multiplier cited a reference for a different basis.
     - low
     - ``plt_gf256`` and the specification cite the polynomial-basis reference.
     - ``unit-gf256``
   * - C11
     - L = 25, W = 1. With the body side stalled, a queue entry takes repeats and seals while the writer is
       still inside them. Its slot is freed and reused, the writer marks the new entry written, and that
       event never gets a frame. Every later accept waits behind it.
     - high
     - A slot is released only when its trailer is sealed and all its repeated frames are written. An
       assertion checks that no slot is taken while the writer owns it.
     - ``unit-match`` (seal during repeats)
   * - C12
     - Late limit 25. A hit stamped at old bin 30 is delivered at new bin 35 after a sync at old bin 31. It
       reads as age 5, is stored as new bin 30 and is shipped unflagged.
     - medium
     - The quarantine after a sync or port opening is the larger of the late limit and 50 bins.
     - ``unit-cap`` (old stamp after sync), ``sync_traffic``
   * - C13
     - The census enable is cleared while the census drains after a dwell. It still masks and logs the
       column up to 110 bins later, and hits flushed from the queue are not counted as drops.
     - low
     - Clearing the enable stops the census at once, after the word being written, and flushed hits count
       as drops.
     - ``unit-mask`` (census disable)
   * - C14
     - The configuration output and register reads come from voter 0, so a voter 0 glitch shows for one
       cycle.
     - low
     - None in the design. The register description says so. The glitch is corrected and counted a cycle
       later.
     - ``unit-ctl`` (voter glitch)
   * - C15
     - Slave mode, link stalled, queue and all 32 skip records full. The tower sends accept n + 1 to every
       chip and this chip vetoes it without a number. Its next frame carries n + 1 where the other chips
       carry n + 2, so the tower combines frames of different events until the next sync.
     - high
     - An ``accept_i`` edge vetoed in slave mode takes its event number and sends no frame. It also ends
       a repeat run, so a later skipped accept takes a record of its own. An edge met by a pending change
       to slave mode is counted only, because it may be the echo of the chip's own ``accept_o``.
     - ``unit-trig``, ``unit-match`` (vetoed edges), ``mode_change``
   * - X1
     - L = 100, W = 8, an event with no hits. 64 streams at about 8 cycles each take over 500 cycles, while
       the oldest window bin expires 168 cycles after the accept, so even empty events use hold entries
       and accepts closer than about 32 bins flag bins truncated.
     - high
     - Each region's walker is sent its next request while its previous stream drains, each region has an
       8-deep stream FIFO, and an empty stream costs one cycle in the merge and one in the sorter.
     - ``unit-match``, ``unit-sort``, ``unit-buf``, ``burst_l100_w8``
   * - X2
     - A prefetched request waits in front of a walker stalled by the frame side. Taken after a sync, at
       age 382 or more, or not held at age 256 or more, it reads a newer bin with the same label.
     - high
     - The fetch ends such a stream expired, so the bin is flagged truncated.
     - ``unit-match``
   * - X3
     - A 300-hit cluster in the oldest bin at L = 100, W = 8 takes 504 cycles from the accept to the last
       body word, because a region's stream must be complete before the sorter drains it, so its bins
       still need hold entries.
     - medium
     - None. The counting sort needs the whole stream, and the holds cover the case.
     - ``make top-extract_timing`` (prints the figure), ``unit-match``
   * - X4
     - An accept at bin 127 with L = 100 and W = 8 closes at once, and the body port stalls for 147 bins.
       The request for bin 23, prefetched at age 104 without the held flag, is taken in the tick into bin
       279. Its age reads 255, and the walker reads the live bin with label 23 instead of hold entry 2.
       Five hits are lost without a flag, and later hits of the live bin become late.
     - high
     - A waiting request's age counts the tick of its own cycle, and its held flag follows that age.
     - ``unit-extract``
   * - X5
     - With a 150-bin stall the same request is taken at age 258 and sets the read bit of the live bin
       with label 23. A request taken at age 384 to 511 reads and may release the hold entry of the bin
       one label wrap younger.
     - medium
     - A request that reaches the read-age limit, or whose bin a sync has lost, is withdrawn from the
       walker port and answered expired by the fetch, so it touches no slot, read bit or hold entry.
     - ``unit-extract``, ``unit-match``
   * - X6
     - Event 1 (E = 23, W = 4) loads bins 20 to 22 as their last reader. Event 2 (E = 24, W = 4) is
       accepted one bin later, and a 60-bin stall moves bins 21 and 22 to hold entries. Event 1 releases
       both after its read, so event 2 loses 25 hits in bins flagged truncated while 4 hold entries are
       free.
     - medium
     - Every allocation claims its window. The claim clears the last-reader flag in the fetch register,
       in the walker's queued requests and in its delivery tags.
     - ``unit-extract``, ``unit-match``, ``burst_l100_w8``

Review of the sign-off constraints and test hooks
-------------------------------------------------

The layout constraints were read against the assembled block, and the product RTL against what is
synthesized. Rows P1 and P2 are fixed in ``syn/constraint.sdc`` and ``syn/cts.tcl``. Rows P3 and P4
are findings of the boundary check that the fix of P1 made possible, P5, P6 and P8 of the layouts
under the new constraints, and P7 and P9 of readings of the sign-off script.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A unit layout timed its ports from the ideal ``clk_i`` edge while its own clock tree reached its
       flops 400 to 450 ps later at WC. Input paths took the insertion delay as setup margin, and the
       clock-tree step paid it back with hold buffers on them, 5,032 in ``plt_mask`` and 694 in
       ``plt_buf``, 18 of them on the worst setup path of ``plt_buf``.
     - high
     - Ports are timed against the virtual clock ``clk_ports``. After the clock tree is built, its source
       latency is set to the mean insertion delay of the unit's own tree at WC, and only then is timing
       repaired. ``syn/sta.tcl`` reads the latency back and fails when it is missing.
     - ``make pnr PNR_UNIT=plt_ctl`` (port clock latency 218.2 ps), ``make pnr PNR_UNIT=plt_timebase``
       (87.6 ps) and ``make pnr PNR_UNIT=plt_cap`` (121.4 ps), each with setup and hold met at WC and BC.
       ``make pnr PNR_UNIT=plt_buf`` added 111 hold buffers after the clock tree (435.3 ps) against 694,
       and meets setup and hold at both corners.
   * - P2
     - No clock uncertainty was set, so every slack figure had no margin for jitter or for the tree of
       the assembled block.
     - medium
     - 100 ps setup and 20 ps hold uncertainty on both clocks.
     - ``make synth``: worst setup slack +980 ps at WC and +1,539 ps at BC before placement. Its boundary
       check reads the setup uncertainty of both clocks back and fails without it. Both stages of
       ``syn/sta.tcl`` read the setup and hold uncertainty of both clocks back and fail below 100 and
       20 ps.
   * - P3
     - The unit runs give every port 600 ps input and 600 ps output delay, and no run bounds a boundary
       path whose part in the driving unit exceeds the receiving unit's input delay while its part in
       the receiving unit exceeds the driving unit's output delay. On the netlist of ``make synth``,
       7 nets were such paths, ``walk_req_valid`` from ``plt_match`` into each ``plt_buf`` (608 to 665 ps
       in ``plt_match``, 950 ps in ``plt_buf``), because the tick of the time base passed through the
       stale term of ``plt_match`` into ``plt_buf``. A first form of the check required both parts within
       their budgets and flagged 444 of 2,283 nets.
     - high
     - ``plt_buf`` and ``plt_match`` load their own copies of the time base from the next value that
       ``plt_timebase`` computes (``tb_next_o``), so no time-base path passes through ``plt_match``. The
       check now passes a net when either unit run bounds its paths (the part in the driving unit within
       the input delay, or the part in the receiving unit within the output delay). Requiring both was
       more than the unit runs need, and no split of 2,400 ps into two budgets fits both.
     - ``make synth``: 0 of 2,300 nets over. The chip outputs of all 54 top-level tests are the same in
       every cycle with and without the copies (``+port_log``).
   * - P4
     - The boundary check charged the delay of the cell driving a boundary net to the driving unit, whose
       run timed that cell against the 2 fF port load of the SDC. A probe of two small kept modules
       passed the check while both unit runs met timing and the whole path missed by 100 ps.
     - medium
     - The driving cell's largest arc delay at the netlist's loads is counted in the receiving part.
     - ``make synth``
   * - P5
     - The port clock latency is the mean insertion delay of the unit's tree at WC, and it is used at BC
       as well. At BC the tree reaches the flops in about 110 ps in ``plt_trig`` against 267.5 ps, so an
       output hold path at BC is judged against a capture about 160 ps later than the assembled block
       would give. ``plt_trig`` ends at -41 ps of hold at BC on ``throttled_o[248]`` and ``plt_frame`` at
       -42 ps on ``derand_level_o``, with every other figure met.
     - medium
     - The sign-off in ``syn/sta.tcl`` measures the routed tree again and times each corner with the
       mean early and late clock arrival of that corner at the register clock pins as the latency of
       ``clk_ports``. The input hold paths at BC, which the single figure made optimistic by 48 to 182 ps,
       are then timed too. The flow still repairs against the figure of the clock-tree step.
     - ``make pnr PNR_UNIT=plt_trig``, results step on the final database: BC hold +2 ps, the output
       misses gone (``throttled_o[248]`` at +107 ps)
   * - P6
     - With 50 ps of hold margin, ``plt_trig`` needed over 5,000 buffers to lift its 3,268 direct
       flop-to-flop and output hold paths by 10 ps, and the resizer stopped at its buffer limit in the
       clock-tree step.
     - medium
     - Hold is repaired to 0 ps, except in ``plt_ctl``, which was laid out and passed with the margin.
     - ``make pnr PNR_UNIT=plt_trig`` (reaches the end of the flow)
   * - P7
     - The sign-off printed PASS with constraints lost from the final SDC, with unconstrained endpoints,
       with a boundary data load untimed, with a kept unit flattened into the glue, with a doubled
       configuration flop, with a port clock latency of 0 ps, and with a partly routed net.
     - medium
     - Each case fails. The pins behind a constant are the only findings let through, and they are
       counted.
     - One deliberate fault per case on copies of final databases and SDCs, each failing the results
       step of ``make pnr`` or ``make synth``
   * - P8
     - ``plt_frame``, repaired to 0 ps of hold against the parasitics of global routing, ended at -2.6 ps
       of hold at BC after detailed routing, from ``read_addr_q[3]`` into the address of the
       derandomizer macro.
     - medium
     - ``plt_frame`` repairs hold with 20 ps to spare (89 hold buffers after the clock tree and 193 after
       global routing). The resizer's buffer limit that P6 met is far off in a unit of this size.
     - ``make pnr PNR_UNIT=plt_frame``: BC hold +7 ps (``seal_word_q[5]`` into the macro write data),
       WC hold +30 ps
   * - P9
     - The sign-off passed with an SDC command it does not read, such as a derate, a logic value on a
       port or an uncertainty between two clocks, each of which moves slack. A plain ``make pnr`` also
       reused a unit layout older than a later change of ``syn/config.mk``, ``syn/cts.tcl``,
       ``syn/hierarchy.tcl`` or the file list, which the flow does not track, and exited 0 when a unit
       stopped with no results.
     - medium
     - The sign-off fails on any SDC command other than the ones it checks, and on a clock, uncertainty
       or latency in another form. ``make synth`` and ``make pnr`` start a flow folder again when a
       result in it is older than one of those files. A unit without results fails ``make pnr``.
     - One deliberate fault per case on copies of the ``plt_timebase`` and ``plt_cap`` databases and
       SDCs, each failing the results step or the target
   * - T1
     - The triplicated register and its voter had upset and glitch nets and a voter port that existed
       only when ``SYNTHESIS`` was undefined, so the simulated RTL was not the synthesized RTL.
     - medium
     - The nets and the port are removed. Testbenches flip a copy flop by force and release just after
       an edge, and glitch a voter by forcing its inputs. The register's assertions treat a copy that
       differs from what it loaded as an upset.
     - ``unit-ctl``, ``counters_tmr``
   * - T2
     - ``plt_top`` and ``plt_tmr_vote`` had no assertions.
     - low
     - ``plt_top`` asserts the port rules of the specification (link handshake, accept pulse, busy from the
       levels, APB response and error cases, known outputs). The voter asserts that its vote is the
       majority of its inputs.
     - ``make top``, ``unit-ctl``
   * - T3
     - ``plt_match`` had about 730 lines of logic, past the house limit of about 600 lines a module.
     - low
     - The accept stage, event numbering, queue entries, skip records and frame order moved to
       ``plt_match_queue``. ``plt_match`` keeps window close, flags, claims, fetch, holds and the seal,
       with its ports unchanged.
     - ``unit-match``, ``unit-extract``, ``unit-proofs``, ``make formal``, ``make top``

Review at the ports
-------------------

The chip was driven at its ports against the interface specification and the register document, and
the sign-off constraints were read against the requirements. Each fault below was shown by a case at the
ports. Rows A1 to A3 are fixed in the RTL, A4 in the constraints and the sign-off, and A5 is a listed
miss of target 1.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - Master mode, L = 25, 3 layers, stretch 32. Layers 4 and 5 rise a cycle apart and stay high, and a
       write of ``COINC`` then sets 2 layers. The group completes on the write and a coincidence is
       taken with no layer edge, and ``accept_o`` rises 8L cycles after the write. Enabling a layer whose
       line is already high beside a stretched layer does the same.
     - high
     - A stretch starts only on a rising edge of the synchronized line of an enabled layer, and a
       coincidence needs a group that holds a layer whose stretch has just started from such an edge.
     - ``coinc_write``
   * - A2
     - ``CENSUS.threshold`` = 255 and a pixel with 260 counted hits. The 8-bit count stops at 255, so
       the pixel is never masked, logged or reloaded.
     - medium
     - The count is one bit wider than the threshold and stops at 256.
     - ``census_threshold``, ``unit-mask``
   * - A3
     - A column line sampled high for one cycle gives a one-cycle ``fast_or_o`` pulse, which the
       synchronizer of a master chip's ``layer_or_i`` on another clock phase can miss, and the
       coincidence is then lost with no count.
     - medium
     - ``fast_or_o`` stays high for at least 2 cycles after each rise. The specification gives
       ``col_or_i`` and ``layer_or_i`` the 2-cycle rule of ``accept_i``.
     - ``fastor_pulse``, the ``fast_or_o`` check of every top-level test, ``unit-trig``
   * - A4
     - The asynchronous inputs were cut with no bound, so no corner limited the delay from a pin to its
       first synchronizer flop or the skew between the layer and column lines.
     - medium
     - A max delay that ignores clock latency bounds each asynchronous input to its first flop at one
       period less the setup uncertainty, and hold is cut there. The sign-off accepts only these
       exceptions and times every bounded path in each corner.
     - ``make pnr PNR_UNIT=plt_trig``, ``make pnr PNR_UNIT=plt_timebase``
   * - A5
     - L = 100, W = 8, a 300-hit cluster in the windows of a burst of 4 accepts at the minimum spacing,
       and a second burst 64 cycles later. Every window bin takes a hold entry in each region, so the
       first burst holds all 64 entries while its frames are read, and nearly every window bin of the
       second burst is flagged truncated.
     - medium
     - None in this release. The specification states that a window bin takes a hold entry in every
       region that has not read it, and the README lists the miss of target 1 with its figures.
     - ``burst_pair_l100_w8``
