==========
Depth unit
==========

The depth unit (``asw_dep``) turns an application's full-resolution depth buffer into the block depth surface, one 16-bit code per 8x8 block. Each segment is one block row. The unit reads the row's tiles, finds the nearest sample of every tile inside the frame, converts that one sample to linear depth, and writes the row's codes. The arithmetic is the one under "Depth arithmetic" in the interface specification, and nothing here changes it.

No state crosses a block row, so a row end is the only preemption point, and a row that is given up is simply read again from its first tile. The unit is memory bound. It takes one read beat a clock and never stalls behind its reads, so its speed is set by the reads it keeps in flight, and it reads ahead for the next row while the running one finishes.

Row set-up
==========

A start names the block row by its segment index. The control (``asw_dep_ctrl``) first waits until nothing of an earlier row is left in the unit, then works out the job's constants in one cycle and the row's offsets into the two surfaces in nine more. The surface pitches are arbitrary multiples of 256 bytes, so the offsets ``row · src_pitch`` and ``row · dst_pitch`` are bit-serial multiplies over the nine bits of the row, done side by side. Set-up takes 11 cycles after the drain.

=====================  =============================================================================
Job constant           Value
=====================  =============================================================================
blocks                 ``ceil(W / 8)``, the tiles of a row and the codes written
rows                   ``ceil(H / 8)``, the segments of the job
bursts                 ``ceil(blocks / 2)`` for D16, ``blocks`` for D32F
last burst short       D16 with an odd block count, whose last tile is read as a 4-beat burst
last columns, rows     ``(W - 1) mod 8`` and ``(H - 1) mod 8``, the last sample inside the frame
words                  ``ceil(blocks / 16)``, 256-bit words of codes in a row
``kA``, ``MA``         leading one and 16-bit mantissa of A, found once a job
=====================  =============================================================================

Reads and the nearest sample
============================

The planner (``asw_dep_read``) requests the row's bursts from left to right at ``src_base + row · src_pitch + 256 · i``. A D16 burst carries tiles 2i and 2i + 1, four beats each with two tile rows a beat. A D32F burst carries one tile, one tile row a beat. Completions of one port come back in request order, and the unit serves one context at a time, so a tracker works out the tile and tile rows of every data beat from its own count of beats, bursts and rows. Beats with ``CPL_ERROR`` or ``CPL_DISCARD`` carry no data and are not counted.

The reduction runs on keys that put the nearest sample on top, so it is always a maximum. A reversed job uses the cleaned sample itself and a forward job its complement. A lane outside the frame gets key 0, which never beats a sample, and a sample whose key is 0 is the far value anyway. D32F samples are cleaned on the way in (NaN and infinity to the far value of the direction, a set sign bit or a zero exponent to +0.0, anything above 1.0 to 1.0), after which their bit patterns order like their values. The fraction ``d`` of the specification is monotonic in the cleaned pattern, so the largest key gives the nearest ``d`` and only that one sample needs converting.

=======  ========================================================================================
Stage    Work
=======  ========================================================================================
1        beat, lane mask from the tile's column and row against the frame, tile marks
2        keys, the larger of each pair of D16 lanes or the eight cleaned D32F lanes
3 to 5   max tree, 8 to 4 to 2 to 1, one 32-bit compare a stage
6        running maximum over the tile's beats, one sample out at the tile's last beat
=======  ========================================================================================

A D16 tile gives a sample every four beats and a D32F tile every eight, so the conversion, which takes one a clock, is never the limit.

Conversion
==========

``asw_dep_convert`` follows the numbered steps of the specification. Its own instance of the common reciprocal (``asw_recip``) runs with its advance tied high, and the pipeline has no stall. A far block or one with ``N <= 0`` passes through the reciprocal with a dummy mantissa and its flag, so blocks keep their order. The product ``MA · MR`` is formed as two 16x8 products and their sum in the next stage, as in the reciprocal, because a whole 16x16 product in one stage comes too close to the period at the slow corner.

=========  ===========================================================================================
Stage      Work
=========  ===========================================================================================
1          ``d`` from the sample: D16 by bit replication, D32F by a shift and a round half up
2          ``N = B ± d`` as a signed 34-bit sum, and the far test on ``d``
3          leading one ``kN``, and ``N <= 0``
4          24-bit mantissa ``MN``, truncated
5 to 19    reciprocal ``R``
20         ``MR`` and ``kR``, and ``kA + kR - kN - 33``
21         ``MA`` times the low and the high byte of ``MR``, the stage's only work
22         ``P``, the sum of the two partial products
23         ``j`` and the 13 bits of ``P`` from its leading one down
24         rounding, carry into the exponent, the exponent-0 codes, the hold at 0xFFFE, 0xFFFF for
           far blocks and 0x0000 for ``A = 0``
=========  ===========================================================================================

For example, the specification's first example (a reversed job with ``A = 64,000``, ``B = 0`` and ``d = 2^20``) leaves stage 4 with ``kN = 20`` and ``MN = 0x80_0000``, the reciprocal is exactly ``2^24``, and stage 24 gives 0x87A0. Including the six stages of the reduction, a code is ready about 30 cycles after the last beat of its tile. The conversion takes its stage count from ``asw_recip_pkg::LATENCY``, so it follows any change of the reciprocal's depth.

Codes and writes
================

``asw_dep_write`` packs the codes sixteen to a 256-bit word in block order and writes each word into the row code buffer when it is full or the row ends. The buffer is one ``asw_ram_1r1w`` of 64 words, two row slots of 32 words, of which a 270-block row uses 17. Each row owns one slot from its first read request until its last write beat has left, and the slots alternate between rows, so the running row and the row read ahead never meet.

Once a row has started, its codes are written in 256-byte bursts at ``dst_base + row · dst_pitch + 256 · k`` as soon as each burst's words are in the buffer. A burst is eight beats, and the last one of a row is as short as the row allows (a 270-block row writes 8, 8 and 1 beats). Each code has its two strobe bits, set only for blocks of the row, so the bytes past the row's last block are never written. The words of a burst are read into a four-beat FIFO as the request goes out, so its beats follow each other without gaps. The low tag bit of a write names the row's slot, and the responses and any error response are counted per slot.

Buffer sizing
=============

The unit holds no read beat. Completions go straight into the reduction, which takes one beat a clock and cannot stall, so the only room that a burst needs is its blocks in the row's slot, and the whole slot is claimed before the row's first request. This saves the 64-kbit beat FIFO that the pyramid builder needs.

The number of reads in flight is what sets the speed. A full eye needs about 26 bytes a clock at a latency of 200 cycles, which is 21 bursts in flight. We allow 28 (``READS_MAX``), which covers the 200 cycles plus the beats of one burst and the few cycles of the AXI engine, so the unit can run at its full beat a clock when memory allows, and still leaves four of the engine's 32 reads to other units. The quota and the best-effort cap of the engine limit it further in the block.

==================  =============================  =======================================================
Storage             Size                           Use
==================  =============================  =======================================================
row code buffer     64 x 256 bits                  two row slots of codes, behind ``asw_ram_1r1w``
beat FIFO           4 x 289 bits, flops            words of the burst being written
reduction           about 820 bits, flops          one beat, its keys and the running maximum of a tile
conversion          one block a stage, flops       24 stages, the reciprocal's included
row records         2 x 93 bits, flops             the running row and the row read ahead
==================  =============================  =======================================================

Reading ahead
=============

Once the planner has requested the last burst of the running row, the control sets up the next row of the job from the running one: its two addresses move by one pitch and it takes the other slot. The planner goes on with that row's reads, and their beats follow the running row's beats through the tracker and the reduction, so the codes of the two rows land in their own slots.

A start of that row (the same context, the index one higher) takes it up, and its writes begin. Any other start first drops it: the unit holds its datapath in abort until every read made ahead has completed and the pipelines are empty, and then sets the new row up from its index. Reads ahead are also dropped after a give-up or a stop of the context, or a read completion with ``CPL_DISCARD``, even one that comes after the release, because the AXI engine has thrown their data away. For example, a give-up that rises in the cycle of a release leaves the release ``SEG_DONE``, and the next row is read again.

Planning stops when the running row has written its last burst and has all its responses, and the row is released only when no read request is presented, so between the release and the next start the unit holds no request of the context outside the AXI engine. While ``preempt`` is high the unit starts no read ahead and requests nothing more for the next row, because the next start will be another context's.

Segments, stop, give-up and errors
==================================

A row is released ``SEG_DONE`` once its last write has been acknowledged, and it is completed in the cycle after. Writes still queued in the AXI engine would be discarded by a give-up of the context's next row, and a row released ``SEG_DONE`` is never redone, so we wait for them as the pyramid builder does. The reads of the next row go on meanwhile.

A stop of the running context ends the row at once. The planner requests nothing more, a request already presented stays until it is taken, and a write already requested sends its beats. Nothing is chosen in a cycle in which the context's stop is high, but a read or write request chosen in the cycle before the stop rose is still presented in the stop's first cycle, and the AXI engine completes it without issuing it. Dropping such a request unseen would gate both request valids with ``i_stop`` directly, a path from an input straight to an output, which a synthesis of the unit alone with the settings of ``make synth`` found short of the margin that ``make synth`` asks for, so the valids stay registered. The checks of ``asw_dep`` therefore allow a new request to rise only when its context was not stopped in the cycle before, which ``dep_stop`` tries at every cycle from a row's start to its first write request. The unit waits until every read and write has completed and the pipelines are empty, and then releases the row ``SEG_STOPPED``. A give-up drains in the same way and releases the row ``SEG_SUSPENDED``. The redo sets the row up from its index, reads it again and writes the same codes. A stop during the drain of a given-up row turns the release into ``SEG_STOPPED``.

A read completion with ``CPL_ERROR`` ends the row with ``SEG_ERROR`` after the same drain, unless the stop was seen first. An error on a read made ahead still ends the running row, or the next row as soon as it starts, because the context has faulted either way. A write completion with ``CPL_ERROR`` (or ``CPL_DISCARD`` while the context is stopped) does not end the row. It is counted in the row's slot, the row goes on to its release ``SEG_DONE``, and its completion carries ``SEG_ERROR``. The fault stops the context meanwhile, and if the stop is seen before the release, the row drains and is released ``SEG_STOPPED`` instead. A ``CPL_DISCARD`` of a read is never an error. A row released ``SEG_STOPPED`` or ``SEG_ERROR`` is never completed.

``o_ctx_pending`` is high for the running row's context from its start to its release, while the unit holds reads made ahead for the context's next row, and for the context of the unit's traffic while a read is presented or in flight, a beat or block is in the pipelines, or a write is presented, being sent or waiting for its response. A block reset clears all control state, and every valid and ready output is low while it is asserted.

Throughput
==========

A D16 row of a full eye is 135 bursts and a D32F row 270. With reads ahead the rows follow each other with almost no gap in the reads, and the unit runs at about one read beat a clock, the most that the port can carry. A D16 full eye is 291,600 read beats, and the run below takes 462 cycles more than that.

=======================================================  =====================  ====================================
Figure                                                   Value                  Measured by
=======================================================  =====================  ====================================
full eye, 2160x2160 D16, latency 200 for reads and       292,062 cycles,        ``make throughput`` (``dep_unit_full_eye``)
writes, each start 12 cycles after the release before    31.95 bytes a clock
it
the same for D32F                                        583,665 cycles,        ``make throughput`` (``dep_unit_full_eye``)
                                                         31.97 bytes a clock
=======================================================  =====================  ====================================

The budgets are 360,000 cycles for D16 and 720,000 for D32F, and ``dep_unit_full_eye`` fails above them. It counts from the first start to the last completion. In both runs 269 of the 270 rows were released with reads of the next row in flight. Verilator and the simulator gave the same figures. Beside a running warp the unit gets only what the warp path leaves, and that case belongs to the top-level throughput run.

Unit tests
==========

The unit testbench (``dv/unit/dep``) computes every block code from the specification's sample cleaning, reduction and conversion in its own code, with the reciprocal model of the common testbench, and checks the specification's worked examples first. Its depth surfaces are a function of the job's seed and the sample position, so the memory model and the reference compute the same frame without storing it. Blocks come in classes (cleared to the far value of either direction, all NaN, special values, narrow or wide ranges), and samples outside the frame often hold values that would win the reduction. The testbench also checks that every byte written is a code of the job, that no code is half written, that every block is written once (twice only after a give-up), that every request is covered by its context's pending bit, and that every row released ``SEG_DONE`` is completed once, in order and after its release.

=======================  ===================================================================================
Test                     What it runs
=======================  ===================================================================================
``dep_formats``          D16 and D32F in both directions on 37x29, 130x72, 8x8, 200x17, 72x40 and 9x130,
                         with 20% backpressure
``dep_specials``         14 jobs at the ends of the code range and of ``N``: ``A = 0``, ``A = 1`` with the
                         largest ``B``, the largest ``A`` with ``B = 1``, ``N <= 0``, and both directions
``dep_contexts``         two contexts with different jobs taking turns row by row, so every start drops the
                         reads made ahead
``dep_preempt``          a row with preempt high, which makes no reads ahead, then another context, and
                         preempt rising while the next row is read ahead, which holds those reads until a
                         start of that row takes them up
``dep_stop``             a stop in mid-row, then the whole job again, a stop during a row's set-up, a start
                         while the context is stopped, a stop at every cycle from a row's start to its
                         first write request, and a stop between rows with reads ahead in flight, after
                         which the next row reads again
``dep_give_up``          three give-ups of one row at different points and one during its set-up, each
                         drained and redone, with the beats of the context discarded while the give-up is
                         high, a stop during the drain of a given-up row (released ``SEG_STOPPED``), and a
                         give-up in the cycle of a release, after which the next row reads again
``dep_error``            an error response on a read (released ``SEG_ERROR``), on a write (released
                         ``SEG_DONE`` and completed ``SEG_ERROR``), and on a write followed by the stop of
                         the fault before the row's last response (released ``SEG_STOPPED``), each followed
                         by the whole job
``dep_reset``            block reset with reads in flight, a start in the first cycle after it
``dep_extremes``         2152x24 D16 (an odd block count at the largest width), 2160x16 D32F, 20x2160 D16,
                         and ten random sizes, formats, directions and projections
``dep_soak``             ten random jobs with give-ups and stops at random points of random rows, each
                         given-up row redone and each stopped job run again from its first row
``dep_unit_full_eye``    2160x2160 D16 and D32F at a fixed latency of 200 cycles, prints PERF lines and
                         fails above the budgets (``make throughput``, outside CI)
=======================  ===================================================================================
