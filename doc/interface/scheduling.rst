The scheduler (``asw_sched``) decides which context runs next on each of the four units. Work is cut into segments, and a unit runs one segment at a time. Whenever a unit releases a segment, the scheduler chooses the next one for it among the jobs that the command processor offers. Deadline work is chosen earliest deadline first, and best-effort work shares what is left by deficit round robin. A best-effort segment that holds a unit while deadline work waits is told to stop at its next preemption point, and its context is boosted in the AXI engine on that unit's streams until it lets go.

Segments
--------

The command processor states the number of segments of each job in ``job_info_t.num_segments`` (at least one). Segments of a job are started in index order, from 0 to ``num_segments - 1``.

=========  =========================================================  ====================================================
Unit       Segment                                                    Deadline of segment ``k``
=========  =========================================================  ====================================================
warp       one strip of the job's strip rows (8 to 64, a multiple     ``deadline + k · strip_interval``
           of 8), numbered from the top
pyramid    one strip of 8 output rows of the level being built,       ``deadline``
           numbered over all levels of the job
flow       one block row of the level being solved, numbered over     ``deadline``
           all levels of the job
scatter    one source block row                                       ``deadline``
=========  =========================================================  ====================================================

The strip deadline is computed modulo 2^64 from the job's ``deadline`` and ``strip_interval`` (unsigned 32-bit). Other units ignore ``strip_interval``.

A context's class is ``CLASS.deadline_class`` of its active copy. Segments of a deadline-class context are deadline segments, and the others are best-effort segments. The class is read at every choice, so a committed class change takes effect at the next boundary of each unit.

Choosing a segment
------------------

A context is a candidate on a unit when all of these hold:

* its ``job_info`` for that unit is valid and it is not stopped;
* the job has a segment left to start or a suspended strip to resume;
* none of its segments is running on that unit or offered to it;
* for a stream strip (warp, ``to_stream``), ``i_stream_grant`` of the job's channel is high;
* for scatter, the unit is not locked to another context's job (see `Scatter jobs`_);
* for a best-effort context on the flow unit, ``i_flow_held`` of the context is low (see `Held flow writes`_).

Deadline candidates always go first. Among them the earliest deadline wins, where deadline ``a`` is earlier than ``b`` when ``a - b``, taken as a signed 64-bit number, is negative. Comparing the difference, rather than the values, keeps the order right when the time base wraps. Equal deadlines go to the context that holds the unit, which is the context of the last segment started on it, and otherwise to the lower context number.

For example, with context 5 holding the warp unit and strips of contexts 2 and 5 both due at time 1000, context 5 keeps the unit. With deadlines 2^64 - 16 (context 2) and 16 (context 0), context 2 goes first, because 2^64 - 16 - 16 is negative as a signed number. Deadlines that lie more than 2^63 apart can order in a circle, and when no candidate goes before all the others, the lowest context number among them is taken.

When no deadline candidate is waiting, best-effort candidates are chosen by deficit round robin, kept separately for each unit. Each context has a signed deficit in bytes on each unit, and each unit has a turn pointer (context 7 after reset). The choice is made in this order:

#. The context that has the turn keeps the unit if it is a candidate and its deficit is positive.
#. Otherwise the turn passes to the first candidate with a positive deficit, searching upward from the context after the turn pointer and wrapping around.
#. If no candidate has a positive deficit, every best-effort candidate's deficit grows by its quantum, and step 2 is repeated, so the context that had the turn is searched last. Each such round takes two cycles. The quantum is ``FLOW_QUANTUM · WEIGHT`` on the flow unit and ``DRR_QUANTUM · WEIGHT`` on the other units (a weight of 0 counts as 1).

Because the turn stays with a context while its deficit is positive, best-effort work keeps a unit for as many consecutive segments as its quantum pays for. This matters on the flow unit, where a change of context costs the save beat, the restore read and a fuller reload of the I rows. The flow unit's design notes (Switch cost) give 240 to 254 cycles for a level-0 switch, measured by ``flow_switch_cost`` in ``make test``, and about 12 KiB of extra I reads in the first row after it. ``FLOW_QUANTUM`` resets to 8 KiB. A level-0 block row of a 1080-wide level moves about 11.3 KB (4,352 bytes of I tile rows, about the same of J lines, 1,536 bytes of the coarser field and 1,088 bytes of output field), and the first row after a switch about 23.3 KB with its reload, so at level 0 of a full-eye flow job one row uses up a turn. A row takes about 5,600 cycles there (5,579 to 5,594 in ``flow_switch_cost``), and 254 cycles are 4.6% of it, under the 5% that the switch may cost. A larger quantum would lower that share but coarsen the round robin. Small jobs move only some tens of KB each, and with a 32 KiB quantum six best-effort flow contexts of 128x128 jobs got 150,560 to 181,856 bytes in 1,000,000 cycles (``iso_flow_long``), a spread of 17%. A deadline flow segment still takes the unit at the next block row, because deadline candidates go first at every boundary. ``DRR_QUANTUM`` keeps its 4 KiB reset value, because the warp unit's give-way below and the AXI engine's round robin need the finer grain for their fairness.

Turn length
~~~~~~~~~~~

A turn also ends by time. While another best-effort candidate waits for the unit, we count the cycles in which the turn holder runs a best-effort segment there, and once the count reaches ``WEIGHT · 4,096`` (a weight of 0 counts as 1) the turn ends at the holder's next boundary. At the next choice the holder is left out and keeps its credit, and the turn passes as in step 2. If no other candidate has credit, a refill round comes first, in which only candidates without credit gain their quantum, so the holder never holds more than one quantum. If no other best-effort candidate is left by then, the holder goes on. The count starts again from zero whenever the turn passes to another context or a refill round begins, and cycles in which nobody else waits, or in which deadline work holds the unit, are not counted. Turns on the scatter unit are not timed, because its lock keeps a job on the unit until the job ends.

We need this because the quantum is counted in bytes. A context that its token bucket, its quota or the best-effort cap holds back moves few bytes a cycle and would otherwise keep the unit until its quantum was used up, however many cycles that took. In ``flow_leave_bucket0`` (``make test``), a weight-1 flow context on a 512-wide job, beside four best-effort warp contexts that keep the best-effort write cap full, moved about one byte a cycle, so its 8 KiB quantum lasted about 8,500 cycles. The refill round then gave the turn back to it, and another best-effort flow context's first read came 15,088 cycles after its doorbell. With the turn length, and the refill round searching the turn holder last, it comes after 4,825 cycles.

A best-effort candidate that is next in the round therefore waits at most ``WEIGHT · 4,096`` cycles of the holder's segments, plus the rest of the holder's segment in progress and the 24 cycles of the choice. On the warp unit the end of a turn raises ``o_preempt`` as described below, so the segment in progress is one row segment. On the pyramid and flow units it is the whole segment. When other contexts come before the waiting one in the round, each of them takes at most one such turn first.

The holder's segment in progress still runs at its own context's pace. A flow row of a context whose bucket holds no tokens at rate 0 never reaches its end, and best-effort work inherits nothing from other best-effort work, so a best-effort candidate behind such a row waits until software gives the bucket tokens or stops the context. The same holds behind the first row of a level that waits for held writes (see `Held flow writes`_). Leaving held contexts out of the choice only removes candidates, so it never lengthens the wait of a candidate that is not held. Deadline work is not held up this way, because it boosts the running segment.

A turn that ends by time only splits the context's quantum over several turns. While every best-effort candidate still has credit, each one moves its quantum between two refill rounds as before, so equal weights give equal bytes. A context that is held back by its own limits can still hold credit when all the others have used theirs, and they are then refilled without waiting for it, so such a context gets less than its byte share, about its weighted share of the unit's time. On level-0 rows of a full eye a flow context uses up its 8 KiB quantum in one row of about 5,600 cycles, and the turn ends after that row either way.

Held flow writes
~~~~~~~~~~~~~~~~

The flow unit raises ``i_flow_held`` of a context while one of its write lanes holds that context's writes and the lane's next burst has once waited 512 cycles in a row without being let out by the AXI engine. The bit falls when the lane is empty. While it is high, a best-effort context is no candidate on the flow unit, in the same way as a stopped one, so at the next boundary the unit goes to another best-effort candidate, or stays free if there is none. Deadline contexts are never left out, because their segments are boosted and their writes are let out. The bit is registered before the choice, so a bit that rises in the cycle before a choice is seen at the next boundary.

We need this because a flow row of a context whose writes cannot be granted (a write quota of 0, for example) can still end, but the first row of the next level waits for the context's own writes before it reads the coarser field, and would then hold the unit until the writes were granted. The 512 cycles lie well above the write latency of a context that only touches its quota in normal streaming, so such a context is never passed over. In ``flow_leave_quota0`` (``make test``), context 1 has its write quota committed to 0 in its first level-3 row, and context 2 made its first flow read 1,049 cycles and its first flow write 1,440 cycles after its doorbell. Without the rule it made neither within 17,400 cycles.

The rule acts only at boundaries. If a context's writes stop being granted less than 512 cycles before the end of the last row of a level, its next segment can already be the first row of the next level, which then waits for those writes with the unit held. A best-effort candidate behind it then waits until the writes are granted or the context is stopped, as behind a row whose bucket holds no tokens. No test covers this timing yet.

Charge
~~~~~~

A best-effort segment is charged when it is released, suspended or stopped. The charge is the difference of the context's ``i_ctx_bytes`` counter between the cycle of the release and the cycle of the start handshake, taken modulo 2^32. The counter counts all of the context's traffic, so a context that runs on two units at once is charged its whole traffic on each of them, and boosted traffic is charged like any other. This only ever works against that context. A context that has no job offered on a unit loses a positive deficit there (it is set to zero), while a negative one is kept. A charge reaches the deficit 5 cycles after the release, before the next choice can be made.

Timing of a choice
------------------

The choice is pipelined. A start is offered 12 cycles after the unit's release at the earliest, and no later than 24 cycles after it while a deadline candidate waits. A best-effort choice takes two more cycles for each refill round. A job that has been a candidate through the 9 cycles before the start is offered takes part in the choice, and a job that became a candidate later may be left for the unit's next boundary. For example, a deadline strip offered 5 cycles before a best-effort start is offered may see the best-effort strip start, and it then preempts that strip as described below. A context that is stopped in the cycle of the choice is left out of it, and the earliest of the others is chosen in that same cycle, so stops of the leading candidates do not delay a start. One cycle before ``o_start_valid`` rises, ``o_cfg_load`` is pulsed for the chosen context.

A start, once offered, is held with the same contents until ``i_start_ready`` takes it, even if the context is stopped or its job is withdrawn in the meantime. The unit then ends that segment at once (``SEG_STOPPED``), because its context is stopped.

Preemption and priority inheritance
-----------------------------------

Deadline segments are never preempted. A deadline segment that finds its unit busy with another deadline segment waits for the end of that segment.

While a best-effort segment runs and a deadline candidate waits for the same unit ``u``, ``o_preempt[u]`` and ``o_boost[u][c]`` of the running context ``c`` are raised 2 cycles after the deadline candidate appears. ``o_preempt`` stays high until that segment is released, even if the deadline candidate goes away. While ``o_boost[u][c]`` is high, the AXI engine serves the requests of context ``c`` on the streams of unit ``u`` as deadline class, without the token bucket and with the global limits (32 reads and 16 writes) as their quotas. The context's requests on other units' streams keep its own class, quotas and bucket (see the memory chapter). The running segment then goes on to its next preemption point.

A unit can still hold requests of a segment after its release, and they sit ahead of the deadline segment's own requests on the unit's ports or in its pipeline. We therefore keep the boost past the release for as long as that work drains. Each unit ``u`` reports its own bit ``i_ctx_draining[u][c]`` for every context ``c``, as listed below. A best-effort context is boosted for unit ``u`` when it has run on ``u`` since its bit last fell, its bit is high, and a deadline candidate waits for ``u``. The boost then stays until the bit falls or the context starts again on ``u``, even if the deadline candidate goes away or starts. A deadline context is never boosted this way, and the boost is raised only in ``o_boost[u]``. For example, a best-effort scatter job displaced by a deadline job keeps its boost while its read of the next source row and its final-row bursts are still queued, so the deadline job's first read does not wait for the best-effort context's tokens.

==========  ========================================================================================
Unit        ``i_ctx_draining[u][c]`` is high while the context has
==========  ========================================================================================
warp        beats in the warp pipeline or the tile cache, segments in the strip writer, or
            transactions on the warp unit's streams in the AXI engine
scatter     a read request presented, a segment record with bursts queued or not yet acknowledged,
            or transactions on the scatter's streams in the AXI engine
flow        a segment, a read, an unacknowledged write or a gradient command in the flow unit, or
            transactions on the flow unit's streams in the AXI engine
pyramid     transactions on the pyramid's streams in the AXI engine (a strip is released only
            after its last write beat and with no read request presented)
==========  ========================================================================================

The AXI engine's share is its ``o_unit_pending[u][c]``, which counts only the requests of the unit's own streams. Traffic of the same context on another unit therefore neither earns nor prolongs a boost on ``u``, and a best-effort context that keeps another unit busy gets no bucket bypass there. The boost never starts for a context that has not run on the unit.

==========================  ==============================================================================
Segment                     Preemption point
==========================  ==============================================================================
warp strip to memory        the end of the row segment in progress; the strip is released ``SEG_SUSPENDED``
                            with the index of the next row segment as its resume point
warp strip to the stream    the end of the strip (a stream strip is never suspended)
pyramid, flow               the end of the segment (the unit can ignore ``o_preempt``)
scatter                     the end of the source block row; the job loses the unit (`Scatter jobs`_)
==========================  ==============================================================================

A stream strip that has started is never suspended, because the reorder buffer holds part of it and an eye's stream strip would then wait for the buffer to empty while the suspended strip waits for the eye. Instead, a best-effort stream strip keeps its boost until it is released.

A suspended strip is resumed later on the same unit with ``resume`` set, the same index and the resume point from its release. It stays a candidate of its class in the meantime, with the strip's own deadline, and its job takes no other strip until it is finished.

Best-effort warp strips also give way to each other. While a best-effort warp strip to memory runs, another best-effort candidate waits for the warp unit and either the running context has moved at least its deficit in bytes since the strip started or its turn has run out (see `Turn length`_), ``o_preempt`` is raised. The strip is then suspended at the end of its row segment and charged the bytes moved so far. A context that runs out of deficit therefore overdraws it by at most one row segment and the few cycles of the preempt, even with 32-row strips at full width, so equal weights give equal shares well inside 10%. This preemption does not boost the context.

Blocking term
-------------

The wait of a deadline segment for a unit that best-effort work holds is at most

``B = 24 + C + ceil(N / q) · L``

cycles, where ``q`` is the smaller of the read and write quotas of the boosted streams, ``L`` the worst memory latency in cycles, ``N`` the bursts that the context still has to move on the way to its next preemption point and out of the unit's queues, and ``C`` the cycles that its pipeline needs for that work. The 24 cycles are the choice after the release. Because boosted streams are served with the global limits as their quotas, ``q`` is 16 whatever the context's ``QUOTA`` register holds, and a best-effort quota of 0 or 1 does not lengthen the wait. The boosted context shares the global limits with the deadline contexts' own traffic, so the term assumes that it gets its share of slots in the rotation among deadline-class ports.

The table gives ``N`` and ``C`` for the largest full-size work and ``B`` for ``L = 200``. For the warp, N counts the fills of the row segment in progress and of about 37 row segments held in the pipeline's queues, and the strip writer's 8 bursts. For the scatter, N counts the reads of the next source row and the writes of the final rows, and C the splat and fill passes at one entry a clock. For the flow unit the held segment is a level-0 row of 270 blocks that has just been switched to. N counts its reads: 68 bursts for the two I tile rows, at most 136 J pair fills for two tile rows, 6 coarse field reads and the restore. C counts its three sweeps at one block iteration in 8 clocks (6,480 cycles), the upsampling walk of 135 coarse columns at three cycles each, the level geometry and the switch steps of both segments, about 6,920 cycles in all. The row's field writes and the save of the held context are not in N, because the flow unit switches to the next context without waiting for write responses. A deadline flow segment that restores its own job waits for that job's own writes as well, but never for another context's. These figures are estimates from the queue depths, not measurements, and B bounds the delay of the deadline strip's output as well as its start.

==========================  ========  ========  ==============
Segment held                ``N``     ``C``     ``B`` (q=16)
==========================  ========  ========  ==============
warp strip to memory        132       600       2,424
warp stream strip (16       780       8,640     18,464
rows, 2160 wide)
pyramid strip               1,120     13,000    27,024
flow block row              211       7,000     9,824
scatter block row           13        600       824
last scatter row of a job   88        4,800     6,024
(16 final rows written)
==========================  ========  ========  ==============

The pyramid strip is therefore the longest block for the eyes. At 27,024 cycles it is 76% of the 35,500-cycle interval of a 16-row eye strip at 120 Hz, and the stream strip at 18,464 cycles is 52% of it. The global limits were chosen as the boosted quotas because they are the largest that the engine can grant, so a boosted context is never held back by a quota while it finishes the work that a deadline segment waits for. A deadline segment also waits for a running deadline segment (one whole segment) and, on the scatter unit, for a running deadline scatter job. On the pyramid unit it also waits for the reads that a deadline strip of another context made ahead for its next strip, at most 32 reads. A best-effort strip makes no reads ahead once ``o_preempt`` is high, and a strip preempted after it began to read ahead has less work left, those reads included, than the whole strip that the pyramid row counts, so the row is unchanged. A scatter job starts its first row without clearing the rows that a displaced or stopped job left in the ring, so a displacement adds nothing to the term. The one exception is stated under `Scatter jobs`_.

Scatter jobs
------------

The scatter unit keeps a job's destination ring on chip from row to row, so it runs one job at a time. While a scatter job has rows left and is neither stopped nor ended, the unit is locked to it and only that job is a candidate. A deadline job may displace a best-effort job. The best-effort job then loses the unit at the end of its current row, its rows released so far are still completed, and it restarts from row 0 when it is chosen again. A deadline scatter job therefore waits for at most one whole scatter job, which is 200,000 cycles for a full eye, plus one best-effort row. Deficit round robin charges a best-effort scatter job row by row but only chooses between jobs.

Rows that a stopped or displaced job left in the scatter ring are cleared while the unit has no job, at 68 cycles a ring row. A job waits for this before its first row only when the job started four jobs before it on the unit was stopped or displaced and its rows have not been cleared since, which adds at most 2,312 cycles (34 ring rows). After a block reset the whole ring is cleared in the same way before the first job's first row.

Stream strips
-------------

Each of the four stream channels counts its grants (``i_grant_valid`` handshakes, each one strip of room). The stream path drives ``i_stream_grant`` of a channel high while its count is not zero and takes one grant when a start of a stream strip on that channel is accepted. A stream strip is a candidate only while its channel has a grant, so a channel whose display FIFO is full never holds back another channel. The stream path also holds every ``i_stream_grant`` low while three stream strips have started and are not yet complete in the reorder buffer, because it queues the strips that it has not begun to write. In ASW_FLOW ``i_stream_grant`` is tied low.

Completion and deadline check
-----------------------------

A segment released ``SEG_DONE`` is completed later with ``i_complete_valid``. Every segment released ``SEG_DONE`` is completed, also when its context is stopped in the meantime. ``i_time`` in the cycle of a completion is compared with the segment's deadline, and the segment is late when ``i_time - deadline``, taken as a signed 64-bit number, is above zero. A late segment is completed like any other. For each late segment ``o_miss_valid`` is pulsed for one cycle with ``o_miss_ctx``, 9 cycles after the completion when no other miss waits. Misses wait in a counter per context when several fall together, and the order of their reports across contexts is free. Completions with a status other than ``SEG_DONE`` and completions of a stopped context are not checked.

Jobs
----

A job is open from the start handshake of its first segment until the scheduler reports it in ``o_job_done``. It ends when one of these holds, and nothing of it is running or waiting for completion:

* its last segment (``num_segments - 1``) has been completed (``error`` is set if any of its completions had a status other than ``SEG_DONE``);
* a segment of it was released ``SEG_STOPPED`` or ``SEG_ERROR`` (``error`` set);
* its context is stopped (``error`` set). A suspended strip of a stopped context is dropped at once.

Ended jobs are reported one a cycle on ``o_job_done_valid`` and ``o_job_done``, in a free order across units and contexts. A job that was never started is not reported. The command processor must keep ``job_info`` valid and unchanged from the moment it offers a job until that job is reported, unless the context is stopped, and must hold it low for at least one cycle before it offers the next job for the same unit and context. The scheduler ignores a ``job_info`` that is still valid in the cycles after its report.

``o_unit_busy`` of a context is high while any unit has a start of it offered or a job of it open or not yet reported. The command processor uses it to tell when a stopping context has let go of every unit.

Where requests meet
-------------------

===================================================  ======================================================================
Case                                                 Outcome
===================================================  ======================================================================
two contexts' jobs arrive in the same cycle          both take part in the same choice, by the rules above
equal deadlines                                      the holder of the unit, then the lower context number
the same context is chosen on two units at once      both starts are offered, with one ``o_cfg_load`` pulse
stop of the running context                          the unit ends the segment at once (``SEG_STOPPED``), the job ends once
                                                     its completions are in, and the unit is chosen for again
stop in the cycle in which a context is chosen       the context is not started, and another candidate is chosen instead
stop while a start is offered                        the start is held until taken, then ended by the unit at once
``job_info`` drops while a start is offered          only allowed with a stop, as above
release and completion of one context in one cycle   both are taken
a deadline candidate goes away after ``o_preempt``   preempt and boost stay high until the release
new deadline candidate during a refill round         it wins the unit at the next cycle in which the choice is made
===================================================  ======================================================================

Ports
-----

``asw_sched`` has parameter ``VARIANT`` and the clock and reset. Arrays are packed, index 0 at the least significant end.

=======================  =====  ===========================  ==========================================================
Port                     Dir    Type                         Function
=======================  =====  ===========================  ==========================================================
``i_time``               in     ``time_t``                   time base
``i_job_info``           in     ``job_info_t [4][8]``        offered job per unit and context
``i_ctx_cfg``            in     ``ctx_cfg_t [8]``            active copies (class and weight are used)
``i_drr_quantum``        in     24 bits                      ``DRR_QUANTUM``
``i_flow_quantum``       in     24 bits                      ``FLOW_QUANTUM``
``i_stop``               in     8 bits                       context stopped
``i_ctx_bytes``          in     ``[8][32 bits]``             bytes moved per context, from the AXI engine
``i_stream_grant``       in     4 bits                       per channel, a grant is available
``i_ctx_draining``       in     ``[4][8 bits]``              per unit and context, work left after a release
``i_flow_held``          in     8 bits                       per context, flow writes held (from the flow unit)
``o_cfg_load``           out    8 bits                       load the active copy, one cycle before a start
``o_start_valid``        out    4 bits                       per unit
``i_start_ready``        in     4 bits
``o_start``              out    ``seg_start_t [4]``
``o_preempt``            out    4 bits                       stop at the next preemption point (level)
``i_release_valid``      in     4 bits
``i_release``            in     ``seg_release_t [4]``
``i_complete_valid``     in     4 bits
``i_complete``           in     ``seg_complete_t [4]``
``o_boost``              out    ``[4][8 bits]``              per unit and context, inherited deadline class of the
                                                             unit's streams, to the AXI engine
``o_job_done_valid``     out    1
``o_job_done``           out    ``job_done_t``
``o_miss_valid``         out    1                            a segment completed late
``o_miss_ctx``           out    ``ctx_t``
``o_unit_busy``          out    8 bits
=======================  =====  ===========================  ==========================================================

While ``i_rst_n`` is low, ``o_start_valid``, ``o_cfg_load``, ``o_preempt``, ``o_boost``, ``o_job_done_valid`` and ``o_miss_valid`` are low from its first cycle, and a reset drops every job, deficit and pending report. A job offered in the first cycle after reset is taken like any other.
