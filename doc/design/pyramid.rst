================
Pyramid builder
================

The pyramid builder (``asw_pyr``) turns a rendered colour frame into levels of 8-bit luma. Each segment builds one strip of 8 output rows of one level. It reads the input rows that the strip needs, two above and two below as well, filters them with the binomial kernel (1, 4, 6, 4, 1) in both directions, keeps every second sample and writes the strip as one row of 8x8 luma tiles. Level 0 is read from the colour frame and converted to luma on the way in, and level l is read from level l - 1. The arithmetic is the one under "Pyramid" in the interface specification, and nothing here changes it.

No filter state crosses a strip, so the result does not depend on where strips fall, and the end of a strip is the only preemption point. To hide the read latency at the start of a strip, the unit reads ahead for the next strip of the same level while the running one finishes.

Strip set-up
============

A start names the strip by its index over all levels of the job. The control (``asw_pyr_ctrl``) walks the levels one a cycle, subtracting each level's strip count ``ceil(H_l / 8)`` and adding up the level sizes, until the index falls inside a level. It then works out the rows that the strip reads and the address of each input tile row. For a strip s of a level whose input is ``Hin`` rows high, the rows are

* ``R0 = max(16s - 2, 0)`` to ``R1 = min(16s + 16, Hin - 1)``, at most four tile rows;
* fed as 19 rows ``clamp(16s - 2 + t, R0, R1)`` for t from 0 to 18.

For example, the first strip of a 29-row level reads rows 0 to 16 and feeds row 0 three times, and the last strip of a 37-row frame (s = 2) reads rows 30 to 36 and feeds row 36 thirteen times. A colour frame's pitch is arbitrary, so the base of the first input tile row is a bit-serial multiply over the nine bits of the tile row. The other products (level pitch in 256-byte units times a tile row or a strip) are below 16 bits. The tile-row addresses are then added up one pitch at a time, and one more step gives the end of the address range that the strip reads, one pitch past its last tile row. Set-up takes 18 to 21 cycles, one more for each level passed.

Read order and feed
===================

The strip is read by strip column, 8 input pixels wide and 19 rows deep, from left to right. The planner (``asw_pyr_read``) sends one burst for each tile of a column with only the rows that the strip needs. A colour tile row is one 32-byte beat, so the burst covers beats ``R0 mod 8`` to ``R1 mod 8`` of that tile. A luma tile holds four rows a beat, so the first and last beats may carry rows that the feeder skips. A column of a level-0 strip away from the frame edges is four bursts of 2, 8, 8 and 1 beats.

Every burst reserves its beats in a FIFO of 256 beats (``asw_fifo_ram``) before it is requested, so completions always have room. Completions of one port come back in request order, and the unit runs one context at a time, so beats need no tag. Colour beats are converted to luma in two steps. The weighted channels (77·R, 150·G and 29·B) are registered as the beat arrives and summed, rounded and held at 255 in the next cycle, because the products and the rounded sum together do not fit one cycle. The luma is stored as 8 bytes.

The feeder gives the filter one row of 8 pixels a cycle, taking a new row from the FIFO where the sequence above moves on and repeating the held row at the frame edges. After the last column it feeds one column of zeros, which flushes the horizontal filter. A column is started only when the tile FIFO on the write side has room for two tiles.

Filter
======

``asw_pyr_filter`` runs the vertical taps on the last five rows fed and gives one row of 12-bit sums for output row i after feed 2i + 4. Output pixel j needs sums from columns 2j - 2 to 2j + 2, so the last pixel of a tile needs the first column of the next strip column. We therefore keep the sums of one strip column (8 rows of 8) and the two columns left of it, and filter strip column X - 1 when the sums of column X arrive. The window is 11 sums wide. At the left frame edge the two left sums are replaced by column 0, and every sum right of column ``Win - 1`` is replaced by that column, which also covers the padding of a partial tile. The horizontal taps give 16-bit sums, rounded with 128 and shifted by 8.

Four output pixels leave the filter a cycle, so two strip columns fill one 8x8 output tile. The tile is written as one 64-byte burst of two beats at ``out_base + s·pitch + (X / 2)·64``. Bytes of rows at or below the level height and of columns at or right of the level width have their strobe low, so nothing outside the level's pixels is written.

Reading ahead
=============

Once the planner has requested the last read of the running strip, the control sets up the next strip of the same level from the running one. Its rows move down by 16, its first input tile row by two (by one after strip 0), and its output tile row by one pitch, so this takes seven cycles and needs no multiply. The planner then goes on with the reads of that strip. Their beats queue behind the running strip's beats in the beat FIFO, so the feeder and the filter still see one strip at a time. The control therefore keeps two strip records, the one being planned and the one that the feeder, filter and write side run.

The running strip is released as before. A start of the strip read ahead (the same context, the index one higher) takes its reads up, and the feed begins at once. Any other start first drops them. The read side is flushed until every read made ahead has completed, and the new strip is then set up from its index. A strip of the same context that is started late simply finds its beats waiting in the FIFO.

Planning stops when the running strip has fed its last column, and the strip is released only when no read request is presented. Between the release and the next start the unit therefore holds no request of the context outside the AXI engine. While ``preempt`` is high the unit starts no read ahead and requests no more reads for the next strip, because the next start will be another context's.

For example, on a 2160-wide level-0 strip the planner finishes 250 to 300 cycles before the release. By the time the scheduler starts the next strip, 12 cycles after the release, about 32 reads of that strip are in flight and the first columns' beats are in the FIFO.

Segments, errors and reset
==========================

A strip is released once its last write has been acknowledged, and it is completed in the cycle after. We used to release it as soon as its last write beat had left, so that the next strip could start while the responses were on their way. That lost tiles. With the context short of tokens, the strip's last writes wait in the AXI engine's port buffer, and a give-up of the context's next strip makes the engine discard them there, while the strip itself was released ``SEG_DONE`` and is never redone. Waiting costs one write latency a strip, and the reads made ahead for the next strip go on meanwhile (see `Throughput`_). A give-up that comes during the wait gives the strip up like any other. The writes of a strip carry its slot (0 or 1) in the low tag bit, and the write side counts the outstanding writes and any error response of each slot. The slots alternate between strips, and the next strip cannot be released before the strip before it has been completed, so completions keep the order of the releases.

The read-after-write rule for surfaces is kept by address. The released strip that waits for its responses leaves behind the range of its output tile row, and a strip waits at the end of set-up while the range that it reads overlaps that one. A strip read ahead is checked in the same way, and also against the output tile row of the running strip. Within a level the two never overlap, because a strip reads the level below the one it writes. For example, strip 0 of level 1 of a 29-row frame reads rows 0 to 14 of level 0 and waits for the responses of the level-0 strip before it, which wrote rows 8 to 14. On a 2160-row frame no strip waits, because the last strip of a level is far below the rows that the first strip of the next level reads.

The completion status is ``SEG_ERROR`` if a write response of the strip was ``CPL_ERROR``, or ``CPL_DISCARD`` while the context is stopped. A stop of the running context, seen at any point after the start, ends the segment. The planner requests nothing after the cycle in which the stop is seen, a request already presented is kept until it is taken, the beats of a write already requested are sent, and the unit waits until every read (those made ahead included) and every write of the strip has completed before it releases the segment ``SEG_STOPPED``. A read completion with ``CPL_ERROR`` ends it in the same way with ``SEG_ERROR``, unless the stop came first. A ``CPL_DISCARD`` is never an error, because it comes from a give-up or from a fault or stop of the context, and the stop that follows a fault ends the strip. Neither is completed. A read made ahead belongs to the next strip, but an error on it still ends the running strip with ``SEG_ERROR``. If the running strip has already been released, the error ends the strip read ahead as soon as it starts. Either way the error has faulted or is stopping the context, so its job ends.

Note that the planner does not look at the stop or the error itself. A burst that it plans in the cycle in which the control sees either one is presented in the first cycle of the drain, and the AXI engine completes it without issuing it if the context is stopped. The interface asks only that the strip is released with no read request presented, and the drain waits for that request as for any other, so we do not hold the planner back for it. The checks of ``asw_pyr`` therefore allow a new read request to rise in that one cycle after the strip stopped running, and at no other time outside a running strip. For example, a stop 3 cycles after a start that takes up the reads made ahead meets the first burst that the planner makes for that strip (``pyr_stop_after_join``).

A block reset clears all control state and every valid and ready output is low while it is asserted.

Giving up a strip
=================

``i_give_up`` is a level from the scheduler that stays high until the release. We treat it much like a stop. The planner stops at once, a read request already presented stays until the AXI engine takes it (the engine completes it as ``CPL_DISCARD`` while the level is high), the feeder, filter and finished tiles are dropped, and a tile write already requested sends its beats. The control then waits in the same drain as a stop, until every read has completed (those made ahead included) and every write of the strip's slot has been acknowledged, and releases the strip ``SEG_SUSPENDED`` with resume point 0. Discarded writes of the given-up strip are not counted against it, so neither the strip nor its job ends in error.

Waiting for the write responses costs at most one write latency, and it keeps the discards out of the slot that the next strip takes. The given-up strip is never completed. The redo is a start with ``resume`` set and the same index, which we set up from the index like any start, so the strip is read again from its first row, overlap rows included, and every pixel is written again with the same value.

A give-up also drops the reads made ahead for the next strip. If the strip ends in the cycle in which ``i_give_up`` rises, or the level is still high after the release, the release stands as ``SEG_DONE``, but the next start does not take the reads ahead up. It waits for them to drain and reads its rows again. A stop that comes during the drain of a given-up strip turns the release into ``SEG_STOPPED``.

RAMs and flops
==============

=======================  ===========================  ==========================================
Storage                  Size                         Use
=======================  ===========================  ==========================================
beat FIFO                256 x 256 bits               read beats, behind ``asw_ram_1r1w``
tile FIFO                4 x 616 bits, flops          finished tiles for the write port
vertical history         4 rows of 8 x 8 bits         last rows fed
column sums              8 rows of 10 x 12 bits       one strip column and two columns left of it
strip records            2 x 272 bits, flops          the strip being planned and the strip being run
weighted channels        8 x 50 bits, flops           one colour beat between the two luma steps
=======================  ===========================  ==========================================

The tile-column order needs no line buffer, so the unit holds none of the four-row line buffers that the architecture first planned.

Throughput
==========

A full-width strip is limited by the number of reads in flight. At 32 outstanding reads and a latency of 200 cycles the port moves about 0.156 bursts a cycle. A level-0 column is four bursts that carry 16 new rows of 8 pixels, so a 2160-wide strip takes about 6,920 cycles of reads. The feed itself takes 19 cycles a column, so the filter is never the limit. Levels 1 to 3 read luma tiles in bursts of one or two beats, also four a column, so they are bound by the reads in flight as well.

=======================================================  =====================  ====================================
Figure                                                   Value                  Measured by
=======================================================  =====================  ====================================
first pass, 512x256 RGBA8, latency 200, no               4.59 pixels a clock    ``make test`` (``pyr_perf``)
backpressure, 32 reads and 16 writes outstanding
full eye, 2160x2160 RGBA8, four levels, latency 200,     1,283,846 cycles       ``make throughput`` (``pyr_unit_full_eye``)
each start 12 cycles after the release before it
level 0 of the same run                                  967,455 cycles,        ``make throughput`` (``pyr_unit_full_eye``)
                                                         4.82 pixels a
                                                         clock
=======================================================  =====================  ====================================

The requirement is four full-resolution pixels a clock for the first pass. The pyramid of a full eye has a budget of 1,560,000 cycles from doorbell to fence, which is 1.17 M cycles for the first pass at four pixels a clock and about a third more for the smaller levels. ``pyr_unit_full_eye`` counts from the first start to the last completion and fails above that budget, and the doorbell, the descriptor fetch and the fence are left to the top-level case. The first-pass figure of ``pyr_perf`` is taken from the first start to the completion of the last level-0 strip.

At level 0 of the full eye a strip takes about 7,170 cycles, of which about 170 go to the wait for the last write responses before the release and to the start and the hand-over. The full-eye figures are from Verilator, and ``pyr_perf`` gave the same figure in both simulators. Before the release waited for write responses, the same run took 1,247,989 cycles (944,896 at level 0), and 250 of its 254 strips were released with reads of the next strip in flight. That count was not taken again. The last strips of the levels make no reads ahead, and the first strip of each level still pays the whole read latency.

A level-0 strip of a 2160-wide frame moves 1,080 read bursts and 135 write bursts and feeds for about 5,150 cycles. That is more bursts than the 1,120 of the blocking term's pyramid row but fewer cycles than its 13,000, and at the boosted quota of 16 the wait is about 20,400 cycles, under the 27,024 of the table. Reading ahead does not add to the term. A strip that is preempted before it has requested its last read makes no reads ahead, and one preempted later has at most 32 reads ahead in flight, far less than the work of a whole strip that the term counts.

Unit tests
==========

The unit testbench (``dv/unit/pyr``) computes every level from the formulas of the specification in its own code, serves the read and write ports with models that behave like the AXI engine's ports, and compares every pixel of every level built. It also checks that every byte written is a pixel of a level and is written once, that no read touches a tile whose write has not been acknowledged, and that every segment released ``SEG_DONE`` is completed once, in order and after its release.

========================  ===================================================================================
Test                      What it runs
========================  ===================================================================================
``pyr_formats``           64x40 RGBA8 and 37x29 RGB10A2, four levels, full-scale white areas
``pyr_sizes``             16x16, 130x72, 200x136, 24x200 and 71x17, with 30% backpressure
``pyr_contexts``          two contexts with different jobs taking turns strip by strip
``pyr_abort``             a stop at the start and in mid-strip of a 128x96 job, then the whole job again
``pyr_stop_after_join``   a stop 0 to 7 cycles after a start that takes up the reads made ahead, at a read
                          quota of 4, a read latency of 250 cycles and a write latency of 4, then the whole
                          job again
``pyr_error``             an error response on a read, ``SEG_ERROR`` after the drain, then the whole job again
``pyr_reset``             block reset with reads in flight, a start in the first cycle after it
``pyr_extremes``          2160x24, 20x2160 and eight random sizes
``pyr_perf``              512x256 RGBA8 at a fixed latency of 200 cycles, prints the first pass as a PERF line
``pyr_ahead``             a 256x96 job with late starts, preempt high from the start and preempt rising while
                          the next strip is read ahead, a stop and a restart from strip 0 while the next
                          strip is read ahead, an error on a read made ahead, and a block reset with reads
                          ahead in flight
``pyr_give_up``           a give-up in mid-strip with a tile write at the port head, another context's strip,
                          the redo, a give-up with reads ahead in flight, another strip and the redo, a stop
                          during the drain of a given-up strip, and a give-up in the cycle of a release,
                          after which the next strip reads again
``pyr_give_up_queued``    a strip whose tile writes wait unissued in the engine's port buffer (the testbench
                          holds them and discards those still held when the give-up rises), given up as its
                          release waits for them, then redone, and the whole pyramid compared
``pyr_unit_full_eye``     2160x2160 RGBA8, four levels, fixed latency of 200 cycles, each start 12 cycles after
                          the release before it, prints PERF lines for level 0 and the whole pyramid and fails
                          above 1,560,000 cycles (``make throughput``, outside CI)
========================  ===================================================================================

Known limits
============

* Only the next strip of the same level is read ahead. The first strip of each level, and a strip started after another context's strip, pay the read latency at their start.
* Reads made ahead are requested before their strip's start, so the AXI engine checks them against the context's windows as they stand then, not against a copy loaded at that start.
* A deadline strip that follows another context's deadline strip on this unit also waits for that strip's reads ahead, at most 32 reads, because ``preempt`` is raised only over best-effort strips.
* Levels 1 to 3 read one luma tile a burst (64 bytes or less), so they are bound by the reads in flight. A burst of four adjacent tiles would read a row of a level in a quarter of the bursts, but the feeder would then have to pick its beats out of order, and this has not been built.
* The top-level cases ``pyr_giveup_bucket0`` and ``pyr_giveup_queued`` give a pyramid strip up through the scheduler. The second commits the bucket under a write quota of 1, so that the strip before the given-up one still has writes in the engine when the bucket is loaded. It passed before the release waited for write responses too, so the timing that loses tiles was not reached there, and only ``pyr_give_up_queued`` shows the loss.
* Because a strip is now released only after its write responses, the second slot, the pending strip's address range and its read-after-write wait are held for one cycle at most and no longer overlap two strips. They are left in place.
* The unit's own tests run it against port models that behave like the AXI engine's ports. The same strips at the top level run only in the cases of the test plan.
