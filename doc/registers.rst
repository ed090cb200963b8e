Registers
=========

The host reaches the chip through an APB4 slave on ``clk_i``. Addresses are byte addresses of 12 bits and
every register is 32 bits wide at a word-aligned address. The configuration is held in three copies that
are voted every cycle, the event counters are 32 bits and saturate, and ``irq_o`` reports the sticky status
bits that the host has enabled. The offsets, fields and reset values below are also given in
the register package ``plt_reg_pkg`` and, for software, in the C register header. A unit test keeps the
two in step.

Host interface
--------------

We answer every transfer. A register is read or written without wait states, so ``pready_o`` is high in
the first cycle of the access phase. Only an access to ``MASK_DATA`` waits, because it goes to a golden
mask bank and is answered when the bank acknowledges it. ``pready_o`` is low while the chip is in reset,
so no transfer is taken in reset, and a transfer can start in the first cycle after reset ends.

``pslverr_o`` is raised, and nothing changes, in these cases:

- an address that is not in the map, or that is not word aligned,
- a write to a register of access type RO or RP,
- a write to ``MASK_DATA`` whose ``pstrb_i`` is not ``4'b1111``.

A read of an unmapped address returns 0. ``pstrb_i`` selects the bytes that a write changes on every
writable register, so a byte whose strobe is low keeps its value. A write with no strobe set changes
nothing. ``pprot_i`` is ignored.

Register data are sampled in the setup phase of a read, one cycle before the data are returned. A written
value is in force on ``cfg_o`` from the cycle after the access phase. Note that if the setup phase of a
transfer falls in reset and the master holds the access phase until reset ends, the transfer is answered
one cycle late, with a single wait state.

Register map
------------

The access types are RW (read and write), RO (read only), W1C (write 1 to clear), WC (a write with any
strobe set clears the register) and RP (read only, a read pops an entry). Reserved bits read as 0 and
ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``CTRL``
     - RW
     - 0xFFFF0002
     - Trigger mode, sweep, census and throttle enables, layer enable
   * - 0x004
     - ``TRIGGER``
     - RW
     - 0x00320432
     - Trigger latency L, window W, late limit
   * - 0x008
     - ``COINC``
     - RW
     - 0x00100308
     - Layer stretch, coincidence layers, dead time
   * - 0x00C
     - ``THROTTLE``
     - RW
     - 0x00C80FA0
     - Hot-column throttle interval and count
   * - 0x010
     - ``CENSUS``
     - RW
     - 0x00141388
     - Census dwell and threshold
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0x00000000
     - Interrupt enables, one per bit of ``IRQ_STATUS``
   * - 0x040 to 0x05C
     - ``COL_MASK0`` to ``COL_MASK7``
     - RW
     - 0x00000000
     - Column mask of the fast-OR. Bit i of ``COL_MASKn`` is column 32n + i, and 1 removes the column.
   * - 0x080
     - ``STATUS``
     - RO
     - input
     - Busy, mask initialization done, census log overflow, census column, census drops
   * - 0x084
     - ``LEVEL``
     - RO
     - input
     - Trigger queue entries and derandomizer words
   * - 0x088
     - ``ECC_DOUBLE``
     - RO
     - 0x00000000
     - Location of the last double-bit error in the golden mask
   * - 0x08C
     - ``IRQ_STATUS``
     - W1C
     - 0x00000000
     - Sticky interrupt bits
   * - 0x0A0 to 0x0BC
     - ``THROTTLED0`` to ``THROTTLED7``
     - RO
     - input
     - Columns removed from the fast-OR by the throttle. Bit i of ``THROTTLEDn`` is column 32n + i.
   * - 0x0C0
     - ``MASK_SELECT``
     - RW
     - 0x00000000
     - Golden mask word for ``MASK_DATA``
   * - 0x0C4
     - ``MASK_DATA``
     - RW
     - none
     - The selected golden mask word, 1 = masked. Accesses wait for the bank.
   * - 0x0C8
     - ``CENSUS_LOG``
     - RP
     - 0x00000000
     - Oldest entry of the census log
   * - 0x100 to 0x134
     - ``CNT_*``
     - WC
     - 0x00000000
     - Event counters, listed under Counters

Configuration fields
--------------------

.. list-table::
   :header-rows: 1
   :widths: 14 10 18 10 48

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``CTRL``
     - 31:16
     - ``layer_enable``
     - 0xFFFF
     - Bit i enables ``layer_or_i[i]`` for the coincidence
   * - ``CTRL``
     - 3
     - ``throttle_enable``
     - 0
     - Hot-column throttle on
   * - ``CTRL``
     - 2
     - ``census_enable``
     - 0
     - Noise census on
   * - ``CTRL``
     - 1
     - ``sweep_enable``
     - 1
     - Mask latch sweep on
   * - ``CTRL``
     - 0
     - ``mode``
     - 0
     - 0 = slave (``accept_i``), 1 = master (coincidence)
   * - ``TRIGGER``
     - 22:16
     - ``late_limit``
     - 50
     - Late limit in bins
   * - ``TRIGGER``
     - 11:8
     - ``window``
     - 4
     - Window W in bins
   * - ``TRIGGER``
     - 6:0
     - ``latency``
     - 50
     - Trigger latency L in bins
   * - ``COINC``
     - 25:16
     - ``dead_time``
     - 16
     - Dead time after a coincidence, in cycles
   * - ``COINC``
     - 10:8
     - ``layers``
     - 3
     - Consecutive enabled layers that make a coincidence
   * - ``COINC``
     - 5:0
     - ``stretch``
     - 8
     - Stretch of a layer edge, in cycles
   * - ``THROTTLE``
     - 23:16
     - ``count``
     - 200
     - Rising edges per interval above which a column is throttled
   * - ``THROTTLE``
     - 15:0
     - ``interval``
     - 4000
     - Throttle interval in cycles
   * - ``CENSUS``
     - 23:16
     - ``threshold``
     - 20
     - Hits per dwell above which a pixel is masked
   * - ``CENSUS``
     - 15:0
     - ``dwell``
     - 5000
     - Dwell per column in bins

A value outside its range is clamped to the nearest limit when it is written, and the register then reads
back the clamped value. The clamp applies to the field after the byte strobes have merged the new bytes
with the old ones.

======================  =================  ==================
Field                   Range              Written 0 reads
======================  =================  ==================
``latency``             25 to 100          25
``late_limit``          25 to 100          25
``window``              1 to 8             1
``stretch``             1 to 32            1
``layers``              2 to 4             2
``dead_time``           8 to 1023          8
======================  =================  ==================

Triplicated configuration
-------------------------

Every configuration bit (all fields above, ``IRQ_ENABLE`` and ``COL_MASK0`` to ``COL_MASK7``, 369 bits)
is stored three times. The bitwise majority of the three copies drives ``cfg_o`` and the read data, and
every copy is reloaded with the majority in every cycle. An upset of one copy is therefore gone one cycle
after it appears and never reaches ``cfg_o``. Each cycle in which the copies disagree adds one to
``CNT_TMR`` and sets ``IRQ_STATUS.tmr``, however many bits differ.

Each copy has its own voter, and ``cfg_o`` and the read data come from the voter of copy 0. A glitch in
that voter therefore shows on ``cfg_o`` and on a read in the cycle in which it occurs, and it is
corrected and counted one cycle later. On a write, each copy takes the bytes and fields that the write
leaves alone from its own voter.

If two copies of one bit are upset in the same cycle, the majority takes the upset value and all three
copies adopt it. The event is counted like a single upset, so software that cares should read the
configuration back after a ``tmr`` interrupt and rewrite it.

One copy is stored inverted and the copies carry keep attributes so that synthesis cannot merge them.
The copies are ``u_cfg_tmr.copy0_q``, ``copy1_q`` (inverted) and ``copy2_q`` in the netlist.

Status registers
----------------

The status registers show the inputs of the cycle in which the read is sampled.

.. list-table::
   :header-rows: 1
   :widths: 14 10 22 54

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``STATUS``
     - 23:16
     - ``census_drops``
     - Census hits dropped without a coverage check since the census was last enabled, saturating at
       255. The hits discarded when the census stops are counted three cycles after the new ``CTRL``
       value is in force, and the restart from 0 shows from the cycle after the enable is in force.
   * - ``STATUS``
     - 15:8
     - ``census_col``
     - Column the census is watching
   * - ``STATUS``
     - 2
     - ``census_overflow``
     - The census log has overflowed
   * - ``STATUS``
     - 1
     - ``init_done``
     - Golden mask initialization has finished
   * - ``STATUS``
     - 0
     - ``busy``
     - ``busy_o``
   * - ``LEVEL``
     - 20:16
     - ``queue_entries``
     - Trigger queue entries in use
   * - ``LEVEL``
     - 11:0
     - ``derand_words``
     - Derandomizer words written or reserved for a trailer, and not yet read
   * - ``ECC_DOUBLE``
     - 10:8
     - ``region``
     - Bank of the last double-bit error
   * - ``ECC_DOUBLE``
     - 7:0
     - ``word``
     - Word of the last double-bit error

``ECC_DOUBLE`` is loaded at every double-bit error and keeps the location until the next one or reset.

Interrupts
----------

Each bit of ``IRQ_STATUS`` is set by its source and stays set until the host writes 1 to it. ``irq_o`` is
high while any bit is set whose ``IRQ_ENABLE`` bit is set.

=====  ====================  =============================================================================
Bit    Name                  Set when
=====  ====================  =============================================================================
0      ``ecc_double``        a double-bit error is found in the golden mask
1      ``census_log``        the census log is not empty (set again in every cycle while it holds entries)
2      ``census_overflow``   the census log overflow flag rises
3      ``skipped``           an accept is skipped because the trigger queue is full
4      ``busy``              ``busy_o`` rises
5      ``tmr``               the configuration copies disagree
6      ``hit_overflow``      a hit is dropped because a region buffer is full
7      ``init_done``         golden mask initialization finishes
=====  ====================  =============================================================================

A source seen in cycle t sets its bit in cycle t + 2, and ``irq_o`` follows the bit one cycle later. A clear
whose access phase ends by cycle t + 1 leaves that bit set, and one that ends in cycle t + 2 or later clears
it.
Because ``census_log`` is a level, the host should drain ``CENSUS_LOG`` before it clears that bit.

Golden mask access
------------------

``MASK_SELECT`` names one 32-bit word of the golden mask. ``region`` (bits 10:8) is the region bank and
``word`` (bits 7:0) is the column in the region times 8 plus row / 32. Bit i of the word is row
32 x (``word`` mod 8) + i of that column. A read of ``MASK_DATA`` returns the corrected word. A write of
``MASK_DATA`` replaces the word and reloads the column into the matrix latches. The word changes two cycles
before ``pready_o`` is high, and that cycle is the write cycle that the hit lookups see.

A write of ``MASK_DATA`` must set all four strobes. A partial word would need a read-modify-write outside
the bank arbiter, where it could undo a census write to the same word, so it is refused with
``pslverr_o``. The transfer waits in the access phase until the bank acknowledges the request. The bank
serves hit lookups, the sweep and the census first, so the wait grows with their load.

Census log
----------

A read of ``CENSUS_LOG`` returns the oldest entry and removes it from the log. An empty log reads as 0.
The log holds 16 entries. A pixel masked while the log is full is masked but not logged, and sets
``STATUS.census_overflow``, which stays set until reset.

=====  ===========  =====================================
Bits   Field        Meaning
=====  ===========  =====================================
16     ``valid``    The entry is valid
15:8   ``col``      Column of the masked pixel (0 to 255)
7:0    ``row``      Row of the masked pixel
=====  ===========  =====================================

Counters
--------

The counters are 32 bits and stop at 0xFFFFFFFF. A write with at least one strobe set clears a counter,
whatever the data. Counters marked per region count the number of regions that report the event in a
cycle, so they can grow by up to 8 per cycle.

======  ==============================  ==========  =================================================
Offset  Name                            Per region  Event
======  ==============================  ==========  =================================================
0x100   ``CNT_HIT_STORED``              yes         Hit stored in a buffer
0x104   ``CNT_HIT_OVERFLOW``            yes         Hit dropped, buffer full
0x108   ``CNT_HIT_LATE``                yes         Hit dropped, late or beyond the horizon
0x10C   ``CNT_HIT_MASKED``              yes         Hit dropped, pixel masked in the golden mask
0x110   ``CNT_COL_RELOAD``              yes         Column reload requested by a mask leak, the
                                                    census or a host write
0x114   ``CNT_LATCH_MISMATCH``          yes         Sweep column whose latches differed from the
                                                    golden mask
0x118   ``CNT_ECC_CORRECTED``           yes         Single-bit error corrected in the golden mask
0x11C   ``CNT_ECC_UNCORRECTABLE``       yes         Double-bit error in the golden mask
0x120   ``CNT_CENSUS_MASK``             no          Pixel masked by the census
0x124   ``CNT_ACCEPT``                  no          Trigger accept
0x128   ``CNT_VETO``                    no          Coincidence, ``accept_i`` edge or due accept vetoed
0x12C   ``CNT_SKIPPED``                 no          Accept skipped, trigger queue full
0x130   ``CNT_FRAME``                   no          Frame written
0x134   ``CNT_TMR``                     no          Cycle with disagreeing configuration copies
======  ==============================  ==========  =================================================

An event presented in cycle t is seen by a read whose setup phase is in cycle t + 3 or later. A hit dropped
as masked is presented in its list-write cycle, and a hit stored, dropped as late or dropped for a full
buffer in the cycle after. A clear takes effect at the end of the access phase, and events presented in that
cycle and the two before it are counted after the clear, so no event is lost.
