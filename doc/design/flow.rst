===========
Flow solver
===========

The flow solver (``asw_flow``) runs the flow jobs of ASW_FLOW one segment at a time. A segment is one block row of one level, and segments are numbered from the top level down, so a job of level-0 height 1080 with top level 3 has 507 of them. For each row we open the row on the gradient unit (``asw_grad``), load the row's start vectors, and sweep the row three times, one sweep per iteration. The last sweep's vectors are written out: to the scratch area for levels 1 to 3, and negated into the output field for level 0. The arithmetic follows the Flow section of the interface specification, and nothing here changes it.

=====================  ======================================================================
Module                 Job
=====================  ======================================================================
``asw_flow``           command issue, sweeps, row vector RAM
``asw_flow_segment``   segment control, save and restore, give-up
``asw_flow_records``   segment records and completions
``asw_flow_geometry``  level sizes, pitches and offsets, the row's addresses
``asw_flow_field``     coarse field reads, upsampling, save block read (read stream 7)
``asw_flow_solve``     the 2x2 solve, one block a clock, 34 stages
``asw_flow_write``     field and save writes (write stream 4), completion counts
``asw_flow_hold``      held and stalled write lanes
``asw_flow_mul``       unsigned multiply from 16x16 partial products, three stages
``asw_flow_isqrt``     integer square root, one result bit a stage
``asw_flow_delay``     delay line for values that ride beside the solver
=====================  ======================================================================

A row
=====

Take level 1 of a 540x540 level 0: the level is 270x270 pixels, so a row has 68 blocks. When the start handshake for row 10 arrives, we send the row command to the gradient unit, which starts loading the I rows. At the same time ``asw_flow_field`` reads the two coarse rows that row 10 needs from the level-2 field in the scratch area (rows 5 and 4, because row 10 is even) into a buffer of 64 beats, one row in each half. It then walks the coarse columns once, one column every three cycles, and emits the 68 upsampled start vectors into the row RAM (512 x 24 bits). At the top level the walk emits zeros and nothing is read.

The sweeps then issue 204 block commands, column by column and sweep by sweep. Each command carries the block's current vector from the row RAM, and the same vector goes into a side FIFO, because the result that comes back carries only the block column and sweep in its payload. A command for block i of sweep s needs the result of block i of sweep s-1 in the row RAM. Results come back in command order, so this holds exactly when fewer than a row's width of commands are in flight, and that is the issue condition. On short rows (the top levels, and the 2-block rows of small frames) the row therefore waits for the gradient unit and solver latency on every sweep. Wide rows keep up to 63 commands in flight, which covers a 200-cycle read latency.

The row is released with ``SEG_DONE`` once its last result has gone to the writer, and completed once every burst of it has been acknowledged. Completions are matched to rows by counting bursts per context, because responses of two contexts carry different IDs and may return in any order. Each released row records how many bursts of its context had been closed by then, and completes when that context's completion count reaches the mark. The eight records are kept packed in release order, and each cycle the oldest record whose mark has been reached retires. A context's marks only grow, so its own rows complete in order, while a row of another context is not held up behind a context whose writes are waiting. Write errors and discards of the context seen in the meantime make the completion ``SEG_ERROR``.

Writes
======

``asw_flow_write`` packs the last sweep's words eight to a beat and cuts a row into bursts at 256-byte boundaries. A burst is requested only once its last beat is queued. The 32-beat RAM is split into two lanes of 16 beats, and each lane holds the beats and requests of one context in closing order. A row or save takes the lane its context already holds, or a free one, and a lane is free again once its last beat has left. The next request of a lane goes to a request register only while the engine's ``flow_eligible`` bit of the lane's context is high, and the two lanes take turns. Accepted requests are noted in an order FIFO, and the beats are read out of their lanes in that order, so the engine sees each burst's beats right after the earlier bursts of the port.

For example, take context 1 in mid-row when its write quota is committed to 0. Its row finishes into lane 0, its save follows it there at the switch, and none of it is presented while the quota is 0. Context 2 then opens its row in lane 1, and its bursts go out as they close. Context 1's restore, whenever it gets the unit back, waits until its writes have been acknowledged. If a third context starts while both lanes are held by contexts that cannot write, its first row waits for a lane, which is the limit of two lanes.

The sweep issues a block of the last sweep only while its row's lane has room for the words in flight and two beats more, so a row never finds its lane full, and a save at the next switch always finds a beat free.

Solver
======

``asw_flow_solve`` is a free-running pipeline of 34 stages without stalls, so the unit always takes a gradient result. It works on magnitudes and signs, which keeps every multiply unsigned.

=========  ==========================================================================
Stage      Work
=========  ==========================================================================
0          input register
1          magnitudes of Gxy, bx, by and Gxx - Gyy, the sum Gxx + Gyy
2 to 4     seven multiplies of up to 22x24 bits, each from four 16x16 partial products
5          det, the discriminant (Gxx - Gyy)² + 4·Gxy², signed update terms
6          Nx, Ny, leading one k of det
7          mantissa M of det, N shifted by k - 4
8 to 22    A clamped, and the reciprocal R of M in the unit's own ``asw_recip``
23 to 25   A·R for both axes
26 to 29   signed product, rounding, negation, d + Δ, clamp
6 to 30    isqrt of the discriminant, one bit a stage
31 to 33   λ, the threshold test and confidence, the output vector
=========  ==========================================================================

A window whose det is not positive or whose λ is below 16·``FLOW_THRESHOLD`` leaves with the vector it came in with. Because G depends only on I, such a window is singular in every sweep and keeps the level's start vector. An all-zero det still passes through the reciprocal with bit 23 forced, and its result is dropped.

Level geometry
==============

At every start the unit computes the sizes, pyramid pitches and offsets, scratch pitches and offsets of all four levels from the descriptor over ten cycles, then the row's addresses. All of it comes from small multiplies (a pitch of at most 34 units of 256 bytes times at most 135 tile rows). Only the output row address needs a wide one, the row times the 32-bit field pitch, which goes through ``asw_flow_mul``.

Before the first row of a level below the top is opened, we wait until every write of the segment's context has been acknowledged, so the coarser level is read back only after its last write response (DR-7). Writes of other contexts never hold this up, because they cannot touch this context's scratch area. Later rows of the level read the same coarse field, which has had no write since. The wait comes before the row command, so nothing of the row has been requested while it lasts. If the segment is best effort and ``o_ctx_held`` of its context rises during the wait, the row is released ``SEG_SUSPENDED`` at once and redone like a given-up row (see `Giving up a row`_). A restore that waits for its context's writes is released in the same way.

Save and restore
================

The unit holds the position of the last job it ran: context, next segment index, level and row. A start that continues that job (same context, the expected index) goes straight on. Any other start is a switch. It first waits until the gradient unit is idle, the solver and command FIFOs are empty and the field reader has finished. At a row boundary these are nearly always empty already, because a row is released only after its last result. The switch does not wait for write responses. If the held job is unfinished and its context is not stopped, its position is queued as one 32-byte beat to the held context's save area, and that context's saved flag is set at once. A start with index 0 then begins a new job from the top level. A start with a later index restores from its own save area when its context's saved flag is set, and releases ``SEG_ERROR`` otherwise. The flag, not the class, decides, so a best-effort job that becomes deadline class resumes in the same way (DR-6).

The restore read waits until every write of its own context has been acknowledged. Those writes include the save, so the saved position is never read before it has landed (DR-7). A restore therefore waits only when its context left the unit a short time ago, as in this sequence with a write latency longer than one row of the other context:

=====  ====================================================================================
Step   Context 2 is saved while its writes are slow
=====  ====================================================================================
1      context 2 releases row 3 of its level 1, and its last field bursts are queued
2      context 5 starts row 0, the unit queues context 2's save beat and starts context 5
3      context 5's row runs, while context 2's field bursts and save are outstanding
4      context 2 starts with index 4, its saved flag is set, and the restore waits in the
       load step until context 2's write count reaches its close count
5      the save's response arrives, the restore read goes out and row 4 continues
=====  ====================================================================================

If context 2 is stopped in step 4, the segment is released ``SEG_STOPPED`` from the load step, nothing is read, and the saved flag is dropped. A stop of the held context while its save is queued or in flight lets the save complete as a discard and drops the flag too, so a later start of that job with an index above 0 releases ``SEG_ERROR``, and its next job starts from index 0.

=======  ===========================================
Word     Save block contents
=======  ===========================================
0        0x464C4F57
1        next segment index
2        [8:0] block row, [17:16] level
3 to 7   zero
=======  ===========================================

A restored block whose first two words do not match the start releases ``SEG_ERROR``. Nothing else crosses a segment boundary in memory. The row's start vectors come from the field in memory and the gradient unit reloads its I rows after every switch, so a resumed field is bit-identical to an uninterrupted one. The J cache keeps its lines across a switch, tagged with their context. The first row of every level sets ``invalidate`` on its row command, which drops that context's own lines, because a new level reads another J surface and a new job may find a new frame in the same buffers. A restore in the middle of a level keeps them.

Switch cost
-----------

A switch costs the drain of the pipeline (nothing at a row boundary), the save beat (one cycle), the restore read (one read latency) and a fuller reload of the I rows, because the line buffer holds one context. The J cache keeps the resumed context's lines only as far as the rows of other contexts have left them. A full-width level-0 row works on two J tile rows of 68 pairs, about 17 KiB of lines, and the rows of two such contexts do not fit in the 32 KiB cache together, so after a full-width row of another context most of the resumed row's J lines are filled again.

``flow_switch_cost`` in ``make test`` times the level-0 rows of a 1080x32 job, 270 blocks wide, under a fixed 200-cycle latency, once uninterrupted and once with a full-width level-0 row of another context's 1080x32 job before each row. The figures are means over the 7 rows after level 0's first, in the two simulators.

====================================================  ==================  ==================
Level-0 row of 270 blocks, 200-cycle latency          continued           after a switch
====================================================  ==================  ==================
cycles from start to release                          5,573 and 5,582     6,009 and 6,019
J line fills (128 bytes)                              29                  98
I row bursts (256 bytes)                              14                  63
====================================================  ==================  ==================

A switch at level 0 therefore costs 436 cycles in both simulators, 7.8% of an uninterrupted full-width level-0 row, and its reload adds about 12.5 KB of I rows and 8.8 KB of J lines to the row. This misses the target of under 5% of a best-effort flow turn. At the reset values a level-0 turn of this width is one row, because the row moves more than ``FLOW_QUANTUM`` and a weight-1 turn ends by time after 4,096 cycles, within its first row. The test fails on its check and is listed with the known issues.

At the top level the switch costs more. ``flow_switch_cost_top`` in ``make test`` runs a level-0 flow job of 1080x32 in each of two best-effort contexts of weight 1, at the reset quanta, read quota 32, write quota 16 and a fixed 200-cycle latency, once one after the other and once at the same time. At the same time the unit changes context after every row, and the I row reads of the two jobs rise from 272 to 952 bursts and the J line reads from 898 to 1,486. Each of the 14 switches that resume a job costs 741 cycles, 13.9% of a 5,314-cycle row, in both simulators, and that case is listed with the known issues too. The figure holds for the case's frames, one random texture per context moved by (5.3, -2.6) and (-3.7, 1.9) full-resolution pixels. The J lines that a row reads, and so the other context's lines that it evicts from the 32 KiB J cache, follow the vectors. We ran seven copies of the case with other frames in both simulators, with the test runner behind ``make test`` on the RTL of 2318bfa, and they are not kept as tests. In five the textures stay and the motion changes: unmoved, (2, 1) or (5.3, -2.6) pixels in both contexts, (12, -7) and (-10, 9), and (20, 14) and (-18, -16). In two the motions stay and the case's seed gives other textures. They gave 703 to 872 cycles a switch, 13.3% to 16.4% of a row, with 1,349 to 2,437 J line reads at once. Both simulators gave the same figures, and every field equalled the model. To keep a switch of 741 cycles under 5%, a turn would have to hold about 14,800 cycles of flow work, nearly three rows of this width, and about 17,400 cycles, over three rows, at 872.

Stop and errors
===============

When ``i_stop`` of the running context rises, the segment is released ``SEG_STOPPED`` in the next cycle. The unit then flushes its command FIFO, takes and drops every result, and waits until the gradient unit is idle, the solver is empty and its own reads have completed, before it takes another start. The field reader and the gradient unit's I loader request no further burst of the row. Bursts that were already closed are still requested and complete as discards, because the engine never issues a request of a stopped context. Beats of the row's open burst are already queued in the lane, so the writer closes that burst with one beat of strobe 0 and requests it too. Without this the orphan beats would be sent as the first beats of the next burst on the port, which is another context's (``flow_stop_sweep`` covers it). The held position and saved flag of a stopped context are dropped. Write errors gather per context and are cleared when the context's stop falls, so a discarded save, which belongs to no row, does not fail the first row of the context's next job. ``o_ctx_busy`` is high for a context while the unit has a segment, a read, an unacknowledged write, an open row in the writer or a gradient command of it, and the core adds it to the command processor's unit-busy input, so a context cannot leave ``STOPPING`` while flow work of it is still on its way. The same bits form the flow unit's draining input of the scheduler, so a best-effort context that leaves reads or writes in the unit after its release keeps its boost while a deadline segment waits for the unit.

A read completion with an error or discard during the row fetch or the restore releases the segment ``SEG_ERROR``. A discard of a context that is not stopped comes only from a give-up, and by then the row is already draining, so its data is dropped without an error.

Giving up a row
===============

When ``i_give_up`` rises, the segment moves to a drain step of its own. It is much like the drain after a stop, except that the context keeps running and the requests it has already made are left to complete. We stop issuing blocks, flush the command FIFO and drop the row on the gradient unit, whose stop inputs carry the given-up context as well (``o_grad_stop``). The front then drops the row's commands and I row loads, the I loader drops the bursts of a tile row that it has not issued yet, and the context's results are dropped at the output. The field reader finishes the burst it is presenting and requests no more. Reads already requested drain, and the AXI engine completes those that still wait at our read ports as ``CPL_DISCARD``. The writer closes an open burst with an empty beat as on a stop, and the row's bursts go out as the lane allows. Once the field reader, the gradient unit and the issue side are empty, the row is released ``SEG_SUSPENDED`` with resume point 0.

The redo starts from the state the row started from. Everything a row reads comes from memory or from caches that hold only memory contents: the start vectors from the coarser field, the I rows from the line buffer and the J pairs from the cache. A tile row or pair whose fill was discarded is marked invalid and loaded again. The only state is therefore the position, and a given-up row leaves the held position at its own index, level and row rather than at the next row. A redo that follows directly continues from there. If another context comes first, the switch saves that position, and the redo restores it. Words that the given-up row had already written are written again with the same values, so the field is bit-identical to an uninterrupted run.

===========================================  ==========================================================
Give-up taken in                             Outcome
===========================================  ==========================================================
the check, a switch's drain or save, or      the held position stays as it was, release once idle
the load step
the restore read                             the read drains, its data is dropped and the saved flag
                                             stays set, so the redo reads the save block again
the level wait or a row waiting for a lane   nothing of the row has been requested, release at once
the coarse field read                        the remaining bursts are dropped, the read drains
a sweep                                      issue stops, the pipeline drains, an open burst is closed
the cycle of the row's last result           not taken, the row is released ``SEG_DONE``
===========================================  ==========================================================

A row that was given up after its own restore, or at index 0, holds exactly what its save area already has, so the next switch writes no save beat and only sets the saved flag again. This matters because such a row may have been given up while it waited for a lane, with both lanes held by other contexts' writes, and its save would then find no lane either. A switch that is given up while its save waits for a lane keeps the held position, and the next switch saves it. A save that is queued in the cycle of the give-up or of a stop is done, so the held position is dropped with it and no later switch writes it again (``flow_giveup_save_push``). A stop wins over a give-up at every point, also in the cycle of the release, and the row is released ``SEG_STOPPED``.

``o_ctx_stalled`` tells the scheduler about work that we hold back before it reaches the engine, because the engine's own waiting flags cannot see it. It is high, one cycle late, while a lane holds a burst that it does not offer because the context is not eligible, and while a restore or coarse field read waits for the context's own writes.

The unit tests ``flow_giveup_sweeps``, ``flow_giveup_open_burst``, ``flow_giveup_save``, ``flow_giveup_save_push``, ``flow_giveup_reads``, ``flow_giveup_other``, ``flow_giveup_abort``, ``flow_giveup_end``, ``flow_giveup_random`` and ``flow_held_level`` drive the give-up and the held writes in ``tb_asw_flow_path`` and compare the fields with the flow model's. Its memory completes every read of the given-up context that it accepts while give-up is high as a discard, which stands in for the engine's discard at the port heads. ``flow_giveup_random`` gives up half of the starts of three jobs at random times, with held writes in a quarter of them. It passed on seeds 1 to 30 in the team's simulator, and ``make test`` runs seed 1.

Measured
========

The flow path testbench (``tb_asw_flow_path``) runs ``asw_flow`` and ``asw_grad`` on a port-level memory whose writes land only with their completion, so a read that overtakes an unacknowledged write sees old data. The top-level case ``flow_full_eye`` runs a whole job through the block from doorbell to fence.

==============================================  ==========  ==================================  ===================
Figure                                          Target      Measured                            Target run
==============================================  ==========  ==================================  ===================
block iterations a clock at level 0, rows of    0.125       0.137 (1,536 in 11,170 to 11,206    ``make test``
128 blocks, fixed 200-cycle read latency                    cycles in the two simulators)       (``flow_perf``)
block iterations a clock over a full-eye job,   0.125       0.134 (290,715 in 2,172,664         ``make throughput``
1080x1080 at level 0, four levels, 100 to                   cycles)                             (``flow_full_eye``)
200-cycle latency
==============================================  ==========  ==================================  ===================

Limits
======

* A row releases only after its last result has come back, so the gradient unit's pipeline drains at every row end. Rows of up to 270 blocks amortise this, and the short rows of the top levels spend most of their time waiting for the latency of three sweeps.
* Each stage of the solver holds at most one 16x16 partial product or one add, but the widest adds are 45 to 50 bits (det, the discriminant, Nx and Ny, the signed A·R and its rounding), and N is shifted by up to 40 bits in one stage.
* Write errors are gathered per context, not per row. When two rows of one context wait behind another context's row in the record FIFO, an error on the later row's bursts can be reported on the earlier row and missed on the later one. The job still ends with an error, because an error response faults the context.
* The beat and request FIFOs of the writer are shared by all contexts. A context whose writes are held by a write quota of 0 or an empty token bucket therefore holds up the writes of the contexts queued behind it, and the row completions behind its records, until a waiting deadline segment boosts it. A best-effort row of another context can stall on a full beat FIFO in the meantime.
* The I line buffer holds one context, so the first row after a switch reloads both of its tile rows, and after a full-width row of another context it also fills most of its J lines again (see `Switch cost`_).
* Blocks that have passed the gradient front when a row is given up still go through the J tag stage, so a few pair fills can still be requested, and the engine discards them at the port. Dropping them in the tag stage would also have to return their I slot counts.
* The top-level cases whose names begin with ``flow_giveup`` give the flow unit up through the scheduler. Only the unit tests time a give-up against a particular step of a row.
* The upsampled start vector is clamped to the 12-bit vector range, as the flow model does. The specification gives the doubled sum without a clamp, and an unclamped vector would not fit the field word.
