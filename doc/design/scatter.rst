==============
Vector scatter
==============

The vector scatter (``asw_scat``) turns a source vector field into the destination field that the warp resamples. Each segment of a scatter job is one source block row. The unit reads that row, scales every vector by the job's phase, splats it into an on-chip ring of destination rows, and then hole-fills every destination row that no later source row can reach. A row is written out one pass later, once the row below it has been filled along its length, because the fill between rows needs it. The arithmetic, the collision rule and the hole fill are the ones in "Vector scatter" of the interface specification, and nothing here changes them.

The unit runs one job at a time. The ring carries state from one segment to the next, which is why the scheduler locks the unit to a job.

=====================  ================================================================
Module                 Job
=====================  ================================================================
``asw_scat_ctrl``      segment sequencer, job fields, job tag, stale flags, idle scrub and
                       discard gate
``asw_scat_fetch``     source row reads, two row buffers, block feed
``asw_scat_parallax``  parallax of each block from its depth code and the job's camera
``asw_scat_splat``     scale, displacement, place and merge pipeline with forwarding,
                       saturated and near counts
``asw_scat_fill``      final-row pass: read, clear, row fill, fill between rows of the row
                       before, packing into bursts
``asw_scat_write``     burst queue, write sender, one completion record a segment
=====================  ================================================================

Destination ring
================

A splat lands at most 16 block rows above or below its source row, so while source row k is splatted the live destination rows are k - 16 to k + 16. The ring keeps 34 rows of 270 entries, and destination row r sits in ring row r mod 34. An entry holds the valid bit, a 2-bit job tag, the depth, the scaled vector and its motion ``|sx| + |sy|`` (58 bits). We store the motion because the collision compare would otherwise need two absolute values and an adder in the cycle after the RAM read. Four neighbouring entries share a word of one ``asw_ram_1r1w`` (2,312 words of 232 bits, 68 words a ring row), so that the scrub below clears a ring row in 68 cycles.

Each job takes the next of four tags when it starts, and every splat writes the running job's tag. An entry counts as valid only if its valid bit is set and its tag is the running job's, both in the splat compare and in the final-row pass. Entries that a stopped or displaced job left behind therefore read as empty, and the next job splats at once without clearing them first. Forwarded entries never need the check, because they were written by the running job.

The RAM has one read and one write port, and three users share it in time: the splat pipeline, the final-row pass and the scrub. The sequencer never runs two of them together, which the top module asserts.

Segment sequence
================

A segment goes through these steps:

#. Wait until the row buffer holding source row k is complete. For the first row of a job, also wait until no ring row can hold entries of the job's tag (see `Stale rows and the scrub`_).
#. Splat row k, one block a clock, and wait for the pipeline to drain.
#. Hand the row buffer back to the fetch, which starts on row k + 2.
#. Pass each final row through the fill, which writes out the row before it. After row k the final row is k - 16, and after the last source row it is every row not passed yet, followed by one pass without a final row that writes the last row.
#. Release the segment ``SEG_DONE`` and close its completion record.

For example, in a job of 20 rows the segments of rows 0 to 16 write nothing (segment 16 passes row 0), segments 17 and 18 write destination rows 0 and 1, and segment 19 passes rows 3 to 19, writes rows 2 to 18, and then writes row 19.

The fetch reads ahead by one row. While row k is splatted and filled, the bursts of row k + 1 are in flight, so a 200-cycle read latency is hidden as long as a row takes longer than the latency plus its beats. At full width a row takes about 600 cycles. The full-eye run uses a 200-cycle read and write latency, phase 128 and depth, first without parallax and then with parallax and motion (translations up to 50 mm an axis, f from 600 to 1,200 pixels). The figures below are from Verilator with seed 1.

===========================================  ==============  ==============  =============
Figure                                       Target          Measured        Make target
===========================================  ==============  ==============  =============
full eye of 270 x 270 blocks                 200,000 cycles  165,216 cycles  ``make test``
(``scat_full_eye``)
the same with parallax and motion            200,000 cycles  165,361 cycles  ``make test``
===========================================  ==============  ==============  =============

The test runner's other simulator draws different random fields from the same seed, and there the two runs took 165,264 and 165,217 cycles. Before the fill between rows and the parallax stage the first run took 157,643 cycles.

Reads
=====

Source rows are read on read stream 3, the vector row first and then the depth row when depth is enabled. A job with parallax and without motion reads the depth row alone, and the feed gives it zero vectors. A full-width row is 5 vector bursts and 3 depth bursts of up to 8 beats. Each burst has its own tag (row buffer, kind and burst index), and beats are written into the buffer RAMs (128 x 256 bits for vectors, 64 x 256 bits for depth) at the tag's place and a beat count kept per tag. A tag is reused only after its last beat has arrived. When a job is dropped, every busy tag is marked so that its beats are thrown away, which keeps the late beats of a stopped or displaced job out of the next job's rows.

Read completions are registered before they are decoded, and row addresses step by the pitch in two 16-bit halves on two cycles, so no stage of the fetch holds a 32-bit add. The feed reads a vector beat every 8 blocks and a depth beat every 16. The buffer RAMs hold their output between reads, so each beat is read once, in the cycle before its first block.

Parallax
========

Every block passes the parallax stage on its way from the feed to the splat, whether the job has parallax or not, so the pipeline has one shape. The stage takes one block a clock and, with the sum stage of the splat, adds 25 cycles to the end of each row. It computes exactly the steps of "Parallax" in the interface specification. The four products that depend only on the job (``f·tx``, ``f·ty``, ``(64 - cx)·tz`` and ``(64 - cy)·tz``) are registered from the job fields on every cycle, each multiply in a register stage of its own. They settle two cycles after a job starts, long before its first block arrives. The row term adds ``128·tz`` each time the row number steps, and the column term restarts at the first block of a row and adds ``128·tz`` per block.

================  ==================================================================================
Stage             Work
================  ==================================================================================
1                 column term, code decoded to ``Zf`` in 1/256 mm by one shift, far flag
2                 ``Nx = f·tx - column term``, ``S = Zf + 16·tz``
3                 near test ``S < 25,600``, leading one of S, ``|Nx|`` and ``|Ny|``
4                 mantissa of S, leading ones of the numerators
5                 numerator mantissas, ``kS + 50 - kX`` per component
6 to 20           ``asw_recip`` of the mantissa of S (its 15 stages), with the rest carried alongside
21                ``MR`` and ``kR``, the shifts h
22                ``MX · MR`` and ``MY · MR``
23                shift by ``h - 1``, leaving the rounding bit at the bottom
24                round half up, hold at 4095, sign
================  ==================================================================================

The rounding is split so that no stage holds both a 32-bit shift and an add. Shifting by ``h - 1`` and then adding one and halving gives ``(P + 2^(h-1)) >> h`` exactly. A shift of 32 or more gives zero. A far block, a near block and a job without parallax leave the stage with zero parallax, and a near block is flagged so that the splat drops it.

Splat pipeline
==============

================  ==================================================================================
Stage             Work
================  ==================================================================================
multiply          ``vx · p`` and ``vy · p``, each as two partial products split at bit 5 of the phase
round             sum of the partial products, scaled vector ``(product + 128) >>> 8``, 2048 held at 2047
sum               displacement ``D = clamp(s + du, -2048, 2047)``, near blocks dropped, job counts
offset            block offsets ``(D + 64) >>> 7``, motion ``|Dx| + |Dy|``
place             destination column and row, field check, ring row (one add and one correction by 34)
read              word address ``ring row · 68 + column / 4``, RAM read
load              RAM data registered
compare           collision rule against the newest value of the entry, entry merged into its word
write             merged word written back
================  ==================================================================================

Only ``v = -2048`` at phase -256 scales to +2048, which does not fit the 12-bit vector of the destination word. The multiply stage flags exactly that pair of inputs, and the round stage then puts 2047 in place of the sum, so the clamp costs a mux and no compare after the adder. The held value is the one that the sum uses. For example, a splat of (-2048, 0) at phase -256 moves 2047/16 pixels, lands 16 blocks to the right and has metric 2047, so it ties with a splat of (1024, 1023) that got there first and loses to it.

We register the RAM output before the compare to keep the macro's output mux out of the compare path. A splat therefore reads its word three cycles before the write of the splat just ahead of it, and up to three earlier results can be missing from the value it reads. At the read we compare the splat's word address with the three splats ahead (in load, compare and write) and carry the three match flags along. At the compare the newest matching word is taken instead of the RAM data, from the write register or from two history registers behind it. Matching whole words matters, because a splat to a neighbouring entry of the same word writes the word back with this entry in it. A read of the word being written in the same cycle is not allowed by the RAM wrapper, and it is suppressed, because that value always comes from the forward. This holds one splat a clock for any pattern. In ``scat_collide`` every splat of a 16 x 16 field lands on the centre entry.

Final rows
==========

The fill reads a final ring row in order, one word for every four entries, keeps the word for its last three entries, and writes a zero word one cycle behind each read, so the row is clean for reuse when the pass ends. Entries go through a window of five, the entry being emitted and four ahead, which is as far as a fillable hole can reach. The fill keeps the last valid entry to the left and the number of empty entries since it. For an empty entry it finds the nearest valid entry in the window, or the row end, and works out the length of the hole from these. The right neighbour is taken only if it is strictly deeper (with depth) or moves strictly less (without), so equal depths and equal motion take the left one. Four pad cycles after the last read push the end of the row through the window.

The row fill gives each entry of the final row f as a row entry: a splat, a filled entry with the vector of its neighbour, or empty. A row entry keeps a key for the fill between rows, the depth with depth enabled and ``|sx| + |sy|`` without, of the splat it holds or copies. The row buffer (``asw_ram_1r1w``, 270 words of two row entries) holds rows f - 1 and f - 2 at each column. As an entry of row f leaves the row fill, we read its column, emit row f - 1 from it, and write rows f and f - 1 back one cycle later. An entry of row f - 1 that is still empty takes the row entry above (row f - 2) or below (row f), each as it stood after its own row fill. With depth the larger key wins, without depth the smaller, and the upper one wins a tie. It is flagged as filled. Row 0 has no row above, and the pass without a final row at the end of the job gives the last row no row below. The first pass of a job emits nothing.

We chose this buffer over a 35th ring row. The ring still clears each row as the fill reads it, so its 34 rows and the scrub are as before, and the fill between rows reads rows that no splat can change any more.

Words are packed eight to a beat with a strobe per word, and beats eight to a burst at the row address plus 256 bytes a burst. The sequencer starts a final row only when the beat queue (64 beats in ``asw_fifo_ram``) and the burst queue (16 entries) have room for a whole row, so the fill never stalls.

Writes and completion
=====================

The sender takes a burst off the queue only once all its beats are queued, requests it on write stream 2 with the segment's record as the tag, and sends its beats. Each segment owns one of four records, opened at the start and closed at the release. A record counts the segment's bursts from queueing until their write completion, or until they are dropped. The oldest record completes its segment once it is closed and its count is zero, with ``SEG_ERROR`` if a write completed with an error or discard, ``SEG_STOPPED`` if bursts were dropped for a stop, and ``SEG_DONE`` otherwise. A start is taken only when a record is free.

Parallax counts
===============

The sum stage of the splat counts the job's saturated and near blocks in two 32-bit counters, which restart when a job starts, so a job that is given up and restarted counts its blocks once. When the last segment of a job with parallax is released ``SEG_DONE``, the counters are copied to its record. They leave on the count port in the cycle in which that record completes ``SEG_DONE``, and a record that completes with any other status, or is opened again, drops them.

=======================  ===========  ======================================================
Port                     Width        Meaning
=======================  ===========  ======================================================
``o_count_valid``        1            one cycle, with ``o_complete_valid`` of the job's last
                                      segment
``o_count_ctx``          ``ctx_t``    the context of that completion
``o_count_saturated``    32           blocks whose parallax was held or whose sum was clamped
``o_count_near``         32           blocks not splatted because ``S < 25,600``
=======================  ===========  ======================================================

Stops, errors and reset
=======================

When ``i_stop`` of the running context rises, the segment is released ``SEG_STOPPED`` in the next cycle, the fetch drops the job, and the feed stops. A final row already being read is read to its end. Its bursts, and any burst of the context still queued, are dropped instead of requested. The stopped segment's record is marked, so its bursts are dropped even if the context is reset and runs again before the sender reaches them (the ``scat_stop`` case restarts the context as soon as the earlier segments have completed). Bursts already requested complete through the AXI engine, and every write stays inside the destination rows. A destination row that was being written at the stop can be left partly written. The record of a stopped segment closes once the pipelines have drained, and it produces no completion. A ``CPL_DISCARD`` write completion counts as an error unless it comes from a give-up (see `Giving up a job`_). The unit takes no new start until then, which is at most one final-row pass (about 280 cycles at full width).

A read that completes with an error releases the segment that needs the row with ``SEG_ERROR``. The AXI engine faults the context at the same time.

A start with index 0 always begins a new job, also when it displaces a best-effort job whose rows are still in the ring. The new job takes the next tag and starts splatting as soon as its first source row has arrived.

Giving up a job
===============

``i_give_up`` is a level from the scheduler that stays high until the release. When it meets a segment in progress (set-up, waiting for its row, splat or final rows), we drop the job in mid-row as for a stop. The fetch marks its busy read tags so that their beats are thrown away, the feed stops, the splat pipeline drains into the ring under the job's tag, and a final row already being read is read to its end. Unlike a stop, the segment is not released at once. We wait until the read request that may still be presented has been taken (the AXI engine discards it once the discard gate below is open), every read tag is free again and no write of the job is presented on the write port, and then release the segment ``SEG_SUSPENDED`` with resume point 0. Waiting for the reads costs at most one read latency.

Every record carries the job tag of its segment. In the cycle of the give-up we mark every record of the running job abandoned, so the queued bursts of the given-up row and of the job's earlier rows are dropped when they reach the head of the burst queue instead of being requested, and a ``CPL_DISCARD`` completion of an abandoned record is not an error. The given-up segment's record closes silently, and the records of rows already released still complete ``SEG_DONE`` (``SEG_STOPPED`` if a stop dropped their bursts). At most four records are open and they retire in order, so the job tag names the running job's records exactly. The restarted job rewrites every destination row, so dropping the earlier rows' bursts loses nothing.

The job is restarted by a start with index 0, which begins a new job under the next tag, so its splats never take the entries that the given-up job left in the ring. Those rows keep their stale flags and are scrubbed like the rows of a displaced job. A stop that comes during the drain makes the release ``SEG_STOPPED``. If the segment ends in the cycle in which ``i_give_up`` rises, its release stands.

The AXI engine sees the give-up only through the discard gate ``o_discard_ready``. The core passes the scheduler's ``o_give_up_ctx`` of the scatter on to the engine only where the gate is high. The gate of the running context opens the cycle after the job has been dropped for the give-up (two cycles after the level rises), and only while no record of that context is open other than the abandoned ones of the given-up job. A record of an earlier job of the context, or of a row whose end met the rise of the level, therefore keeps it shut until that record's last write has completed. A give-up that meets a row end is never taken, so the gate does not open at all, the job goes on, and the read of its next row and the bursts of its released rows reach memory as usual. Everything the engine does discard belongs to the given-up job and is written again by its restart.

For example, the last rows of job A of context 4 still wait for tokens at the write port when job B of the same context is given up. B is dropped at once, but its read of row 0 stays at the head of the read port until A's writes have completed and the gate opens. If the context's tokens never return, the give-up waits as long, which is the case of a warp strip behind its context's earlier strip. Only the read of B is held by this, because A's bursts hold the write port in any case.

``o_ctx_pending`` keeps its definition through a give-up. The fetch's bit falls when the job is dropped, a presented read keeps the bit until it is taken, and the records keep it until they retire.

Stale rows and the scrub
========================

The tags alone would fail once they wrap, because an entry of a job four starts back would read as valid again. We keep a flag per ring row and tag that says the row may still hold entries of that tag. A splat write sets the flag of its row and the running tag, and a completed final-row pass clears the flag of the running tag. A job that ends normally passes every row it wrote through the fill, so it leaves no flag behind. Only a stopped or displaced job does.

Rows with any flag set are scrubbed while the unit has no job, and while a new job waits for its first source row. The scrub writes one zero word a clock, 68 cycles a row, and clears all flags of the row at its end. When splats start in the middle of a row scrub, that row is started again from its first column later, or entries splatted behind the scrub would lose their flag. A new job waits before its first splat only while a row still holds a flag of its own tag, which needs the job four starts back to have ended early and the unit to have had no idle time to scrub since. After block reset every flag is set, because the RAM holds no known state, so the first job after reset waits until the whole ring has been scrubbed (about 2,350 cycles, usually while the unit is still idle).

Verification
============

The unit testbench (``dv/unit/scat``) computes the expected destination field with its own implementation of the specification's rules, scanning whole rows for the row fill and then taking the rows above and below for the fill between rows, and compares every word of the field. Its parallax is worked per block in 64-bit integers with the testbench's own reciprocal model, and it checks the count port against its own counts after every job. Its memory model checks that every write lies inside the destination rows, and for the give-up it discards the given-up context's requests as the AXI engine does, while the scheduler's level is high and the unit's discard gate of that context is open. ``scat_random``, ``scat_stop``, ``scat_give_up`` and ``scat_give_up_queued`` also pass under Verilator with seeds 1 to 8, and these with ``scat_collide``, ``scat_reset`` and ``scat_corners`` with seed 1 from a random register state in the unit (the test runner's ``--random-state asw_scat`` option). ``scat_collide``, ``scat_reset`` and ``scat_corners`` passed seeds 1 to 8 before the discard gate and were not run on other seeds since.

==========================  ==============================================================================
Test                        Content
==========================  ==============================================================================
``scat_random``             phases 0, 128, 256, -256 and -77 on a 24 x 20 field, a 1 x 1 field, a 5 x 37
                            field, then 12 random jobs (sizes to 70 x 40, random phases, depth on or off,
                            vectors past the edges) and 6 random parallax jobs, a quarter of them without
                            motion, with random memory latency and backpressure
``scat_collide``            every splat onto one entry, with and without depth, and a field of full ties
``scat_stop``               stops at random points, in a final row and between two segments, with slow
                            ports, a start taken while stopped, early restart of the context, a best-
                            effort job displaced twice by deadline jobs and restarted from row 0 each
                            time, four jobs dropped after 20 rows with no idle time between them so
                            that the fifth reuses a stale tag and waits for the scrub, a read error
                            and a write error
``scat_reset``              block reset in mid-traffic, a start in the first cycle after it, then a full
                            job
``scat_full_eye``           the figure above
``scat_corners``            a scaled component of 2048 held at 2047 in a collision, alone and in both
                            components, with and without depth, the hole fill with neighbours of equal
                            depth, without depth, and of equal motion, the fill between rows of an
                            expansion by 1.25 (both rules and the tie), the first and last rows, an empty
                            field, and for parallax the specification's example (``du = 165``),
                            saturated and near blocks at 250 mm, jobs without motion whose source field
                            is a read error, and a wall at 1 m after a 40 mm step forward
``scat_give_up``            a stalled best-effort job given up while it waits for a source row, with a read
                            and a final-row burst at the port heads, another job that runs past its
                            leftovers, a restart given up again in a final row, a third job and a full run,
                            then a job given up behind the queued last rows of an earlier job of its
                            context (no discard and no release until they are written), a give-up that
                            rises as a row ends (no discard), and a stop during the drain of a given-up
                            row, with every completion checked in order. The job given up twice has
                            parallax, and its counts must come once, from its full run
``scat_give_up_queued``     a row that ends as ``give_up`` rises while the final-row burst of the row before
                            it waits unissued in the engine's port buffer, which the testbench discards
                            if the gate opens, so the gate must stay shut and every word be written
``scat_displace_starved``   a deadline job displaces a best-effort job whose context has no tokens unless
                            boosted, with the scheduler's drain boost modelled from ``o_ctx_pending``
==========================  ==============================================================================

A line and branch coverage build of the unit testbench under Verilator, run outside the make targets on the five passing runs before the ring entries carried job tags, reached every line and branch of the unit except the release of an out-of-order start (which the scheduler never sends), the two ``default`` branches of the state machines, and the marking of a read request that is still waiting when its job is dropped. That last case arises in ``scat_displace_starved``, which was not part of that coverage build.

The top-level scatter cases of the test plan (``scatter_depth`` to ``dr8_stream_ids``) run the unit through the command processor, the scheduler and the AXI engine against the transaction-level model, which is written from the specification alone. With the discard gate in place, all of them, ``blocking_scatter`` and ``scatter_giveup_bucket0`` passed under both simulators of the test runner (the cases of ``make test``, run alone). The top-level full-eye case ``scatter_full_eye`` counts from the doorbell to the fence. Run alone as ``make throughput`` runs it, under Verilator, it took 165,156 cycles against the limit of 200,000 with the fill between rows and the parallax stage in place (157,582 before them, and 164,434 before the job tags, when the first job after reset waited for a scrub of about 9,200 cycles). The throughput case ``parallax_full_eye``, a full eye with parallax run the same way, took 162,910 cycles.

Mutants M31 to M33 of the mutant table are the scatter's. All three are killed by ``scat_random`` (``dv/mutants/run_mutants.py --only M31 M32 M33`` with the team's simulator), also after the fill between rows and the parallax stage.

Open points
===========

* The discard gate is shown at the unit level only, with the AXI engine modelled by the testbench. No top-level case times a row end to the cycle in which the scheduler raises ``o_give_up``, so the closed gate is not reached there. ``scatter_giveup_bucket0`` shows the gate opening through the core.
* A give-up of a job whose context still has writes of an earlier job waiting for tokens waits for them, and meanwhile the given-up job's read holds the scatter's read port. The same happens to the writes of a job's rows from before a displacement when its restart is given up.
* The release of a given-up job does not wait for its abandoned bursts to leave the burst queue, which can take until a burst of another context ahead of them is written. They are never requested.
* The ring RAM has 2,312 words and the row buffer 270, neither a power of two. ``make elab`` warns for each that a read could pass its end in the behavioural model. The addresses are bounded by the ring geometry and the field width, and ``asw_ram_1r1w`` asserts the range in simulation.
* A read request that is already presented when its job is dropped stays presented until the AXI engine takes it, and its beats are then discarded by tag. Because the engine takes a stopped context's requests first, this is a few cycles, but no test measures it against the four-cycle margin of the command processor's ``STOPPED`` state.
* The read and write ports each serve their requests in order. When a deadline job displaces a best-effort job, the best-effort context's read of its next row and its queued final-row bursts stay ahead of the deadline job's requests. ``o_ctx_pending`` reports that work, so the scheduler keeps the best-effort context boosted until it has left the unit. The scheduler ends the boost as soon as the bit falls, so the fetch holds the bit for the whole time the job has reads left, not only while a request is presented. A one-cycle gap between two bursts once let a displaced job's next read wait for its tokens (12,900 cycles in ``blocking_scatter``). ``scat_displace_starved`` stands the AXI engine's held port in with a context that has no tokens unless boosted, and measured 133 cycles from the deadline job's start to the release of its first row against a bound of 5,000 (``make test``). Before the ring entries carried job tags the same case took 8,530 cycles, nearly all of it the scrub of the rows that the displaced job left behind.
* The fetch reads one row ahead. Narrow fields under long latency wait for each row, which no target covers.
* The parallax cases of the test plan (``parallax_chain``, ``parallax_sky_block``, ``parallax_corners``, ``scatter_wall_forward``, ``parallax_planes`` and ``scatter_expand_125``) passed under both simulators of the test runner, run alone, ``parallax_chain_mv`` under the team's simulator and ``parallax_full_eye`` under Verilator. The other runs of those two were not made.
* At the unit level the parallax arithmetic is checked against the testbench's own implementation of the specification and the specification's one worked example, and at the top level against the transaction-level model in the cases above.
