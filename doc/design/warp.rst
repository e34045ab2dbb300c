=============
Warp pipeline
=============

The warp pipeline (``asw_warp``) turns one strip of a warp job into output pixels, four horizontally adjacent pixels a clock. For each pixel it evaluates the context's homography, takes the reciprocal of the third component, looks up the destination vector field bilinearly at the projected position, subtracts the vector, clamps the sample position to the frame and filters four texels from the tile cache. The arithmetic follows "Warp arithmetic" in the interface specification bit for bit, and nothing here changes it.

The pipeline is cut into three sections that stall independently. Each section advances as a whole when the FIFO at its end has room, so no stage needs its own handshake.

==========  ==============================================  ==================================
Section     Stages                                          Stalls on
==========  ==============================================  ==================================
front       walk, dot products, normalize, reciprocal,      beat FIFO in front of the vector
            Px and Py, block coordinates (27 stages)        tag stage (8 entries)
middle      vector data stage, interpolation, sample and    tile cache request FIFO (4 entries)
            edge clamp (7 stages)
back        texel filter (5 stages)                         pixel FIFO (4 entries)
==========  ==============================================  ==================================

The vector tag stage sits between the front and middle sections, with a pass FIFO of 256 entries behind it, and the tile cache sits between the middle and back sections. With nothing stalling, the first beat of a strip is issued 39 cycles after the start handshake, reaches the tile cache 38 cycles later and leaves the pixel port about 7 cycles after its tile cache response.

Walk and homography
===================

The walk (``asw_warp_walk``) covers a strip in column blocks of 64 pixels, row by row inside a block, and counts the row segment index t as it goes. A beat carries its x, y and ``lane_valid``, and the walk marks the last beat of each row segment and of the strip. In a 150-pixel-wide frame, for example, the third column block is 22 pixels wide, so its row segments have six beats and the last beat has lanes 0 and 1 valid.

At a start the control (``asw_warp_ctrl``) takes the strip's first row as the strip index times the strip rows, clamps the row count at the frame bottom and, for a resume, splits t into column block and row by a six-step restoring division. The homography is taken from ``i_ctx_cfg`` on a start with ``resume`` low and written to a per-context snapshot (an ``asw_ram_1p`` of 8 x 288 bits). A resume reloads its own context's snapshot, so a commit that lands while a strip is suspended does not reach it.

The dot products are exact integers and are never multiplied out per pixel. We keep X, Y and D at the top of the current column block, at the start of the current row and at the current beat, and step them by 8·h\ :sub:`c0` from beat to beat, 2·h\ :sub:`c1` from row to row and 128·h\ :sub:`c0` from block to block. The four lanes add 0, 2, 4 and 6 times h\ :sub:`c0`. A 48-bit sum does not fit a stage, so every sum is kept as three 16-bit parts, and the carry out of each part is held in a register and added into the part above by the next step. One more stage after the lane sums takes the held carries into the parts above them, so X, Y and D leave the homography as plain 48-bit words. The start values come from a bit-serial multiply-accumulate over the column block, the first row and the row in the block, 26 cycles in all, which is where most of the 39 cycles of a start go.

Projection
==========

``asw_warp_project`` clamps D, finds its leading one, and shifts D, X and Y by the same exponent in the next stage. A and B are saturated in a third stage and travel as user bits through the four ``asw_recip`` units (one a lane, ``asw_recip_pkg::LATENCY`` stages). The products A·R and B·R are split into six partial products each in one stage, by the three bytes of A and the low 16 and high 9 bits of R, so that none is wider than 8x17 bits. The next stage adds the products of the two low bytes into the 16x16 and 16x9 partial products of A's low half, and the two stages after it sum everything with the rounding constant and cut it to Px and Py. Px and Py fit in 24 bits because the reciprocal never exceeds 2\ :sup:`24`.

Vector cache
============

Vectors are read through a cache of 256-byte row segments of the destination field. A segment holds 64 blocks of one block row, so a full-eye field row of 270 blocks is five segments.

=========================  ==============================================================
Item                       Value
=========================  ==============================================================
lines                      64, one segment each (16 KiB)
row group of block row by  by mod 4, 16 lines a group, fully associative inside the group
tag                        context, block row, segment index
bank of block column bx    bx mod 4, so each group has four banks
bank RAM                   ``asw_ram_1r1w`` of 128 x 64 bits, word (line, beat), two vectors
pass FIFO                  256 passes in ``asw_fifo_ram``, 312 bits each
fill requests              one 8-beat read per missing segment, at most 4 queued
=========================  ==============================================================

The weight table and the corner clamp follow the interpolation-weight table of the ray-casting survey (Ray Casting Architectures for Volume Visualization, section IV.C), with sixteenths of a block as the fraction. Block coordinates are clamped before any lookup, so no read leaves the field.

Four adjacent pixels at a scale near one fall inside a window of 3x3 blocks. Three consecutive block rows lie in three different groups and three consecutive columns in three different banks, so the nine vectors of the window are read in one cycle from nine of the sixteen bank RAMs. The prep stages find the window of each beat from the clamped corners of its valid lanes. A beat whose lanes span more than three block columns or rows (a zoom out by more than about 2.6) is looked up as one pass a lane, and the data stage merges the passes back into one beat.

The tag stage looks up every segment that the window needs, at most two per row. A miss takes a free line of its group, which reserves the room for the whole segment, and sends an 8-beat read on the vector read port. One miss is handled a cycle. Once all lines of a pass are present or requested, the pass goes into the pass FIFO with the line numbers, and the tag stage moves on without waiting for the data. A pass leaves the FIFO when none of its lines is still being filled, so a miss holds only the passes behind it in the FIFO while the tag stage keeps issuing reads ahead.

A line counts the passes in the FIFO that name it. The victim for a miss is a line with no pending pass and no fill in flight, preferring an invalid line, otherwise the next free line after a rotating pointer. When every line of a group is pinned, the tag stage waits for the data stage to release one.

Fill beats are written as they arrive, addressed by the request tag (group and line) and a beat counter per line, because completions of different contexts may interleave. A completion with ``CPL_ERROR`` or ``CPL_DISCARD`` marks its line bad and invalid. Passes that name a bad line get a zero vector, so that no undefined value reaches the tile cache, and the strip writer drops the pixels of the stopped context.

The lines of a context are invalidated at the first strip of each of its jobs, because a new field is written for each frame, and when its ``i_stop`` rises. A zero-field job makes no lookups and reads no vectors.

Sample and texel filter
=======================

``asw_warp_sample`` subtracts the vector, clamps the position to the texel centres and sends the four quads to the tile cache with ``src_base``, ``src_pitch`` and the context from the slot table. The user payload carries what the filter needs after the tile cache.

====================  =====  ==============================================
Payload field         Bits   Meaning
====================  =====  ==============================================
``ay``                31:0   vertical fraction, lane l in bits 8l+7:8l
``ax``                63:32  horizontal fraction, lane l in bits 8l+39:8l+32
``strip_last``        64     last beat of the strip
``segment_last``      65     last beat of a row segment
``lane_valid``        69:66
``y``                 81:70
``x``                 93:82  leftmost pixel of the beat
slot                  94     parameter slot of the strip-run
====================  =====  ==============================================

The filter treats every channel as ten bits. The horizontal products (10x9) take one stage, the row sums the next, and the vertical products (18x9) a stage of their own before the rounding and packing in the source format. Every product is kept as two partial products, by the low four and the high five weight bits. The row sums add the four horizontal ones of a row, and the rounding stage adds the four vertical ones of a channel with the rounding constant. The weights 256 - ax and 256 - ay are formed a stage ahead of their products.

Stall and drain
===============

A strip-run (one start up to its release) owns one of two parameter slots, which hold the context, strip index, frame size, format and surface addresses for every stage behind the walk. We release the unit as soon as the walk stops issuing, with ``SEG_DONE`` after the last beat of the strip, so the next start can begin its setup while the previous strip drains. A slot becomes free when its last beat has left the pixel port. If both slots are still draining, ``o_start_ready`` stays low.

With ``i_preempt`` high the walk stops at the next row-segment boundary and the unit is released with ``SEG_SUSPENDED`` and the next segment's index as the resume point. A run always issues at least one row segment before it can be suspended, so a start that meets a preempt left high still makes progress. The scheduler should therefore drop ``i_preempt`` once it has seen the release, or a deadline strip started right after would be suspended after its first segment.

While ``i_stop`` of the running context is high, nothing more is issued, and the unit is released with ``SEG_STOPPED``. The beats already issued drain through the pipeline and the tile cache, and their vector reads complete as discarded. Every rising ``i_stop`` bit, running or not, and every first strip of a job send ``o_tc_invalidate_valid`` for that context, one context a cycle. A start waits for these invalidates to go out before its first beat issues.

Reset clears the control, the slot counters, the line state and every FIFO. While ``i_rst_n`` is low no valid or ready output of the unit is high. ``o_start_ready`` and ``o_tc_rsp_ready`` can be high from the second cycle after reset.

Giving up a strip
=================

``i_give_up`` stops the walk at once, like a stop, unless the walk issues the strip's last beat or takes its preemption point in the same cycle, in which case that release stands. The beats already issued drain through the pipeline in order. The AXI engine completes the context's reads at the port heads as ``CPL_DISCARD`` while the scheduler's give-up and our ``o_discard_ready`` bit of the context are both high (the core forms the AND), so the vector cache marks those lines bad and the tile cache answers with whatever its failed fill left. None of these beats is kept, because the strip writer drops every beat of the strip while the give-up lasts. A give-up during the setup of a start ends the setup in the same way.

Because the pipeline drains in order, the context's previous strip, released ``SEG_DONE``, can still be in flight while its reads wait for the same tokens, and those reads must not be discarded. ``o_discard_ready[c]`` is a register that is low while any parameter slot of ``c`` holds a beat, except the slots of a strip whose walk has stopped for a give-up. The slot counts cover the strip's vector reads and tile cache requests as well, because a pass leaves the pass FIFO only once its lines have been filled and a beat leaves the pixel port only after its tile cache response. The running strip's own slot counts until its walk has stopped, so a release that meets the give-up keeps its reads. For example, if strip 1 is given up 45 cycles after its start while strip 0 still waits 250 cycles for its vector reads, the discard begins in the cycle after strip 0's last beat has left the pixel port, and strip 1 waits in the give-up state until its own beats have drained too. The strip writer drops only the beats of the given-up strip index, so strip 0 is written as usual.

The other slot can also hold an earlier run of the given-up strip itself, when the strip was suspended at a turn end and resumed before that run's beats had left. We leave that slot out of the gate as well, because its beats carry the same context and strip index and the strip writer drops them with the rest of the strip. Its unrequested row segments are at or after the restart point, so the redo walks them again. Waiting for its reads instead would hold the give-up for as long as the context has no tokens. For example, if strip 0 is suspended at segment 5 while its vector reads wait for tokens, resumed 15 cycles later and given up, the discard begins as soon as the walk has stopped, both runs drain with discarded reads, and the strip is released with the writer's count (here 0) as its resume point.

The match by context and strip index cannot take a slot of another job of the context, because the command processor offers a context's next job only once the scheduler has reported the last one. That happens after the strip writer has completed the job's last strip, when every beat of the job has left the pixel port, or after a stop, and a stopping context stays ``STOPPING`` while ``o_ctx_busy`` is high. An assertion in the control checks that a start with ``resume`` low finds no beat of its context and strip index in flight.

The restart row segment comes from the strip writer, which is the only place that knows which bursts of the strip it has requested. The control holds ``o_give_up_valid`` with the context and strip index from the give-up until the release, and the writer answers as follows.

=====================  =====  ==========================================================================
Signal                 Dir    Meaning
=====================  =====  ==========================================================================
``o_give_up_valid``    out    the strip of ``o_give_up_ctx`` and ``o_give_up_strip`` is given up
``i_restart_valid``    in     ``i_restart_point`` is final, 4 cycles after ``o_give_up_valid`` rose
``i_restart_point``    in     row segments of the strip that the writer has requested
``i_input_held``       in     per context, the writer's input buffer may hold a beat of the context
=====================  =====  ==========================================================================

A strip released ``SEG_SUSPENDED`` at a turn end is reported on ``o_suspended`` and ``o_suspended_strip`` until the context's next start. If the strip writer drops that strip's tail (see the strip writer's notes), ``i_redo_valid`` is high for the context, a start of the strip waits until ``o_ctx_busy``, ``i_input_held`` and ``i_redo_busy`` of the context are all low, and the walk starts from ``i_redo_point`` rather than from the scheduler's resume point.

The unit is released ``SEG_SUSPENDED`` with ``i_restart_point`` as the resume point once ``i_restart_valid`` is high, no beat of the context is left between the walk and the pixel port (``o_ctx_busy`` low) and the context's bit of ``i_input_held`` is low. The writer requests a strip's segments in walk order from its first one, so the count is the index of the first segment that it has not requested. It can lie before the start point of the run, when closed segments of an earlier run of the strip were still waiting for their context's write eligibility, and the redo then walks them again. A stop during the drain wins, and the unit is released ``SEG_STOPPED`` at once. For example, a 150-pixel-wide strip of 16 rows resumed at segment 20 and given up after the writer has requested 23 of its segments is released with resume point 23, and the redo starts at column block 1, row 7.

Verification
============

The unit testbench ``dv/unit/warp/tb_asw_warp.sv`` (file list ``warp_tb.f``) drives the segment port and models the tile cache and the vector read port. The tile cache model answers in order after a random latency with texels taken from a hash of the surface base and the texel position, and the vector responder serves each context in order, interleaves contexts and discards the reads of a stopped context. Every pixel is compared with a reference written in the testbench from "Warp arithmetic" in 64-bit integers, and every beat's position, strip, lanes and marks with the walk order.

=========================  =============================================================================
Phase                      What it covers
=========================  =============================================================================
identity                   identity homography and zero field
tall field                 a 24x640 frame with more block rows than lines, so lines are replaced
pinned lines               a vertical zoom that pins every line of a group and stalls the tag stage
rotation                   random camera rotations to 5 degrees with perspective, both formats, random
                           frame sizes and strip rows, first without and then with backpressure
wild                       arbitrary coefficients (planes behind the eye, clamped D) and zoom out on
                           the phase's largest frame, which splits beats into lane passes
suspend and resume         a best-effort strip preempted at random and resumed after a strip of another
                           context, with the context's homography register changed while it waits
stop                       a stop with vector reads in flight, then a new job on the same context
give-up                    best-effort strips given up at random points, in the setup, together with a
                           preempt and at the strip's last beat, with the context's vector reads
                           and tile fills discarded meanwhile, each redone from the restart point
                           after a strip of another context, and a stop during a give-up. With
                           ``+test=give_up_drain`` (``warp_give_up_drain``) it also gives up a strip
                           while the context's previous strip still waits for vector reads, checks
                           that strip's pixels and that the discard waited for it. With
                           ``+test=give_up_resume`` (``warp_give_up_resume``) it suspends a strip
                           whose vector reads take 20,000 cycles, resumes it at once and gives it up,
                           and checks that the earlier run's reads are discarded, that the release
                           comes within 2,000 cycles of the resume and that the redo is exact
reset                      a reset in mid-strip, then a strip started in the first cycle after reset
throughput                 a 640x64 job with 200-cycle vector latency and nothing else stalling
=========================  =============================================================================

In the give-up phase the testbench stands in for the strip writer. It answers with a restart point of up to two segments fewer than the strip has fully delivered, after a random delay, holds the context's bit of ``i_input_held`` for up to three cycles after a beat of the context, and checks the release and the redone pixels against the reference. The pixels that cross the port after the give-up are checked for position only, and those of a strip whose release met the give-up are checked against the reference like any others.

The testbench also stands in for the engine's discard. While ``i_give_up`` and the context's ``o_discard_ready`` bit are both high it discards the context's queued vector reads and marks its queued tile requests failed, which are then answered with inverted texels. Every such discard must find no beat of an earlier strip of the context still on its way to the pixel port, and a strip-run that sees one must end given up. Beats of an earlier run of the given-up strip may be met, and that run's pixels are then checked for position only. While such a run still has beats to deliver, the writer's stand-in takes its restart point from that run's delivered segments.

Backpressure means ready at 80% on the tile cache request, response and pixel ports and on the vector read port, tile cache latency of 2 to 40 cycles and vector latency of 20 to 250 cycles. The testbench also checks that no vector read leaves the field, that zero-field jobs read no vectors, that tile requests name the job's surface, and that the invalidate of a job's first strip comes before its first tile request. The seed is the plusarg ``+seed`` (1 unless given).

====================================  ==================  ===================  ==================================
Result                                The simulator       Verilator            Measured by
====================================  ==================  ===================  ==================================
pixels a clock, throughput phase      4.000               4.000                ``make test`` (``warp``), seed 1
pixels checked against the reference  154,797             167,355              ``make test`` (``warp``), seed 1
strips given up and redone            9                   9                    ``make test`` (``warp``), seed 1
reads and fills discarded             690                 878                  ``make test`` (``warp``), seed 1
cycles a give-up waited for an        703                 573                  ``make test``
earlier strip                                                                  (``warp_give_up_drain``), seed 1
cycles from the resume to the         236                 229                  ``make test``
release of a given-up resumed strip                                            (``warp_give_up_resume``), seed 1
====================================  ==================  ===================  ==================================

The target for the throughput phase is 4 pixels a clock. The two simulators draw different random sequences from the same seed, so their jobs and counts differ. The full-eye throughput target with 20% backpressure is measured at the top level and not here.

Limitations
===========

* A beat split into lane passes takes up to four cycles in the tag and data stages, so a homography that zooms out by more than about 2.6 runs at one to two pixels a clock.
* The setup of a start (39 cycles) is not hidden behind the previous strip's issue. It costs about 0.2% on a 32-row strip of a full eye and about 13% on 8-row strips 128 pixels wide.
* A give-up waits while the context's previous strip has beats in the pipeline, so a context whose previous strip waits for its tokens still holds the unit until those reads are served. Reads and beats of another best-effort context's earlier strip do not hold the give-up when that context is blocked, because it is then boosted while the running one holds the unit. Those of a context that is only slow drain at its own rate. A deadline context's are not boosted and wait for its own tokens. The same holds for the previous strip's writes once its closed row segments fill the context's buffers in the strip writer, because its later beats then wait at the pixel port until the context may write again.
* The suspended strip whose tail the strip writer drops is redone from the writer's redo point, so its segments after that point are read and filtered twice. The unit testbench ties the redo inputs low, so this path is exercised only at the top level (``warp_giveup_two``).
* The tag stage compares, chooses a victim and writes the tag in one cycle, which is one of the longest paths of the unit.
