=============
Design review
=============

The architecture plan was reviewed against the requirements before design work started, and once more later by reading the plan and the requirements without running anything. Each finding below was worked as a concrete failing case, and the plan or the specification was changed. The last column names the test or run that covers the finding, or says that none exists yet.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A best-effort overlay warping 64-row, 2160-wide strips at a token rate of one byte a clock (or a read quota of 1) holds the warp unit for 0.5 M to 2.5 M cycles, while eye strips fall due every 35 k to 71 k cycles.
     - high
     - Best-effort warp strips are suspended at 64-pixel row segments, pyramid strips are 8 rows, scatter segments are source block rows, and a best-effort context holding a unit that a deadline segment waits for inherits deadline class and bypasses its bucket for the requests of that unit only. The boost is kept past the release while the unit still holds work of that context. The blocking term is stated in the scheduling specification.
     - ``dr1_blocking``, ``isolation_suspend`` and ``dr1_stream_quota1`` (top-level cases with the blocking term measured, ``make test``), ``dr1_quota0`` and the blocking cases ``blocking_scatter``, ``blocking_pyramid`` and ``blocking_flow``, the scheduler tests ``sched_inherit``, ``sched_drain`` and ``sched_drain_scatter``, and the scatter test ``scat_displace_starved``
   * - DR-2
     - With a display FIFO of a few lines, the reorder buffer drains at scanout rate, so the warp unit is held for the whole frame and two eyes on one buffer each get half their strip rate.
     - high
     - The display controller accepts a strip only when it can take all of it, channels are independent, and a stream strip starts only once its channel holds a grant.
     - the stream unit test ``out_stream`` (a channel without grants while another streams, 3.98 pixels a clock at 2160 wide) and the top-level cases ``stream_scanout`` (FIFOs that grant by room and drain at scanout rate, with best-effort warp work) and ``stream_channels``
   * - DR-3
     - In-place addressing ``t·S mod (N−1)`` sends the last segment to address 0, over the first, and a width change between strips breaks the sequence.
     - high
     - The last segment stays at N−1, S restarts at 1 when the buffer is empty, and a strip of another size waits for the buffer to empty.
     - ``out_stream`` (every buffer address against the reference, 47 strips at 2160 wide past the period of S, widths not a multiple of 64, width and height changes) and the top-level cases ``stream_period`` and ``stream_sizes``
   * - DR-4
     - A fault or abort of the context writing a stream strip leaves the strip never offered, and every later stream strip, the eyes' included, waits behind it.
     - high
     - A stopped stream strip is closed with a constant fill and offered with an error flag, and a TREADY watchdog raises an interrupt.
     - ``out_stream`` (stop in mid-strip, a strip started after its context stopped, the watchdog) and the top-level cases ``stream_abort``, ``stream_fault`` and ``stream_watchdog``
   * - DR-5
     - Rotating among units gives one best-effort context alone on the pyramid as much bandwidth as five sharing the warp, a fivefold spread, and whole strips are too coarse for 10% over 1,000,000 cycles.
     - high
     - Best-effort AXI arbitration is deficit round robin per context, in bytes, across all units, and best-effort warp work is preemptible at row segments.
     - ``dr5_fairness`` and ``axi_fairness`` over 1,000,000 cycles (``make long``), ``sr6_warp_drr`` (``make test``)
   * - DR-6
     - Two deadline flow jobs with interleaved deadlines switch at block rows, and the second overwrites the first one's line buffer and position.
     - high
     - The flow unit saves and restores its state on every context switch, keyed on the job's saved flag. Flow deadlines are per job and ties keep the running job.
     - ``dr6_flow_interleave`` and the unit test ``flow_switch`` (``make test``)
   * - DR-7
     - On a 128x128 frame, flow level 2 reads the level-3 field about 100 cycles after writing it under 200-cycle random latency, and AXI orders neither. Fences signalled before write responses have the same hazard.
     - high
     - A unit waits for every write response of a surface before reading it back, and a job completes and signals only after all its write responses.
     - ``dr7_raw_hazard``, ``dr7_flow_raw_hazard`` and ``backpressure_reorder`` (``make test``)
   * - DR-8
     - The scatter of frame k+1 and the warp vector reads of frame k shared one stream number, so in-order responses went to the wrong unit.
     - medium
     - One stream number per requesting unit, eight for reads and five for writes.
     - one stream per unit in the ID map, checked by ``axi_engine``, and ``dr8_stream_ids`` (``make test``)
   * - DR-9
     - A blocking 8 KiB vector cache misses about 20 times a 32-row strip (3.2 pixels a clock) and about 49 times at 5 degrees (2.5 pixels a clock).
     - medium
     - The vector lookup is decoupled like the tile cache, with a run-ahead tag stage and a latency-covering FIFO, and holds at least 16 KiB.
     - ``full_eye_throughput`` (``make throughput``)
   * - DR-10
     - The solver's determinant (about 21x21 bits), its update terms and the warp's Newton-Raphson steps do not fit one 1,739 ps stage as single multiplies.
     - medium
     - Such multiplies are split into 16x16 partial products over several stages.
     - ``make synth``
   * - DR-11
     - A best-effort context with no tokens at the head of the command processor's single port delays the eyes' descriptor fetches and fence writes.
     - medium
     - The AXI engine exports each context's eligibility, and the command processor presents only eligible contexts.
     - ``dr11_eligibility`` (``make test``)
   * - DR-12
     - The bilinear vector lookup reads block row −1 on the first rows, row 270 on the last, and up to 17 blocks beyond the field at 5 degrees, which can fault an eye on its window check.
     - medium
     - Block coordinates are clamped to the field before the lookup.
     - ``dr12_field_clamp`` and ``vector_field_edge`` (``make test``)

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - Flow measured motion from the older frame, so vectors sat at the objects' old positions while the warp resampled the newer frame. An object moving 32 pixels tore at its leading edge at phase 0.5, and tests with uniform motion could not see it.
     - high
     - Vectors are anchored to the newest frame. Flow takes I as the newest frame and writes the negated solution, and application fields follow the same rule.
     - ``flow_leading_edge`` checks the flow field of a moving object, leading edge included (``make test``). The planned chain of flow, scatter and warp at phase 0.5 on that field is not run yet.
   * - SR-2
     - An overlay strip waiting for its full display channel held the single reorder buffer, so the eyes' strips waited although their channels had room.
     - high
     - Per-channel grants: a stream strip starts only when its channel holds room for the whole strip.
     - ``out_stream`` (grant counters, a channel without grants) and the top-level case ``stream_full_overlay``
   * - SR-3
     - A best-effort stream strip suspended half written blocked the eye strip behind it, which in turn blocked the overlay from resuming.
     - high
     - A started stream strip is never suspended, and it keeps deadline class and the bucket bypass while a deadline strip waits.
     - the scheduler's refusal to suspend a stream strip is checked by ``sched_inherit``, and the top-level case ``stream_suspend`` runs it with the eyes' deadlines
   * - SR-4
     - A segment start on another unit of the same context reloaded the active registers and changed the homography halfway through a warp strip.
     - high
     - Each unit takes its own copy of the fields it uses at its segment start and keeps it until the segment ends, across suspension too.
     - ``sr4_suspend_commit`` (a resumed warp strip) and ``sr4_scatter_commit`` (a scatter row started in mid-strip, the other-unit path), ``make test``
   * - SR-5
     - Two best-effort full-eye scatter jobs switched by deficit round robin after every row restarted each other forever, and a deadline job displacing another had no way to keep its half-built ring.
     - high
     - A new scatter job is chosen only when the current one ends, except that a deadline job displaces a best-effort one, which restarts later.
     - ``sched_scatter`` (scheduler lock), ``scat_stop`` (the unit restarts a displaced job from row 0) and ``scatter_compete`` at the top level (``make test``)
   * - SR-6
     - Six equal-weight best-effort contexts sharing about 21 whole 32-row warp strips a million cycles got three or four strips each, a 33% spread.
     - medium
     - Deficit round robin also switches best-effort warp contexts at column-block ends, charging the bytes moved so far.
     - ``sr6_warp_drr`` (``make test``)

Finding from the landed design
==============================

These findings came from reading the landed RTL against the specification, from the isolation cases, from the formal proofs and from the unit and top-level cases. The first three change the architecture, and none has been through a review of its own.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LF-1
     - A boosted best-effort context kept its own quotas. At a quota of 0 its segment never reached its preemption point and the deadline segment waited without bound, and a best-effort stream strip at a quota of 1 blocked for about 164,000 cycles, several times the 35,500-cycle interval of a 16-row eye strip at 120 Hz.
     - high
     - While boosted, a context is served with quotas of at least the global limits (32 reads, 16 writes), so the blocking term no longer depends on its registers. The longest term is now the pyramid strip at 27,024 cycles.
     - ``axi_engine`` limits phase (boosted at quota 0 and 1), ``dr1_blocking`` with the deadlines recomputed (``make test``)
   * - LF-2
     - The strip writer shared its eight segment buffers without limit. A best-effort context whose writes were not eligible could fill all of them while the warp kept producing its pixels, and the next eye strip's pixels then waited at the pixel port.
     - high
     - Every context holds at most six buffers, best-effort contexts together at most five, and one best-effort context at most four, so a second best-effort context always finds a buffer. The pixel port stays in order, so the beats behind a throttled context's fifth segment still wait, and three or more best-effort contexts share the one buffer kept back.
     - ``out_strip`` (a throttled context ahead of a deadline strip, and two best-effort contexts with one throttled), ``isolation_suspend`` and ``strip_writer_share`` (``make test``)
   * - LF-3
     - A deadline scatter job that displaced a best-effort one waited about 50,000 cycles at token rate 1/256 byte, because the displaced context's read and queued writes stayed ahead of it on the scatter's ports without a boost after the release.
     - high
     - Every unit reports its per-context leftovers, and the scheduler keeps the boost of a released best-effort context while it has leftovers on a unit that a deadline candidate waits for. The scatter keeps its pending bit high between the bursts of a job's reads, so the boost no longer drops between two reads. Ring entries carry a job tag, so a new job no longer scrubs the rows that a displaced job left.
     - ``sched_drain_scatter``, ``scat_displace_starved``, ``scatter_bucket_wait`` and ``blocking_scatter`` (``make test``)
   * - LF-4
     - With all eight contexts deadline class, stopping the leading candidates one after another delays the warp unit's next start to 26 cycles after the release, past the 24 cycles that the specification states.
     - medium
     - The comparison tree was replaced by a registered pairwise deadline order. The choice itself is made in the choice cycle with that cycle's stops, so a stop never delays a start.
     - ``formal-sched_warp_stop`` (``make formal``) and the scheduler unit tests
   * - LF-5
     - A stop in the last sweep of a flow row left the beats of an open burst in the write queue, and they went out as the first beats of the next burst, which could belong to another context. The other context's field then held words of the stopped one.
     - high
     - A stopped row's open burst is closed with one empty beat (no strobes), so no beat outlives its burst.
     - ``flow_stop_sweep`` (flow unit, ``make test``), which fails on the earlier RTL
   * - LF-6
     - The flow unit retired its segment records in start order across contexts. Completions of other contexts queued behind a context whose writes were held, and after seven rows the unit took no more starts.
     - high
     - Records retire oldest-ready first, in order within each context, so contexts can pass each other.
     - ``flow_leave_blocked`` (flow unit, ``make test``)
   * - LF-7
     - The best-effort quantum is counted in bytes, so a context held back by its bucket or by the best-effort cap kept the flow unit or a warp strip for as long as its quantum took to move. In ``flow_leave_bucket0`` another best-effort flow context's first read came 15,088 cycles after its doorbell, against 8,700.
     - medium
     - A best-effort turn also ends after ``WEIGHT`` x 4,096 cycles while another best-effort candidate waits, at the holder's next boundary, and the refill round searches the holder last. The first read now comes after 4,825 cycles.
     - ``flow_leave_bucket0``, ``strip_writer_share`` (``make test``), ``sched_turn`` (scheduler unit)
   * - LF-8
     - A commit was loaded only at a segment start of its context, so a context whose running segment could not finish (a bucket committed to rate 0 in mid-row) never loaded the commit that would have given it tokens again, and only an abort freed it.
     - medium
     - A pending commit is also loaded 1,024 cycles after ``COMMIT`` when no segment start has taken it.
     - ``commit_stalled_flow`` (``make test``), which fails on the earlier RTL, and the register block's unit test

Review of the context switch changes
====================================

The context switches of the flow unit, the scope of the boost and the best-effort quantum were changed after the first release with every unit. Before the flow unit was rebuilt, the new rules were worked through concrete sequences against the requirements and the scheduling, flow, memory and command chapters alone, without the RTL or the design notes, and apart from the change itself. The draft rules were: best-effort work keeps a unit for consecutive segments while its deficit lasts, a switch waits only for the read-after-write rule and not for the leaving context's write responses, the J cache keeps the context in its tags, and a stop drops a context's held position and saved flag. The review found four faults. All four are fixed, CS-3 with the gap that its row states.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CS-1
     - A flow quantum sized from the switch cost alone (about 590 KB, a 63,000-cycle turn) gives six equal-weight best-effort flow contexts two or three turns each in 1,000,000 cycles, a ratio of about 0.67, and a context at one byte a cycle holds the unit for about 590,000 cycles a turn.
     - high
     - The switch was made cheaper first: it no longer waits for write responses, against 934 cycles before. The flow unit then got its own quantum register, ``FLOW_QUANTUM``. At 32 KiB six small best-effort flow jobs still spread by 17% over 1,000,000 cycles, so it resets to 8 KiB, one level-0 row of a full eye a turn. With a full-width row of another context between the resumed rows the switch costs 436 cycles at the unit, 7.8% of a 5,573-cycle row (``flow_switch_cost``), and 741 cycles at the top level, 13.9% of a 5,314-cycle row (``flow_switch_cost_top``), because the resumed context reloads its I rows and its J lines. The top-level figure holds for that case's frames (flow design notes, Switch cost). The target of under 5% is missed, and both cases are listed as known issues.
     - ``iso_flow_long`` and ``iso_flow_bucket_long`` (``make long``), ``flow_switch_cost``, ``flow_switch_cost_top`` and ``flow_interleave`` (``make test``)
   * - CS-2
     - A restore could overtake the save write of the same context while that write still waited in the flow unit's queue, because a write only counts as outstanding in the AXI engine from its grant. A context aborted while its start was held made the unit switch back at once, and the restore read the previous position.
     - high
     - A write counts as pending from the cycle the flow unit queues it until its completion, per context. The restore and the coarse field read of the first row of a level wait only for their own context's pending writes.
     - ``flow_stop_incoming``, ``flow_restore_in_flight`` and ``flow_abort_switch`` (unit), ``flow_raw_switch`` and ``flow_raw_small`` at the top level with the memory model's read-order check (``make test``)
   * - CS-3
     - The leaving context's writes that cannot be granted (write quota 0 committed in mid-row) sit at the head of the flow unit's shared write queue, so the next context's field writes wait behind them and all best-effort flow work stops until the quota comes back.
     - medium
     - The flow unit keeps two write lanes of one context each, and a lane's bursts are offered only while its context may write, so held writes block only their own lane. A context whose lane has waited 512 cycles is left out of the flow unit's best-effort choice until the lane drains, because its next level's first row would otherwise wait on the unit for those writes. A quota that drops less than 512 cycles before the end of a level still lets that first row hold the unit, and no case makes that timing.
     - ``flow_leave_quota0`` (context 2's first flow read after 1,049 cycles) and ``flow_leave_bucket0`` (``make test``), ``flow_leave_blocked`` and ``flow_lanes_held`` (flow unit), ``sched_held`` (scheduler unit)
   * - CS-4
     - The flow unit's draining bit counted every AXI transaction of the context, so a best-effort context that ran one flow job and then flooded the warp unit stayed boosted, outside its bucket and at the global limits, for as long as it kept other units busy.
     - high
     - The boost is kept per unit and context. The AXI engine lifts the quota and bucket only for the streams of the boosted unit and reports pending transactions per unit, and each unit's draining bits use only its own.
     - ``boost_scope`` and ``boost_scope_drain`` at the top level, the AXI engine and scheduler unit tests, ``make formal`` (limits proof per unit)

Review of the shared deficit and give-up
========================================

The per-unit deficits were replaced by one byte deficit a best-effort context, shared by all four units, and a stalled best-effort segment can now be given up and redone. Before any RTL was written for it, the new rules were worked through concrete sequences against the requirements and the scheduling, flow and memory chapters alone, without the RTL, and apart from the change itself. The sequences were the shape of ``iso_chain_long`` (both eyes, four fenced pyramid, flow, scatter and warp chains, one warp flooder under a fast bucket and one faulting context), a context returning after 500,000 idle cycles, weight and quantum changes, charges from several units in one cycle, abort and reset at either bound, and give-ups meeting saves, coarse field reads, deadline arrivals, stops, boundaries, the strip writer's buffer limits and the flow unit's write lanes.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SD-1
     - ``iso_chain_long``: chain context A reaches the warp unit with 64 KiB of credit, spends it in about 3,300 cycles at 20 bytes a clock, and then neither A nor the flooder F (at ``D_MIN``) has credit. Chain context B waits for the flow unit behind another chain's 5,600-cycle rows with credit, so no refill round is due, and step 3 hands the warp unit to A and F in turn, 4,096 contested cycles each, whatever their deficits. F takes half of every contested stretch and all of every uncontested one, and the ``D_MIN`` clamp forgives every byte past 64 KiB of it. F ends near twice a chain context's bytes, far outside 10%.
     - high
     - A refill round is due when a unit's best-effort choice finds no candidate of that unit with credit, and step 3 is removed. Rounds repeat until a candidate of the unit has credit, so the unit still never idles, and the candidate least in debt wins. The target is stated for contexts that keep candidates waiting. ``iso_chain_long`` keeps its shape, one frame of chained jobs queued per context, so its chain contexts leave units without candidates while they wait on their own fences.
     - ``iso_chain_long`` (``make long``), still missing the 10% target and listed as a known issue, and the scheduler unit test ``sched_drr_shared`` (``make test``), which missed at 12.7% until the choice of GU-8 and passes with it
   * - SD-2
     - ``DRR_QUANTUM`` written as 0 makes every ``Q[c]``, ``D_MIN`` and ``D_MAX`` zero. At the next round every deficit is brought to 0, no context ever has credit, rounds are due every 4 cycles and add nothing, and step 4 never ends, so no best-effort segment starts again on any unit.
     - high
     - A ``DRR_QUANTUM`` below 256 acts as 256, in the register table and in the engine's credit alike.
     - ``sched_quantum_zero`` (scheduler unit) and the AXI engine's ``give_up`` test with a ``DRR_QUANTUM`` of 0
   * - SD-3
     - A lone candidate at ``D_MIN = -16·Q`` needs 17 rounds before it has credit, so its choice waits 2 + 16·4 = 66 cycles, against the "at most 4 cycles later" stated under "Refill rounds" in the scheduling chapter.
     - low
     - The chapter states that a best-effort choice waits for at most 17 rounds, 66 cycles, and the progress proof uses that bound.
     - the scheduler unit testbench's start limits, which allow the 66 cycles of rounds. A bounded proof of the wait (``sched_refill``) was tried and was undecided after about 10 minutes, so it is not in ``make formal``
   * - SD-4
     - A charge of 512 and a round of 4,096 in one cycle at ``D = D_MAX`` give ``D_MAX`` if the sum is clamped and ``D_MAX - 512`` if the round is clamped first. A weight lowered from 8 to 1 leaves ``D = -300 KiB`` until the next round, and a charge then "passes" the new ``D_MIN`` of -64 KiB, which would raise ``D``. The model and the RTL can take either reading.
     - low
     - ``Q``, ``D_MIN`` and ``D_MAX`` are latched at each round, and every cycle ``D = clamp(D + r·Q - charge, D_MIN, D_MAX)`` with ``r`` 1 in a round and 0 otherwise, one clamp of the sum.
     - ``sched_drr_bounds`` (scheduler unit, whose model compares every deficit each cycle)
   * - SD-5
     - The flow unit's minimum turn counts ``i_ctx_bytes``, which holds all of the context's traffic. A chain context with a warp job running at 20 bytes a clock passes 8 KiB in about 400 cycles, so at the coarser levels, where a turn should span several rows, every row of about 1,600 cycles pays a switch, well over the 5% allowed.
     - medium
     - The minimum turn counts only the bytes of the flow unit's streams (read streams 5 to 7, write stream 4), which the engine reports per context as ``o_flow_bytes``.
     - ``flow_turn_other_unit`` (top level, ``make test``)
   * - SD-6
     - A best-effort warp strip whose write quota is committed to 0 fills its four strip writer buffers, its fifth segment waits at the pixel port, and the pipeline stops behind it. The strip writer presents its writes only while they are eligible, and no fill is waiting, so ``i_unit_waiting`` stays low, the count never runs and the warp unit is never given up. The same holds for a flow row waiting for its own lane, and for a restore or coarse field read that waits for the context's held writes within the 512 cycles before ``o_ctx_held`` rises.
     - high
     - ``i_unit_waiting[u][c]`` is also high while unit ``u`` holds a write of ``c`` that it does not present because the context's flag is low, and while a flow read of ``c`` waits for ``c``'s own writes. The flow unit releases a best-effort restore or coarse field read at once if ``o_ctx_held`` rises at any time while it waits, not only at the row start.
     - ``warp_giveup_wquota0`` and ``flow_giveup_restore_held`` (top level, ``make test``)
   * - SD-7
     - A flow row given up between two beats of an output burst leaves the burst open in its lane. A burst is requested only once all its beats are queued, so the lane never drains, ``o_ctx_held`` never falls, the context never runs flow again, and two such contexts take both lanes and stop the flow unit.
     - high
     - On ``give_up`` the unit closes an open burst of the row with one beat of strobe 0, as on a stop, and it is issued normally. The redo writes the same words again.
     - ``flow_giveup_open_burst`` (flow unit)
   * - SD-8
     - A context at a ``BUCKET_RATE`` of 0x30 (0.19 bytes a clock) and a ``BUCKET_DEPTH`` of 4 KiB needs 1,365 cycles of tokens per burst, so its count reaches 1,024 between bursts, and it is given up at every turn end. A turn moves about 4.8 KB, and the first level-0 row after a switch needs 23.3 KB, so with other flow work waiting the row is redone forever. A given-up scatter job loses the whole job each time.
     - high
     - A redo of a given-up segment is given up only while its context is blocked by a zero bucket rate with ``T`` below 0, a read or write quota of 0, or writes held for 512 cycles. A slow context's redo keeps the unit to its boundary, and the chapter states that wait.
     - ``flow_giveup_slow`` (top level, ``make test``)
   * - SD-9
     - The scatter lock makes the locked job the only candidate and scatter turns are not timed, so a scatter turn never ends and a scatter job at bucket rate 0 is never given up. If it were, the lock would hand the unit straight back to it.
     - medium
     - For the scatter, the turn has ended when another best-effort context offers a scatter job, lock or not, and a given-up job releases the lock like a displaced one and is left out of the next choice while another candidate waits.
     - ``sched_scatter_giveup`` (scheduler unit) and ``scatter_giveup_bucket0`` (top level)
   * - SD-10
     - A pyramid strip releases ``SEG_DONE`` in the cycle ``o_give_up`` rises, and its read ahead for the next strip is at the port head. The engine still sees ``i_give_up`` and discards it, and the next strip of a healthy context then ends as soon as it starts, in error.
     - medium
     - The pyramid makes no read ahead once the turn of its context has ended, and a read completed ``CPL_DISCARD`` while the context is not stopped is made again by the strip that needs it, never counted as an error.
     - ``pyr_give_up`` (pyramid unit), which gives strips up with reads ahead outstanding and at their boundary
   * - SD-11
     - Two best-effort contexts at bucket rate 0 are given up on the warp unit while their closed segments wait in the strip writer, one with four and one with one. Best-effort contexts then hold all five of their buffers, the next best-effort context's first beat waits at the pixel port, nothing of it waits in the engine, and best-effort warp work stops until software frees one of them.
     - medium
     - On ``give_up`` the strip writer drops the given-up strip's closed segments whose bursts have not been requested, and the restart point is the first of them, so a given-up context holds only buffers whose bursts are granted.
     - ``out_strip_give_up`` (strip writer) and ``warp_giveup_two`` (top level)

Findings while the shared deficit and the give-up were built
============================================================

These faults were found by the unit and top-level tests of the change, by a unit's own synthesis and by the layout, after the review above. Each was fixed in the specification and the RTL, with these exceptions: GU-10 was a check that said more than the specification, and the check was corrected, and GU-11 was a testbench fault.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - GU-1
     - A best-effort warp strip is given up while the context's previous strip, released ``SEG_DONE``, still drains through the in-order pipeline. The engine discards every read of the context on the warp unit's ports, that strip's vector reads among them, and its pixels are filtered from zero vectors and written as good (21 wrong pixels).
     - high
     - The warp unit raises ``o_discard_ready`` only once no beat, tile request or vector read of an earlier strip of the context is left in its pipeline, and the engine sees the give-up only while it is high.
     - ``warp_give_up_drain`` (warp unit)
   * - GU-2
     - Two best-effort contexts stalled in mid-strip by buckets of rate and depth 0 stop a third context's warp job for good. A burst of one of them, accepted just before its bucket dropped, waits at the head of the strip writer's output port and holds every other context's writes. The other's suspended strip still has beats in the pipeline, which wait at the writer's input in front of the given-up beats. The round robin then keeps choosing the two blocked contexts, which never spend their credit.
     - high
     - The output port is discarded for a give-up behind the strip writer's own gate for earlier strips, and a discarded burst is redone. The tail of a suspended best-effort strip whose beat has waited ``GIVE_UP_CYCLES`` at the writer's input is dropped and redone. A given-up warp context sits out the next choice while another candidate waits.
     - ``warp_giveup_two``, ``warp_giveup_bucket0`` and ``warp_giveup_wquota0`` (top level)
   * - GU-3
     - With a turn that ends by credit only while another candidate has credit, a holder whose rivals had also spent theirs kept the warp unit to the end of its 32-row strip, 64 KiB of output, and six equal-weight warp contexts spread by 10.5%.
     - medium
     - A turn ends once its holder has no credit while another candidate waits, and the choice after it asks for rounds.
     - ``sr6_warp_drr`` (4.3%, ``make test``)
   * - GU-4
     - A flow context's save at a switch waits for a lane that two other contexts' held writes occupy, so the unit waits until one of them may write again.
     - medium
     - The give-up also applies while the save waits for a lane.
     - ``flow_giveup_random`` (flow unit, seeds 1 to 30)
   * - GU-5
     - A scatter job whose row ends in the cycle its give-up rises, or a job behind an earlier job of the same context with writes still queued, has a request discarded although the job goes on, and that row completes in error.
     - medium
     - The scatter presented such a read again after the give-up, and sent such a write's beats with strobe 0 and then requested it again. This covered only requests taken while the level was high, and GU-8 replaced it.
     - ``scat_give_up`` (scatter unit)
   * - GU-6
     - An idle context aborted by a write in cycle A reads ``STOPPED`` in ``STATUS`` from A + 6 but ``EVENT.STOPPED`` only from A + 7, where the command chapter sets both in one cycle.
     - low
     - The command processor sends the ``STOPPED`` event with the state change, so the register block sets it in the same cycle.
     - ``stop_cycle`` and ``meet_abort`` (top level)
   * - GU-7
     - The command processor laid out as a block of its own missed setup at the slow corner by 88 ps on the path from the engine's eligibility flags through the fetch and fence arbiters to its request ports, a path from a block input straight to an output.
     - medium
     - The command processor registers the eligibility flags before its arbiters, so it sees the engine's state one cycle later, as the memory chapter now states.
     - ``cmd_unit`` (flags that drop for single cycles), ``dr11_eligibility`` and ``make pnr``
   * - GU-8
     - A scatter row ends in the cycle in which ``give_up`` rises, so its release stands and the job goes on, while the final-row burst of the row before it waits unissued in the AXI engine's port buffer. The engine discards it at the buffer head while the level is high, and the fix of GU-5 repeats only requests taken while the level is high, so row 17 completes ``SEG_ERROR`` and 40 of its words are never written. Reads of the next row and writes of an earlier job of the context are lost the same way. Found by reading the RTL (GR-2 below).
     - high
     - The engine sees the scatter's give-up of a context only while the scatter's ``o_discard_ready`` is high, which it is once the job has been dropped for the give-up and no record of the context other than the given-up job's is open. A give-up that meets a row end never opens it. Everything discarded then belongs to the given-up job and is rewritten by its restart, so the repeat of GU-5 is taken out.
     - ``scat_give_up_queued`` and ``scat_give_up`` (scatter unit, engine modelled by the testbench), ``scatter_giveup_bucket0`` (top level, gate opening only)
   * - GU-9
     - In the random soak (``soak_mix_s10``) best-effort context 6 has quotas of 0 committed in the cycles in which its descriptor read is presented. The read reaches the head of read stream 0 and waits there until the context may issue again, so no descriptor of any context is read for 36,000 cycles, both eyes' frame-1 descriptors come 25,000 cycles after their doorbell, and all 7 pyramid strips of each eye are late. A fence write on write stream 0 can be held the same way.
     - high
     - The engine bounces a head of the command processor's ports whose own context's quota, cap or bucket holds it once it has waited 16 cycles and another request waits behind it. It completes with ``CPL_DISCARD`` without being issued, and the command processor requests the same descriptor read or fence write again once the context is eligible.
     - ``axi_engine`` (bounce phase), ``fetch_quota_bounce`` and ``soak_mix_s10`` (top level)
   * - GU-10
     - A stop lands 3 cycles after a pyramid start that takes up the reads made ahead for it, in the first cycle in which the planner goes on with that strip. The planner makes a burst in the cycle in which the control sees the stop, so the request rises in the first cycle of the drain, and the check ``a_no_request_when_idle``, which let a new request rise only while a strip runs, fired at cycle 21,735 of ``soak_pyr_abort_quota`` in both simulators. The drain waited for that request, the release came with no request presented, and the pyramid matched the model.
     - low
     - None in the RTL. The interface asks only that a strip is released with no read request presented, and the AXI engine completes a stopped context's new requests without issuing them, so the check said more than the specification. It now states that no read request is presented outside a running strip and its drain, and a second check lets a new request rise only in the cycle after a strip ran. The pyramid's design notes say when the planner stops.
     - ``pyr_stop_after_join`` (pyramid unit, fired the old check at a delay of 2 cycles) and ``soak_pyr_abort_quota`` (top level, which passes but no longer meets this timing, because since strips are released after their write responses all of its 40 stops fall more than 1,000 cycles into the first strip)
   * - GU-11
     - ``grad_random`` gave wrong ``bx`` and ``by`` sums on 14 of the seeds 1 to 40 in Verilator and on 11 of them in the team's simulator (seed 14 in both, seed 11 in Verilator), from the first rows of its jumps phase on, while ``Gxx``, ``Gxy`` and ``Gyy`` matched. The phase alternates rows of two levels of contexts 1 and 2 and set ``invalidate`` only on its first two rows, so when both fell on one level, the other level's first row came without it. J lines that an earlier level of the same context had left at the same pair and tile row then hit, because the J tags hold no base. The flow unit sets ``invalidate`` on the first row of every level, so the testbench broke the unit's contract and the RTL was right.
     - low
     - The testbench sets ``invalidate`` on the first row that it runs of each level. The front now asserts (``a_new_surface_invalidates``) that a row command whose context opens a J base or pitch other than the one it last opened carries ``invalidate``, and on the old testbench it fired before the first wrong sum (seed 11, Verilator).
     - ``grad_random_s11`` and ``grad_random_s14`` (gradient unit, fixed seeds), ``grad_random`` seeds 1 to 40 in both simulators
   * - GU-12
     - Rounds asked for by other units leave a context that runs on one unit alone at ``D_MAX``, and the round robin of step 2 gives it one turn in the rotation like the others, so the rounds above ``D_MAX`` are lost. In ``sched_drr_shared`` the warp-only context moved 0.180 of the bytes against 0.200 for the four contexts that also run on the pyramid or flow unit.
     - medium
     - Step 2 passes the turn to the candidate with credit whose room below ``D_MAX``, shifted down by the largest power of two in its weight, is least, ties in round-robin order, from a registered order of every pair that the four units share. Ordering by the byte deficit itself let higher weights take every turn while rounds held all deficits near their bounds, and the room in bytes favoured lower weights.
     - ``sched_drr_shared`` (seeds 1 to 3 in both simulators), ``sched_drr_ahead`` and ``sched_drr`` (scheduler unit), ``sr6_warp_drr`` and the fairness cases of ``make long``
   * - GU-13
     - A best-effort warp strip is suspended when its turn ends by credit, and its context is blocked (a bucket committed to rate 0) while beats of the strip's earlier row segments are still in the in-order warp pipeline. Their reads wait for tokens that never come, no give-up acts on them because the context no longer runs, and every later strip waits behind them. ``warp_giveup_two`` reaches this with the choice of GU-12 and hangs, where round robin happened to leave the context running when its bucket dropped, so that it was given up.
     - high
     - Fixed later as GU-16 for a strip that has left the unit while another context runs. Leaving a blocked context that still drains on the warp unit out of the choice does not help, because the stuck beats block the pipeline whoever runs. The case that GU-16 left, a strip resumed by its own context before the reads of its earlier run had drained, is fixed in the warp unit. Its discard gate leaves out every slot of the given-up strip, not only the slot of the run that was given up, so the earlier run's reads are discarded with the strip and its row segments redone. The strip writer already dropped that run's beats, because it matches beats by context and strip index.
     - ``warp_give_up_resume`` (warp unit, mutant M53, which failed before the fix with the release 20,133 cycles after the resume in the simulator, behind the earlier run's reads), ``warp_giveup_two`` (top level, passes in both simulators with a longest warp give-up of 591 cycles)
   * - GU-14
     - A best-effort context that its bucket holds back moves few bytes in a turn but is never given up, so it keeps the least room below ``D_MAX`` and wins nearly every choice of step 2 on its unit, holding each turn for ``WEIGHT · 4,096`` cycles. In ``iso_weights_long`` the six best-effort contexts moved 3.68 MB in the window against 9.64 MB with round robin, and the warp flooder 0.78 MB against 3.81 MB.
     - high
     - A holder whose turn ends by time owes a turn to every other context, and step 2 leaves it out while a context that it owes has credit, so between two of its turns every other candidate with credit takes one. Charging a timed turn the shortfall of its bytes up to a quantum was not taken, because a context with credit up to ``D_MAX`` moves many quanta in a turn and the slow context would still win several turns for each of theirs. In ``iso_weights_long`` (``make long``, Verilator) the six contexts then moved 8.64 MB and the flooder 3.05 MB, and the case still misses its share target (see the known issues).
     - ``sched_drr_slow`` (scheduler unit), ``iso_weights_long`` and the other fairness cases of ``make long``
   * - GU-15
     - A best-effort context at a write quota of 0 holds four closed segments of its first warp strip in the strip writer, the rest of that strip waits at the pixel port, and its second strip is given up. When the quota returns, the writer still takes no pick of the context while the give-up lasts, so the first strip's beats never leave the pipeline, the warp never releases the given-up strip and ``o_give_up`` stays high. The warp unit then serves no other context, and in the soak both eyes missed a frame's warp.
     - high
     - While the context may write, the strip writer requests its earlier strips' listed segments during the give-up and keeps ``o_discard_ready`` low until none is listed. It holds the context's picks only while that bit is high and in the give-up's first cycle.
     - ``out_strip_give_up`` (strip writer), ``soak_warp_giveup_release`` and the ``soak_mix`` seeds (top level)
   * - GU-16
     - The warp pipeline and the strip writer's pixel port are in order, so a best-effort strip released ``SEG_DONE`` or ``SEG_SUSPENDED`` can still have reads, beats or row segments in the warp path. If its context is then blocked (a bucket at rate 0, a quota of 0), they never drain. No give-up acts on them, because their context no longer runs, and only a waiting deadline candidate boosted the context. Best-effort work and the drain of aborted contexts behind them waited for as long as the context stayed blocked. In ``soak_mix_s1``, ``soak_mix_s5``, ``soak_mix_s11`` and ``soak_mix_s16`` an aborted context stayed ``STOPPING`` behind the finished strip of another context whose quotas or bucket held its writes, and ``warp_giveup_two`` hung behind the reads of a suspended strip (GU-13).
     - high
     - A best-effort context with work draining on a unit is also boosted while it is blocked and a segment of another context runs there, and keeps the boost until its draining bit falls or it starts again on the unit. Its leftovers drain at the global limits, which is at most what it left in the unit (132 bursts on the warp unit). A deadline context's leftovers are not boosted, because its segments hold the unit just as long when it is blocked and a boost would let it pass its own quota and bucket. The four soak seeds and ``soak_mix_s35``, which showed the same symptom, now pass in both simulators. ``warp_giveup_two`` still hung, because the context resumed its strip before another context ran and its give-up then waited on the warp unit's discard gate for beats of the strip's earlier run (fixed as GU-13).
     - ``sched_drain_other`` (scheduler unit, mutant M52), ``be_cap_shared`` (top level, failed with the first form of the fix, which boosted every context that left work behind and so let best-effort leftovers pass the best-effort cap at every change of turn), ``soak_mix_s1``, ``soak_mix_s5``, ``soak_mix_s11``, ``soak_mix_s16`` and ``soak_mix_s35``, ``warp_giveup_two`` (top level, passes since the fix of GU-13). ``soak_mix_s6``, which passed before the fix, failed after it in ``make long``. ``soak_mix_s26`` failed after it only on the quota checker, whose bucket bound was wrong (see the test plan), and passes with the checker fixed
   * - GU-17
     - The boost of GU-16 needs a segment of another context running on the unit. A best-effort strip aborted in mid-run can be the last work on the warp unit, with its beats behind the finished strip of a context whose reads wait for tokens of a bucket at rate 0. Nothing starts on the unit after the stop, so the leftovers are never boosted, and the aborted context stays ``STOPPING`` for as long as the other context stays blocked. In ``soak_mix_s6`` context 5 still read ``STOPPING`` 19,455 cycles after its stop, behind context 7, and ``soak_mix_s27`` (context 4 behind context 6) failed the same way. In ``soak_mix_s29`` context 7's warp job stayed open behind context 4's held writes, with no draining bit of its own.
     - high
     - A blocked best-effort context with work draining on a unit is also boosted while another context is stopped and still holds that unit, that is, while its draining bit is high, a job of it is open there or a start of it is offered. The boost is bounded by the leftovers as before. The change moved the timing of ``soak_mix_s1``, which then failed on the quota checker after a commit that lowered a bucket. The checker held bytes moved under the old bucket to the new depth, and passes with the checker fixed (see the test plan). Traced with a probe of the scheduler's unit state, the draining and busy bits and the AXI engine's idle flags, kept out of the repository.
     - ``sched_drain_stop`` (scheduler unit, failed before the fix, mutant M54), ``soak_mix_s6``, ``soak_mix_s27`` and ``soak_mix_s29`` (``make long``)
   * - GU-18
     - The warp unit's discard gate holds a give-up until the earlier strips of the same context have left the warp path, because their reads must not be lost. When the context is blocked, those reads wait for its tokens, and no boost of GU-16 or GU-17 acts on them, because the given-up context itself still runs on the unit. The give-up, and every best-effort candidate of the warp unit behind it, waited until software unblocked the context. In ``soak_mix_s1`` on the RTL before GU-17, context 7 had strip 1 of a job given up about 50 cycles after its start while 512 beats of its strip 0, released ``SEG_DONE``, waited for tokens of a bucket at rate 0, and the longest warp give-up lasted 52,140 cycles (33,603 in ``soak_mix_s3``, 53,121 and 29,760 with GU-17, not traced). The scheduling chapter allowed the wait.
     - medium
     - A blocked best-effort context with work draining on a unit is also boosted while the unit gives up its own segment. The term is taken from the give-up register, the running context and the blocked bit, and the boost is held until the draining bit falls or the context starts again, as for the other terms. The earlier strip's reads then drain at the global limits, bounded by what the context left in the unit (132 bursts on the warp unit), and the discard gate opens. The scheduling chapter states the bound in place of the sentence that allowed the wait. Deadline contexts stay out, as in GU-16.
     - ``sched_drain_give_up`` (scheduler unit, failed before the fix, mutant M55), ``soak_mix_s1`` and ``soak_mix_s3`` (``make test``, longest warp give-up 907 and 1,119 cycles in both simulators), ``soak_mix_s4`` to ``s12`` (``make long`` in Verilator, longest warp give-up 621 to 872 cycles)
   * - GU-19
     - In ASW_MV a best-effort stream strip runs on the warp unit and its context's bucket is committed to rate 0 in mid-strip, while another best-effort warp job waits. The stream strip stalls, but it is never suspended or given up, because the reorder buffer holds part of it, and no boost acts on it while only best-effort work waits. Every best-effort candidate of the warp unit then waited for as long as software left the context blocked. Found by reasoning, and the known issues listed the wait.
     - medium
     - A best-effort stream strip whose stall count has reached ``GIVE_UP_CYCLES`` while its turn has ended and its context is blocked is boosted, and the boost is held until its release. The strip then finishes at the global limits, so the candidates behind it wait at most for the rest of the strip, which the blocking term's stream-strip row bounds. A stream strip that is only slow is not boosted. The scheduling chapter states the term and the bound.
     - ``sched_stream_stuck`` (scheduler unit, failed on the RTL before the fix in the team's simulator, mutant M56), ``boost_stream_stuck`` (``make test``, first texel read of the waiting job 1,155 cycles after its doorbell against a limit of 24,084 in both simulators, no read within 48,168 cycles on the RTL before the fix in the team's simulator)
   * - GU-20
     - The specification gave no bound from ``ABORT`` to ``STOPPED``. The cases ``abort_giveup_*`` borrowed the unit's row of the blocking term (with an eye strip added on the warp unit), and the random soak polled for 4,000 cycles at the reset, 8,000 to 16,000 cycles after the stop, so a context held ``STOPPING`` for 20,000 cycles behind another context's leftovers (as in GU-17) met no stated figure, and no check watched the stops of the other cases or the stops after a fault.
     - medium
     - The scheduling chapter states the bound of each unit, ``T(u) = 4 + B(u) + A(u) + L + 8 · (R + W)``, from the blocking term, the work of other contexts ahead in the warp path and the drain of the context's transactions at its quotas (5,436 cycles on the warp unit and 27,612 on the pyramid at 200 cycles of latency), and the cases it does not cover: a slow best-effort context's leftovers ahead on the warp unit, a deadline context with a quota below 16, and a stopped stream strip. The abort cases and the soak's poll take it, and a stop checker holds every stop and fault of every top-level case to it.
     - ``abort_giveup_*`` and ``soak_mix_s1`` to ``s3`` (``make test``, both simulators), and the stop checker in every top-level case. The uncovered cases were found by reasoning, and no case drives them.
   * - GU-21
     - The boosts of GU-16 to GU-19 let a blocked best-effort context pass its bucket and quotas, and the bytes were bounded only in bursts, as an estimate, which nothing measured. In ``soak_mix_s1`` one warp boost of context 2, which rises with its strip running while a deadline candidate waits, moves 41,728 bytes past its bucket or quota against the warp row's 132 bursts (33,792 bytes), 9,728 of the first 34,048 of them in 38 write bursts. In ``dr1_stream_quota1`` the boost of a 2160-wide 16-row stream strip at quota 1 moves 199,936 bytes (781 read bursts) against the stream-strip row's 780 (199,680 bytes).
     - medium
     - The scheduling chapter gives the bytes of each unit for a boost of leftovers and of a running segment. The quota checker measures, from each rise of a boost, the bytes of boosted bursts that pass an empty bucket or a full quota and fails past the bound, and the boost cases drive the leftovers on the warp and flow units and a stream strip. The excess in ``soak_mix_s1`` and ``dr1_stream_quota1`` is not fixed and is listed in the known issues. The 38 write bursts match the row segments that the warp row's ``N`` counts only by their fills, so that ``N`` leaves out their writes. The worst case has not been derived from the warp path, and the chapter's bound and the checker's figure are unchanged.
     - ``boost_excess_warp``, ``boost_excess_flow``, ``boost_excess_flow_wquota0``, ``boost_excess_stream`` (``make test``), the quota checker in every top-level case, and ``soak_mix_s1`` and ``dr1_stream_quota1`` (fail in both simulators, known issues; ``soak_mix_s3`` passes since the fix of GU-22)
   * - GU-22
     - A best-effort context warps a 64-pixel-wide frame in 8-row strips and its bucket drops to rate 0. Its next strip is offered to the warp unit and not taken while the fills of its previous strip wait for its tokens, so no segment runs, no give-up rises and no boost acts, because the boosts of GU-16 and GU-18 need another context's segment or the context's own running segment. A second best-effort context waits for as long as software leaves the first blocked (no read within 150,000 cycles). A deadline candidate would boost the leftovers.
     - high
     - A blocked best-effort context with work draining on a unit is also boosted while a start is offered there and not taken, whichever context the start belongs to, its own next strip included. The boost rises 1 cycle after the first such cycle and is held, as for the other terms, until the draining bit falls or the context starts again, so it moves at most what the context left in the unit. The scheduling chapter states the term.
     - ``sched_drain_own_start`` (scheduler unit, failed on the RTL before the fix in the team's simulator), ``boost_excess_warp_narrow`` (``make test``)

Findings from reading the give-up RTL
=====================================

The give-up and redo RTL of the flow, warp, pyramid and scatter units and the scheduler's job and running-segment modules were read against the scheduling chapter after they had landed. Each finding was worked as a concrete case, and the ones marked fixed were shown by a test that failed before the fix.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - GR-1
     - A pyramid strip is released ``SEG_DONE`` once its last tile write has been taken at the port, while its last writes still wait in the AXI engine's port buffer for tokens. A give-up of the context's next strip makes the engine discard them at the buffer head. The released strip completes ``SEG_DONE``, because a discard of a running context is no error, and is never redone, so its tiles are missing (404 wrong pixels in the unit test).
     - high
     - The pyramid releases a strip only once all its writes have been acknowledged, so no write of a released strip is left for a give-up to discard. A give-up during that wait gives the strip up and it is redone. The first pass at 200 cycles of latency fell from 4.98 to 4.59 pixels a clock, above the four that the requirements set.
     - ``pyr_give_up_queued`` (pyramid unit), ``pyr_giveup_queued`` (top level, which passed before the fix too because its timing did not reach the loss)
   * - GR-2
     - The case of GU-8, found here by reading the RTL.
     - high
     - Fixed as GU-8.
     - ``scat_give_up_queued`` (scatter unit)
   * - GR-3
     - A flow switch queues the held context's save beat in the cycle in which the row is given up (or its own context stopped). The held position was dropped only when the switch went on to the load step, so it stayed valid, and the redo's switch wrote the same save beat a second time.
     - low
     - The held position is dropped whenever its save is queued.
     - ``flow_giveup_save_push`` (flow unit, one save write up to the redo, failed with two before the fix)
   * - GR-4
     - A best-effort warp strip is given up, and its redo is suspended at a row segment by a deadline candidate. The scheduler clears the redo mark at every release of the context on the unit, so when the strip is resumed it counts as a first run, and a slow context that is not blocked can be given up a second time, where the scheduling chapter gives up a segment at most once unless its context is blocked. The strip keeps its progress across a give-up, so this costs a turn, not a livelock. Found by reading.
     - low
     - The mark now stays across a release ``SEG_SUSPENDED`` that is not a give-up, and ends at any other release (on the scatter at the end of the job, as before). The scheduling chapter says that a redo suspended for a deadline segment is still the redo when it resumes.
     - the scheduler unit test ``sched_giveup`` (a warp redo suspended for a deadline strip, resumed and stalled beside a waiting best-effort context, is not given up again; it failed before the fix)


Positional timewarp
===================

Positional timewarp adds the depth unit and the scatter's parallax. Before any RTL was written for it, the plan's section on it and the lines it touches were reviewed against the requirements by a reviewer who had no part in it, working ordinary operation, limits and errors, and the budgets. Each finding was worked as a concrete case and the plan and the specification were changed. The last column names the tests that cover each finding. Whether each of them has run, and what it gave, is kept in the test plan.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PT-1
     - A wall at Z = 1,000 mm with tz = -40 mm expands the field by 1.0417, so one destination row in 25 gets no splat (rows 22, 47 and on to 247). Each such row is one empty run of 270 blocks, past the row fill's reach of four, and the warp pulls a band 36 to 56 pixels wrong. A zooming motion field does the same.
     - high
     - Rows are written one source row later, from a ring of 35 block rows, and an entry that the row fill left empty takes the farther (without depth, the slower) of its upper and lower neighbours as they stood after their own row fill. Expansions up to 1.25 leave single empty rows, which this closes. The rule applies to every scatter job.
     - ``scatter_wall_forward`` and ``scatter_expand_125`` (top level, both variants, against the model, with no flagged hole left)
   * - PT-2
     - f = 1,200 pixels, tx = 50 mm and Z = 250 mm give 240 pixels of parallax, and with tz = -50 mm at the frame edge 569, against a vector range of 128 pixels, so the accuracy envelope asked for displacements that the ring cannot hold.
     - high
     - The accuracy bound is stated per block, from a float64 evaluation with the block's nearest sample, over the blocks that do not saturate. A displacement is held at the vector range, and saturated blocks are counted in ``PARALLAX_SATURATED``.
     - ``make parallax-accuracy`` over the envelope, and the case ``parallax_corners``, which checks the saturation count at the envelope's corners
   * - PT-3
     - At Z = 250.5 mm, tz = -50 mm, f = 600 and tx = 40 mm, rounding the block depth to 250 or 251 mm moves the block 0.30 pixel, over the bound of 1/4 pixel, and a sky block saturated to 65,535 mm still moved about 0.9 pixel.
     - medium
     - The block depth is a 16-bit unsigned float of millimetres (5-bit exponent, 11-bit mantissa) that orders like its bit pattern, with 0xFFFF for infinity and no parallax. The conversion and the parallax are defined bit for bit in the specification.
     - ``make parallax-accuracy`` near 250 mm, and the case ``parallax_sky_block`` (B = 0 and d = 0, the block does not move)
   * - PT-4
     - As deadline-class work of the eye's context, a D32F depth job at 26 bytes a clock and the warp at 18 need 44 bytes a clock of a 32-byte channel. Served in one rotation each gets about 16, and the warp falls to 2.96 pixels a clock, or 2.0 with the pyramid beside it.
     - medium
     - Inside the deadline class the warp path's ports are served ahead of the other units' ports, and the depth budget is restated at the 13 bytes a clock that the warp leaves, so two D32F eyes take 30% of a 60 Hz frame.
     - ``full_eye_throughput_depth`` (``make throughput``): the full-eye warp with a deadline D32F depth job and another eye's pyramid job beside it holds 3.4 pixels a clock, and the depth job's time is reported
   * - PT-5
     - An integer maximum over D32F samples takes -0.0 (0x8000_0000) as the nearest sample of a reversed block that also holds 0.05, so the block loses its parallax. A signed compare instead lets a NaN beat 1.0.
     - low
     - Before the reduction a sample with its sign bit set is +0.0, a NaN or infinity of either sign is the far value of the job's direction, and a value above 1.0 is 1.0, as the table of the specification gives for both directions.
     - ``depth_d32f_specials`` (depth tiles with every special value, both directions, against the model)


Findings on the long fairness cases and the stop and boost bounds
=================================================================

These findings came from reading the long fairness cases, the testbench and the scheduling chapter against the requirements after release 1.0, without the RTL. Each row names the run that now covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LR-1
     - ``iso_chain_long`` and ``iso_weights_long`` miss their byte checks, and in Verilator the first ``$error`` ends the run, so the release never checked that their jobs complete, that every surface equals the model and that no eye segment is late after the window.
     - high
     - A missed byte figure is a measurement. The testbench counts it into the final line without ``$error``, runs every later check and fails the case at its end.
     - ``iso_chain_long`` (``make long``, Verilator) keeps its 54.1% and passes every later check: no eye segment late, every job complete, 169,169 words equal. ``iso_weights_long`` keeps its 168.3% and passes every later check: no eye segment late, every job complete, 135,890 words equal
   * - LR-2
     - ``iso_chain_long`` measures a warp flooder against chain contexts that leave the units without candidates while they wait on their fences, so no long case put five equal-weight chain contexts that all keep candidates waiting to the isolation target.
     - medium
     - ``iso_chain_flood_long``: both eyes on their chains, one faulting context and five equal-weight chain contexts, each with its chains interleaved in the ring so that each job waits only for the one before it in its own chain.
     - ``iso_chain_flood_long`` (``make long``, Verilator) misses at 20.2% (1,865,024 to 2,336,160 bytes) and passes every later check. It is listed in the known issues with the cause, ring-order decode with one job slot a unit
   * - LR-3
     - ``iso_weights_long`` holds contexts whose work is all on the flow unit to a plain weighted share of every best-effort byte, which that unit cannot give them beside warp work at any weight, so the case could not pass on any scheduler.
     - medium
     - The scheduling chapter states the weighted max-min share (Weighted share across units). ``iso_weights_flow_long`` measures what the flow unit gives the two flow-only contexts alone beside the eyes, and ``iso_weights_long`` also checks every context against its max-min share from those limits (``bytes_maxmin``). The plain weighted share stays checked and listed.
     - ``iso_weights_flow_long`` (``make long``, Verilator, 191,808 and 537,664 bytes) and ``iso_weights_long``, 87.6% off the max-min share by the model's function on the run's bytes (listed in the known issues), the model self-test of the chapter's example, and a short run of the testbench's ``bytes_maxmin`` whose shares equal the model's
   * - LR-4
     - The specification gave no cycle bound from ``ABORT`` to ``STOPPED``. The abort cases took their limits from the unit's row of the blocking term without the transactions in flight or the other context's work ahead in the warp unit's in-order queues, and the random soak only polled 4,000 cycles after a reset placed 8,000 to 16,000 cycles after the abort, so a slow stop was never measured against a stated figure.
     - medium
     - The scheduling chapter states ``T(u) = 4 + B(u) + A(u) + L + 8 · (R + W)`` for each unit (5,436 cycles on the warp unit, 27,612 on the pyramid, 10,412 on the flow unit and 6,912 on the scatter at 200 cycles of latency). A stopped stream strip is left out, because its close waits for a grant of the display controller. The testbench's stop checker fails a ``STATUS`` read of ``STOPPING`` past a context's limit and an AR or AW of a context that first becomes valid more than 1 cycle after the access phase of its ``ABORT``, not counting the cycles in which that channel was stalled.
     - ``abort_giveup_*`` (limit ``T(u)`` plus the poll, first ``STOPPED`` read 496 to 594 cycles after the abort on the warp unit and 8 to 212 on the others, in the simulator), the soak cases (each best-effort context held to the largest ``T(u)`` of its units), and the stop checker in every case
   * - LR-5
     - The bytes that a boost lets a blocked best-effort context move past its bucket were stated only in bursts for the leftovers (at most 132 on the warp unit), were not measured, and no bound covered a stream strip or a boost for a waiting deadline segment.
     - medium
     - The scheduling chapter gives the bound in bytes for each unit and kind of boost, from the ``N`` of the unit's row of the blocking term. The quota checker measures every boost as GU-21 states, by the bytes of boosted bursts that pass an empty bucket or a full quota, and fails past the bound. Three cases drive a blocked context's boost on the widest warp strip, the widest flow row and the largest stream strip.
     - ``boost_excess_warp``, ``boost_excess_flow``, ``boost_excess_stream`` and every case through the quota checker. The largest counts seen with a first count of all boosted bytes, since replaced by the measure of GU-21: 172,800 bytes of a 16-row stream strip (``boost_excess_stream``, bound 199,680), 172,800 on the pyramid (``boost_scope``, 286,720), 26,848 on the flow unit (``boost_scope_drain``, 54,016) and 20,992 on the warp unit (``isolation_suspend``, 33,792), in the simulator. ``boost_excess_warp`` and ``boost_excess_flow`` reached only 768 and 0 bytes, so the warp and flow bounds are not approached by any case
   * - LR-6
     - The boost bound of LR-5 is exceeded on the warp unit in ``soak_mix_s1``, by the boost that GU-21 gives. A 64-pixel row segment of a 64-row strip alone writes 16 KiB and reads at least as much, so the row's ``N`` looks too small for deep strips, and the warp row of the blocking term may be too.
     - medium
     - Not fixed, see GU-21.
     - ``soak_mix_s1`` (``make test``, known issue)
