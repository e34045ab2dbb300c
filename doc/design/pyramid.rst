================
Pyramid builder
================

The pyramid builder (``asw_pyr``) turns a rendered colour frame into levels of 8-bit luma. Each segment builds one strip of 8 output rows of one level. It reads the input rows that the strip needs, two above and two below as well, filters them with the binomial kernel (1, 4, 6, 4, 1) in both directions, keeps every second sample and writes the strip as one row of 8x8 luma tiles. Level 0 is read from the colour frame and converted to luma on the way in, and level l is read from level l - 1. The arithmetic is the one under "Pyramid" in the interface specification, and nothing here changes it.

No state crosses a strip, so the result does not depend on where strips fall, and the end of a strip is the only preemption point. The unit ignores ``preempt``.

Strip set-up
============

A start names the strip by its index over all levels of the job. The control (``asw_pyr_ctrl``) walks the levels one a cycle, subtracting each level's strip count ``ceil(H_l / 8)`` and adding up the level sizes, until the index falls inside a level. It then works out the rows that the strip reads and the address of each input tile row. For a strip s of a level whose input is ``Hin`` rows high, the rows are

* ``R0 = max(16s - 2, 0)`` to ``R1 = min(16s + 16, Hin - 1)``, at most four tile rows;
* fed as 19 rows ``clamp(16s - 2 + t, R0, R1)`` for t from 0 to 18.

For example, the first strip of a 29-row level reads rows 0 to 16 and feeds row 0 three times, and the last strip of a 37-row frame (s = 2) reads rows 30 to 36 and feeds row 36 thirteen times. A colour frame's pitch is arbitrary, so the base of the first input tile row is a bit-serial multiply over the nine bits of the tile row. The other products (level pitch in 256-byte units times a tile row or a strip) are below 16 bits. Set-up takes 16 to 19 cycles, one more for each level passed.

Read order and feed
===================

The strip is read by strip column, 8 input pixels wide and 19 rows deep, from left to right. The planner (``asw_pyr_read``) sends one burst for each tile of a column with only the rows that the strip needs. A colour tile row is one 32-byte beat, so the burst covers beats ``R0 mod 8`` to ``R1 mod 8`` of that tile. A luma tile holds four rows a beat, so the first and last beats may carry rows that the feeder skips. A column of a level-0 strip away from the frame edges is four bursts of 2, 8, 8 and 1 beats.

Every burst reserves its beats in a FIFO of 256 beats (``asw_fifo_ram``) before it is requested, so completions always have room. Completions of one port come back in request order, and the unit runs one context at a time, so beats need no tag. Colour beats are converted to luma one cycle after they arrive and stored as 8 bytes.

The feeder gives the filter one row of 8 pixels a cycle, taking a new row from the FIFO where the sequence above moves on and repeating the held row at the frame edges. After the last column it feeds one column of zeros, which flushes the horizontal filter. A column is started only when the tile FIFO on the write side has room for two tiles.

Filter
======

``asw_pyr_filter`` runs the vertical taps on the last five rows fed and gives one row of 12-bit sums for output row i after feed 2i + 4. Output pixel j needs sums from columns 2j - 2 to 2j + 2, so the last pixel of a tile needs the first column of the next strip column. We therefore keep the sums of one strip column (8 rows of 8) and the two columns left of it, and filter strip column X - 1 when the sums of column X arrive. The window is 11 sums wide. At the left frame edge the two left sums are replaced by column 0, and every sum right of column ``Win - 1`` is replaced by that column, which also covers the padding of a partial tile. The horizontal taps give 16-bit sums, rounded with 128 and shifted by 8.

Four output pixels leave the filter a cycle, so two strip columns fill one 8x8 output tile. The tile is written as one 64-byte burst of two beats at ``out_base + s·pitch + (X / 2)·64``. Bytes of rows at or below the level height and of columns at or right of the level width have their strobe low, so nothing outside the level's pixels is written.

Segments, errors and reset
==========================

A strip is released once its last write beat has left, so the next strip can start while its write responses are on their way, and it is completed once they have all returned. The writes of a strip carry its slot (0 or 1) in the low tag bit, and the write side counts the outstanding writes and any error response of each slot. At most one released strip waits for its responses. The next strip takes the other slot, and it cannot be released before the waiting strip has been completed, so completions keep the order of the releases. A strip of level 1 and up reads the level below, so it waits in set-up until the released strip has been completed, which is the read-after-write rule for surfaces. The completion status is ``SEG_ERROR`` if a response of the strip was ``CPL_ERROR`` or ``CPL_DISCARD``. A stop of the running context, seen at any point after the start, ends the segment. The planner requests nothing more, a request already presented is kept until it is taken, the beats of a write already requested are sent, and the unit waits until every read and every write of the strip has completed before it releases the segment ``SEG_STOPPED``. A completion with ``CPL_ERROR`` or ``CPL_DISCARD`` ends it in the same way with ``SEG_ERROR``, unless the stop came first. Neither is completed. A block reset clears all control state and every valid and ready output is low while it is asserted.

RAMs and flops
==============

=======================  ===========================  ==========================================
Storage                  Size                         Use
=======================  ===========================  ==========================================
beat FIFO                256 x 256 bits               read beats, behind ``asw_ram_1r1w``
tile FIFO                4 x 616 bits, flops          finished tiles for the write port
vertical history         4 rows of 8 x 8 bits         last rows fed
column sums              8 rows of 10 x 12 bits       one strip column and two columns left of it
=======================  ===========================  ==========================================

The tile-column order needs no line buffer, so the unit holds none of the four-row line buffers that the architecture first planned.

Throughput
==========

A full-width strip of level 0 is a read-latency problem. At 32 outstanding reads and a latency of 200 cycles the port moves 0.16 bursts a cycle, and a column of four bursts carries 16 new rows of 8 pixels. The feed itself takes 19 cycles a column, so the filter is never the limit.

==================================================  ================  =========================================
Figure                                              Value             Measured by
==================================================  ================  =========================================
first pass, 512x256 RGBA8, latency 200, no          4.46 pixels a     ``make sim-test TESTS=pyr_perf``
backpressure, 32 reads and 16 writes outstanding    clock
==================================================  ================  =========================================

The requirement is four full-resolution pixels a clock. The figure is taken from the first start to the completion of the last level-0 strip. At 512 pixels wide each strip also pays the read latency once at its start, about 220 cycles of its 1,840. A full-eye strip is about 6,750 cycles of reads, so the same overhead weighs less there, but no full-eye run has been made.

A level-0 strip of a 2160-wide frame moves 1,080 read bursts and 135 write bursts and feeds for about 5,150 cycles. That is more bursts than the 1,120 of the blocking term's pyramid row but fewer cycles than its 13,000, and at the boosted quota of 16 the wait is about 20,400 cycles, under the 27,024 of the table.

Unit tests
==========

The unit testbench (``dv/unit/pyr``) computes every level from the formulas of the specification in its own code, serves the read and write ports with models that behave like the AXI engine's ports, and compares every pixel of every level built. It also checks that every byte written is a pixel of a level and is written once, that no read touches a tile whose write has not been acknowledged, and that every segment released ``SEG_DONE`` is completed once, in order and after its release.

=================  ===================================================================================
Test               What it runs
=================  ===================================================================================
``pyr_formats``    64x40 RGBA8 and 37x29 RGB10A2, four levels, full-scale white areas
``pyr_sizes``      16x16, 130x72, 200x136, 24x200 and 71x17, with 30% backpressure
``pyr_contexts``   two contexts with different jobs taking turns strip by strip
``pyr_abort``      a stop at the start and in mid-strip of a 128x96 job, then the whole job again
``pyr_error``      an error response on a read, ``SEG_ERROR`` after the drain, then the whole job again
``pyr_reset``      block reset with reads in flight, a start in the first cycle after it
``pyr_extremes``   2160x24, 20x2160 and eight random sizes
``pyr_perf``       512x256 RGBA8 at a fixed latency of 200 cycles, prints the first pass as a PERF line
=================  ===================================================================================

Known limits
============

* Every strip of level 1 and up waits for the write responses of the strip before it, also where it reads none of that strip's rows, so the write latency is paid once a strip above level 0.
* The next strip's reads start only with its own start, so the read latency is paid once a strip.
* The unit's own tests run it against port models that behave like the AXI engine's ports. The same strips at the top level run only in the cases of the test plan.
