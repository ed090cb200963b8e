Pallet-ROC interface specification
==================================

Pallet-ROC is the digital periphery of a 256 x 256 pixel readout chip. The matrix delivers discriminator
hits on eight region ports, each serving 32 columns. The periphery stores every hit for 128 time bins,
matches the stored hits to trigger accepts, and ships the hits of each trigger window as an event frame
inside Reed-Solomon protected blocks on a 32-bit link. It also drives the chip fast-OR, finds layer
coincidences in master mode, keeps an ECC-protected golden copy of the pixel mask, repairs the mask
latches, and masks noisy pixels on its own.

This document specifies what is seen at the ports and in the registers. The registers are listed in
"Registers", section "Register map".

Clocking and reset
------------------

There is one clock, ``clk_i``, at 400 MHz (2.5 ns). Every other rate is an enable derived from it.

- A time bin is 8 cycles (20 ns). The bin counter is 8 bits and wraps after 256 bins (5.12 us).
- A link word slot is 40 cycles (10 Mword/s, 320 Mb/s).

``rst_ni`` is asserted asynchronously and released through a two-flop synchronizer. If ``rst_ni`` is first
sampled high at the end of cycle r, the chip is out of reset from cycle r + 2. While the chip is in reset no
port accepts a transfer. ``hit_ready_o``, ``pready_o`` and ``link_valid_o`` are low, and the
configuration chain outputs are low. The region ports stay closed after reset until the golden mask is
initialized (256 cycles). A host access to the golden mask in that time waits for the end of the
initialization. A transfer offered in the first cycle in which a ready is high is taken normally. An
``accept_i`` or ``sync_i`` that is high as reset ends counts as a rising edge.

Ports
-----

=====================  =========  ======  =====================================================
Port                   Direction  Width   Description
=====================  =========  ======  =====================================================
``clk_i``              in         1       Clock, 400 MHz
``rst_ni``             in         1       Asynchronous reset, active low
``hit_valid_i``        in         8       Region port valid, one bit per region
``hit_ready_o``        out        8       Region port ready
``hit_i``              in         8 x 27  Region hit: column in region (5), row (8), Gray bin (8),
                                          ToT (6), most significant field first
``bin_gray_o``         out        8       Current time bin, Gray code, to the matrix
``col_or_i``           in         256     Column fast-OR lines, asynchronous
``cfg_col_o``          out        8 x 5   Configuration chain column select
``cfg_capture_o``      out        8       Configuration chain capture
``cfg_shift_o``        out        8       Configuration chain shift
``cfg_update_o``       out        8       Configuration chain update
``cfg_data_o``         out        8 x 8   Configuration chain data to the matrix
``cfg_data_i``         in         8 x 8   Configuration chain data from the matrix
``fast_or_o``          out        1       Chip fast-OR
``layer_or_i``         in         16      Layer fast-OR lines (master mode), asynchronous
``accept_i``           in         1       Trigger accept (slave mode), asynchronous
``accept_o``           out        1       Trigger accept (master mode)
``busy_o``             out        1       Busy to the tower
``ext_busy_i``         in         1       Busy from the tower, asynchronous
``sync_i``             in         1       Tower sync, asynchronous
``chip_id_i``          in         8       Chip identifier, static
``link_data_o``        out        32      Link word
``link_valid_o``       out        1       Link valid
``link_ready_i``       in         1       Link ready
``paddr_i`` ...        in/out     APB4    APB4 slave, 12-bit address, 32-bit data, same clock
``irq_o``              out        1       Interrupt, level
=====================  =========  ======  =====================================================

``col_or_i`` and ``layer_or_i`` must stay high and then low for at least 2 cycles each, as ``accept_i`` and
``sync_i`` must. A shorter pulse, or a shorter low gap between two pulses, may be missed.

Time base
---------

The bin counter advances every 8 cycles and ``bin_gray_o`` shows its Gray code (``g = b ^ (b >> 1)``).
The matrix stamps every hit with the value of ``bin_gray_o`` at the hit time, so the chip and the matrix
share one time base. The age of a bin is ``current bin - bin`` modulo 256.

A rising edge of ``sync_i`` clears the bin counter and the event number. If ``sync_i`` is first sampled
high at the end of cycle c, ``bin_gray_o`` shows bin 0 in cycle c + 3, and that cycle is the first of the
bin. ``sync_i`` must stay high and then low for at least 2 cycles each.

The chip counts the bins since the last sync, starting from 0 at the sync. After a reset, the count starts
when the region ports open. For a quarantine of Q bins after a sync or after the ports open, no bin is
live. Q is the larger of the late limit and 50 bins (the 1 us within which the matrix delivers a hit). The
late limit is taken in the cycle before bin 0 is shown after a sync, and two cycles before the ports open
after a reset. After the quarantine, a bin is live when its age is at most ``min(127, since - Q)``. Hits of
bins that are not live are dropped, and a window bin that is not live is flagged truncated.

This rule keeps hits stamped in the old time base out of every frame, because the matrix can still deliver
them after the sync or while the ports were closed. A hit stamped d bins before the sync and delivered n
bins after it reads as age n - d of the new count. The quarantine must therefore cover the full delivery
time, and not only the late limit.

Region ports
------------

Each region port is valid/ready. A transfer takes place in a cycle with ``hit_valid_i`` and
``hit_ready_o`` both high. Ready is low for the cycle after each transfer, so a port carries at most one hit
every two cycles. The matrix presents hits in its own row-priority order, up to 1 us after their bin, so
neither bin order nor column order is assumed.

Each transferred hit is checked against the golden mask and then written to the buffer. The decision is
made in the list-write cycle, which is 4 cycles after the transfer cycle, with the bin counter and the late
limit of that cycle. Let ``a`` be the age of the hit's bin in that cycle. Exactly one of these happens:

==============================================  ===============================================  ===============
Condition, checked in this order                Outcome                                          Counter
==============================================  ===============================================  ===============
pixel masked in the golden mask                 dropped, its column is reloaded at once          masked hits
bin not live (``a`` >= 128, quarantine)         dropped                                          late hits
``a`` > late limit, or the bin was              dropped, the bin is flagged late                 late hits
already read
region buffer full (256 hits)                   dropped, the bin is flagged truncated            overflow drops
otherwise                                       stored                                           accepted hits
==============================================  ===============================================  ===============

The mask check uses the golden mask as it was in the cycle after the transfer (the lookup cycle). A mask
write takes effect for every hit whose lookup comes after the write cycle.

A late flag is set only while the bin is within the horizon (age 127 or less). It then appears in every
frame whose window holds that bin. A bin counts as read once the first event that covers it has started
reading it. With a constant late limit this never makes a hit late, because an event is read only after its
window has closed. It matters when the late limit is raised after an accept.

Triggers
--------

Every accept gets the next 16-bit event number, starting at 0 after reset or sync. Its window is the W bins
ending at bin E, where E is the accept bin minus L. L (25 to 100 bins), W (1 to 8 bins) and the late limit
(25 to 100 bins) are taken when the accept is registered. In master mode the accept is registered in the
first cycle of ``accept_o``, so it takes W and the late limit of that cycle and the L of its coincidence. A
change of L cannot reach a coincidence in flight, because it waits until none is (see below).

- **Slave mode.** Each rising edge of ``accept_i`` is one accept. ``accept_i`` must stay high and then low
  for at least 2 cycles each. The accept bin is the bin shown on ``bin_gray_o`` in the cycle at whose end
  ``accept_i`` is first sampled high. ``accept_o`` stays low.
- **Master mode.** The 16 ``layer_or_i`` lines are synchronized and gated by the layer enable mask. Only a
  rising edge of an enabled line starts its stretch, which lasts the programmed 1 to 32 cycles. Because the
  stretch is counted from the sampled edge, edges that reach the pins together can start their stretches a
  cycle apart. A coincidence is the first cycle in which n adjacent layers (n from 2 to 4) are stretched
  together, and it needs the edge that completes its group. A register write (of ``COINC``,
  ``layer_enable`` or ``mode``) therefore never makes one. A group that completes while another group is
  complete makes no new coincidence. A disabled layer never fires, so it breaks every group that spans it.

  A coincidence is vetoed while ``busy_o`` or ``ext_busy_i`` is high, while a latency or mode change is
  pending, and in the D - 1 cycles after the previous taken coincidence, where D is the dead time in force
  when that one was taken. A coincidence is taken, vetoed or ignored according to the mode in force four
  cycles after its completing edge was sampled. ``accept_o`` rises exactly 8L cycles after the cycle at
  whose end the completing ``layer_or_i`` edge was first sampled, and stays high for 4 cycles. The accept
  bin is the bin of the first cycle in which ``accept_o`` is high, so E is the bin of the completing edge.
  ``accept_i`` is ignored, except that while a change is pending each of its rising edges is counted in
  ``CNT_VETO``, with no event number.
- While a change of mode or of L is pending, every coincidence and every rising edge of ``accept_i`` is
  vetoed and counted in ``CNT_VETO``. A change takes effect only when no coincidence is in flight. In
  slave mode the delay line is empty, so a change made in slave mode takes effect at once.
- A change from master to slave mode also waits until ``accept_o`` has been low for 16 cycles, so that
  the tower's echo of the last accept meets the pending change and is vetoed. This holds for an echo
  that is first sampled high on ``accept_i`` at the end of a cycle at most 17 cycles after the first
  cycle of ``accept_o``. A later echo is taken as a slave accept.
- An accept is also vetoed and counted in ``CNT_VETO`` when the trigger queue has no room for it (see
  Events and frames). In slave mode this applies to the ``accept_i`` edge. In master mode it is decided
  when the accept is due, and ``accept_o`` then stays low for it.

A rising edge of ``accept_i`` that is vetoed in slave mode still takes its event number, so the chip's
numbering stays in step with the tower. No frame is sent for it, and ``CNT_VETO`` counts it. The receiver
sees a missing event number from this chip. An ``accept_i`` edge vetoed while a change to slave mode is
pending takes no event number, because it cannot be told apart from the echo of the chip's own
``accept_o``. A coincidence vetoed in master mode, or an accept due from the delay line that is vetoed and
never appears on ``accept_o``, takes no event number either, because no other chip sees it. None of these
is an accept, and none is counted in ``CNT_ACCEPT``.

The chip fast-OR ``fast_or_o`` is the OR of the synchronized column lines, less the columns in the column
mask and the columns throttled as hot. It rises in the fourth cycle after the cycle at whose end an open
column line is first sampled high, and falls in the fourth cycle after the cycle at whose end the last open
line is first sampled low. It follows a ``COL_MASK`` write, or a column's throttle, from the second cycle
after the write or the throttle is in force. After each rise it stays high for at least 2 cycles, even if
the lines fall or are masked sooner, to meet the 2-cycle rule of the tower's layer input that it feeds.

A column with more than the programmed number of rising edges in a throttle interval is removed from the OR
for the next interval. Throttle intervals run back to back from reset. A new interval length applies to the
running interval, and a new count applies from the next one. Edges are counted even while
``throttle_enable`` is clear. A column that went over its count in the interval in which the throttle is
enabled is therefore throttled at the end of that interval.

``busy_o`` is high while the derandomizer holds more than 1,536 words or the trigger queue holds 12 or more
events. The word count includes the trailer word that a frame reserves when its body ends, before the
trailer is written at the seal.

Events and frames
-----------------

**Queue.** An accepted event waits in a 16-entry trigger queue from its accept until its trailer is sealed.
An event with repeats (see below) keeps its entry after the seal until the frames of all its repeats are
written, and it counts as held in the queue until then. If an accept finds the queue full, its event becomes
a skipped event. Up to 16 skipped events are recorded with their event number, E and W. Beyond that, a
skipped event is counted as a repeat of the youngest event held, which is a queue entry or a record,
whichever was accepted last. The frame of a repeat carries its own event number and repeats that event's E
and W with the window-unknown flag set.

The repeats of an event continue its numbering, so a skipped event becomes a repeat only if no sync and no
vetoed ``accept_i`` edge have come since the youngest event held was accepted, and that event has fewer
than 65,535 repeats. Otherwise it takes one of 16 spare records, with its own event number, E and W, and
becomes the youngest event held. A record is freed once the frames of the record and of its repeats are
written to the derandomizer.
While the queue holds 16 events and all 32 records are in use, there is no room. Every accept is then
vetoed (see Triggers), even one that would otherwise be a repeat, until a record or an entry is freed.

Every accept yields exactly one frame, and frames leave in accept order. The event number of every frame
is the number after that of the previous accept or vetoed ``accept_i`` edge, and the first of them after a
reset or a sync gets 0. This holds whether the accept got a queue entry, a record or a repeat.

**Close and read.** An event closes at the bin tick at which the age of E passes the event's late limit.
From then on every hit of its window is either stored or flagged late. Closed events are read in queue
order. For each window bin, oldest first, the hits of regions 0 to 7 are read in turn, and each region's
hits of that bin are put in column order, keeping arrival order within a column. A frame therefore holds
its hits in bin order, then global column order, then arrival order. Reading frees nothing, so a hit in
two overlapping windows appears in both frames.

**Horizon and holds.** A bin leaves the horizon when its age reaches 128. If an unfinished event still
needs the bin, it takes one of the 8 hold entries in every region that has not yet read it, whether or not
that region holds hits of the bin, and the region keeps its hits there until the last such event has read
them. Accepts that come close together can therefore use every hold entry of every region. A bin is
flagged truncated if no hold entry is free, if its read has not started by age 382 (a hold entry is freed
at age 384), or if it is lost for any other reason before it is read. The read of a bin starts in a region
when the region's hits of that bin are taken into the column sorter.

**Seal.** The trailer of a frame is written once its newest window bin E has left the horizon and every
older frame has been sealed. The late flag of a bin is final at that point. The body of a frame can leave on
the link before its trailer is sealed.

**Flags.** Bit k of the truncated and late masks refers to bin E - k. Bits W and above are zero.

==================  ==================================================================================
Flag                Set for a window bin when
==================  ==================================================================================
truncated           a hit of that bin was dropped because its region buffer was full; or the bin was
                    not live at the accept; or it left the horizon before it was read and could not be
                    held; or a sync came before it was read.
late                a hit of that bin was dropped as late while the bin was within the horizon; or a sync
                    came while the bin was within the horizon and the frame was not yet sealed.
==================  ==================================================================================

The late bit of a window bin that was not live at the accept may have either value.

A skipped frame has all W truncated bits set and its late mask is zero, whatever hits and syncs its window
saw. It carries no hits, so a late bit would tell the receiver nothing more.

Every hit that reaches the chip within the late limit and is not masked appears in every frame whose window
holds its bin, unless that bin is flagged.

**Frame format.** A frame is two header words, its hit words, and one trailer word. Every word carries its
type in bits 31:30.

=========  ========  =====================================================================
Word       Bits      Field
=========  ========  =====================================================================
header 0   31:30     type ``01``
           29        0
           28:21     chip ID (``chip_id_i``)
           20:5      event number
           4:0       zero
header 1   31:30     type ``01``
           29        1
           28:21     window end bin E
           20:17     window length W, 1 to 8
           16:0      zero
hit        31:30     type ``10``
           29:22     column, 0 to 255 (region x 32 + column in region)
           21:14     row
           13:6      bin (binary)
           5:0       ToT
trailer    31:30     type ``11``
           29:18     number of hit words in the frame
           17:10     truncated mask
           9:2       late mask
           1         skipped event, a record or a repeat (no hits)
           0         window unknown (a repeat)
pad        31:0      ``0x00000000``
=========  ========  =====================================================================

Link
----

Frames are packed back to back into blocks. A block is one marker word ``0x5A5AA5A5``, 59 data words and 4
parity words, 64 words in all. The parity is RS(255,239) shortened to 252 bytes, over GF(2^8) with the
polynomial x^8+x^4+x^3+x^2+1, generator roots alpha^0 to alpha^15, alpha = 2. The message is the 236 bytes
of the 59 data words, each word most significant byte first, and the 16 parity bytes follow in the same
byte order. The marker is outside the code.

The encoder's constant multipliers are polynomial-basis products reduced by the field pentanomial, as in
Sections 3.2 and 3.3 (irreducible polynomials and polynomial basis multiplication over GF(2^m)) of "Novel
Implementation of Finite Field Multipliers over GF(2m) for Emerging Cryptographic Applications".

A block starts only when a frame word is ready to send. Once started it is completed, and a data slot for
which no frame word is ready carries a pad word. Pad words can fall anywhere between frame words, and the
receiver drops them.

``link_valid_o`` rises only at the start of a word slot (every 40 cycles) and stays high, with
``link_data_o`` stable, until the cycle in which ``link_ready_i`` is high. It is then low until the next
slot start. If the handshake falls in the last cycle of a slot, or in one of its last 5 cycles for a data
word, ``link_valid_o`` also stays low through the next slot. The link therefore carries at most one word per
40 cycles. A receiver locks to the block boundary after it has seen the marker three times 64 words apart,
and drops lock when two expected markers are missing. After a chip reset the link starts a new block.

Golden mask and configuration chains
------------------------------------

The golden mask holds one bit per pixel (1 = masked) in eight region banks with SEC-DED protection. It is
all unmasked after reset. The chip keeps the pixel mask latches equal to it through one configuration chain
per region. The matrix holds a 256-bit shift register SR per region.

- ``cfg_capture_o`` high for one cycle loads SR with the latches of column ``cfg_col_o`` (SR bit i is row i).
- ``cfg_shift_o`` high for one cycle shifts SR by 8 bits. During that cycle ``cfg_data_i`` shows SR[7:0],
  and SR becomes ``{cfg_data_o, SR[255:8]}``.
- ``cfg_update_o`` high for one cycle loads the latches of column ``cfg_col_o`` from SR.

At most one of the three is high in a cycle, and ``cfg_col_o`` is stable from capture to update. A sweep
visits every column of a region in turn with a capture, 32 shifts that bring the golden column in (rows 0
to 7 first) while the latch values come out, and an update only if they differ. A column is also reloaded
at once after a mask leak (a hit from a pixel that is masked in the golden mask), a census decision or a
host write to the mask. Reload requests are kept one per column, and the requests for a column merge until
its reload starts. A region serves them round robin from the column after its last reload. While the sweep
is on, a sweep column runs between two reloads and at most one reload runs between two sweep columns, so a
latch upset is repaired within 8 us. A column visit takes 34 cycles when the bank keeps up.

The same sweep reads every golden word. A single-bit error is corrected and written back. A word with a
double-bit error is rewritten as all masked, its address is latched and an interrupt is raised.

Noise census
------------

The noise census watches one column (256 pixels) at a time for the programmed dwell. Every hit of that
column that passes the golden-mask check enters an 8-entry census queue with its bin. A hit is counted only
if no accept window covers its bin. This is known once the bin is 109 bins old (the check age), because no
accept with L up to 100 and W up to 8 can cover an older bin. Each entry is therefore checked when its own
bin reaches the check age, regardless of its place in the queue, and one entry is checked per cycle. The
check age does not depend on the programmed L and W, so writing them during a dwell does not change which
hits are counted.

At the end of the dwell the census takes no more hits and waits until its queue is empty, which takes at
most 110 bins. Every pixel with more than the programmed number of counted hits is then masked in the
golden mask and logged, and its column is reloaded. The census then moves to the next column. A census
sweep is 256 dwells. A ``CENSUS`` write takes effect at once. The running dwell then ends at the first bin
tick at which it has lasted the new dwell, and the threshold in force when the column is masked applies.

A hit that cannot be checked against the coverage of its bin is dropped and not counted. This happens when
it finds the queue full, or when its bin is not live (see Time base) on arrival or stops being live before
the check, after a sync for example. Hits waiting when the census is disabled are dropped too (see below).
Each drop is counted in ``STATUS.census_drops``. We drop such hits rather than size the queue for the worst
case. A shower cluster can put a few hundred hits into one column within a bin, and each would wait for the
check age, while a noisy pixel at 100 kHz has on average 0.2 hits waiting. A dropped hit of a noisy pixel
only delays its masking, but a hit counted without its check could mask a quiet pixel of a cluster that lies
in a trigger window.

Clearing ``census_enable`` acts as follows, depending on what the census is doing.

==========================================  ============================================================
Census phase when the enable is cleared     Outcome
==========================================  ============================================================
Dwell                                       The census stops at once. The hits in its queue are
                                            discarded without a check and counted in
                                            ``STATUS.census_drops``.
Waiting for the queue to empty after the    The same as during the dwell. No pixel of the column is
dwell                                       masked.
Masking and logging the column              The golden word being written is completed and its pixels
                                            are logged. No later word of the column is written.
==========================================  ============================================================

The counts are cleared when the census stops. When the enable is set again, a new dwell starts on the same
column and ``STATUS.census_drops`` restarts from 0.

Where requests meet
-------------------

=========================================================  =================================================
Requests                                                   Outcome
=========================================================  =================================================
Mask write (host, census, scrub) and a hit lookup of the   The lookup sees the value after the write only if
same word                                                  it is issued after the write cycle.
Scrub write-back and a host or census write to one word    Each write is a read-modify-write of its own. The
                                                           newer write is never lost.
Column reload and hits from the same column                Hits checked before the golden write are judged
                                                           by the old value. The latch state does not
                                                           change the frame content, which follows the
                                                           golden mask only.
Column reload and a golden write to the same column        The reload may load the word as it was before
                                                           the write, and the reload of the write follows.
Late-limit write and a hit in the capture pipeline         The value in the hit's list-write cycle decides.
L, W or late-limit write and an accept                     The values in the cycle the accept is registered
                                                           are used. A write within 4 cycles of an accept
                                                           may fall on either side.
``accept_i`` and ``sync_i`` sampled within 4 cycles of     The order is free. The accept, or the vetoed
each other                                                 edge, is numbered either before or after the
                                                           sync.
Accept and a window bin leaving the horizon in one cycle   The bin is held, as at any other expiry.
Two accepts with overlapping windows                       Each frame holds every hit of its window.
Sync while events are pending                              Every unread window bin is flagged truncated, and
                                                           every window bin still within the horizon is
                                                           flagged late, except in skipped frames. The
                                                           frames still leave in order.
=========================================================  =================================================

Reset and sync
--------------

A reset clears every buffered hit, every pending event and the derandomizer. Frames not yet sent are lost,
the event number restarts at 0, and the link restarts with a new block. The tower must send a sync after a
chip reset before the chip's event numbers agree with the other chips. A sync expires every buffered bin
at once, stops every read in progress, and restarts the event number. Frames already built and pending
events are still sent, with the flags given above and the event numbers they were given.

A sync does not wait for the trigger queue or the skipped events to drain. The first accept after it gets
event number 0 even when the queue and the first 16 records are full, because it then takes a spare record
instead of repeating an event from before the sync. A change of mode can leave the chip's numbering apart
from that of the other chips, so the tower should send a sync after it before it relies on the chip's event
numbers again.
