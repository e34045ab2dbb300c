The scheduler (``asw_sched``) decides which context runs next on each of the five units (warp, scatter, flow, pyramid and depth unit). Work is cut into segments, and a unit runs one segment at a time. Whenever a unit releases a segment, the scheduler chooses the next one for it among the jobs that the command processor offers. Deadline work is chosen earliest deadline first, and best-effort work shares what is left by deficit round robin. A best-effort segment that holds a unit while deadline work waits is told to stop at its next preemption point, and its context is boosted in the AXI engine on that unit's streams until it lets go.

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
depth      one block row (8 pixel rows of the depth surface),         ``deadline``
           numbered from the top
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

When no deadline candidate is waiting, best-effort candidates share the units by deficit round robin at the level of the context. Each best-effort context has one signed byte deficit ``D[c]``, shared by the choices of all five units and charged with the bytes of all of its traffic, so that equal-weight contexts move equal bytes whichever units they use and however their jobs wait on their own fences. A context has credit when ``D[c]`` is above zero. Each unit keeps its own turn pointer (context 7 after reset), and the context of the last best-effort segment started on a unit holds the turn there. The choice on a unit is made in this order:

#. The context that holds the turn keeps the unit if it is a candidate, has credit and its turn has not ended by time (see `Turn length`_). On the flow unit it also keeps the unit, with or without credit, while it has moved fewer than ``FLOW_QUANTUM · WEIGHT`` bytes on the flow unit's streams since its turn there began and its turn has not ended by time.
#. Otherwise the turn passes to the candidate with credit whose room is least, leaving out every candidate that still owes a turn to another candidate with credit (see `Owed turns`_). The room of context ``c`` is ``D_MAX[c] - D[c]`` (see `Refill rounds`_ for the bounds) shifted right arithmetically by ``floor(log2(WEIGHT[c]))``, which divides it by the largest power of two that is not above the weight and rounds down. Candidates with equal room are taken in round-robin order, upward from the context after the turn pointer and wrapping around, so the context that held the turn comes last among them.
#. If no candidate of the unit has credit, refill rounds come first, one after another, until one of the unit's candidates has credit, and step 2 is repeated. A unit therefore never idles while best-effort work waits for it, and among candidates that are all in debt the one that needs the fewest rounds runs first. Among equal weights that is the one least in debt, because a round raises every deficit by the same quantum and step 2 then takes the largest deficit of those that have credit.

Among contexts of equal weight the bounds and the shifts are equal, so step 2 takes the largest deficit. We order by the room in quanta rather than by the deficit itself because a byte deficit and its bounds grow with the weight. When rounds asked for by another unit keep every deficit near its bound, a weight-4 context would stay ahead of a weight-1 context and take every turn (``sched_drr`` of ``make test`` moved no byte of a weight-1 context on the warp unit in that order). By the room, all contexts held at their bounds are equal and take turns in round-robin order. The room in bytes, without the shift, put a weight-1 context first whenever it was as many quanta below its bound as a weight-4 context, and the weight-1 contexts of ``iso_weights_mix_long`` (``make long``, Verilator) then moved 37% more than their shares. The shift divides exactly by weights that are powers of two. A weight of 3 is ordered as a weight of 2, which keeps a divider out of the order.

The order is registered and shared by the five units, and it lags the credit flags by two cycles. A choice made in cycle ``t``, which is the cycle before ``o_cfg_load`` is pulsed, reads credit from ``D[c]`` of cycle ``t - 1``, the order from ``D[c]``, ``D_MAX[c]`` and ``WEIGHT[c]`` of cycle ``t - 3``, the end of the holder's turn by time as counted up to cycle ``t - 1``, and the owed turns as the unit's best-effort starts chosen before cycle ``t`` left them. For example, with ``D_MAX`` at 32 KiB for contexts 3 to 7 at weight 1, the turn pointer at 4 and contexts 3, 5 and 6 waiting with deficits of 32 KiB, 2 KiB and 32 KiB, the turn passes to context 6. Contexts 3 and 6 both have no room left, and context 6 comes before context 3 in the rotation from context 5 on. Had context 5 weight 2, with ``D_MAX`` at 64 KiB and a deficit of 40 KiB, its room would be 12 KiB, still behind the other two.

A weight of 0 counts as 1 everywhere. The quantum of context ``c`` is ``Q[c] = max(DRR_QUANTUM, 256) · WEIGHT[c]``, so a ``DRR_QUANTUM`` below 256 acts as 256.

Refill rounds
~~~~~~~~~~~~~

A refill round is due when a unit's best-effort choice finds no candidate of that unit with credit (step 3). Rounds are shared by the five units, so a round asked for by one unit serves every unit that waits for one. A round adds ``Q[c]`` to the deficit of every best-effort context that is not stopped, whether or not it has work. Stopped contexts and deadline contexts gain nothing. A round is applied 2 cycles after it is asked for, and the next round can follow 4 cycles after the first, once the first has reached every unit's choice. A candidate at ``D_MIN`` has credit after at most 17 rounds, so a choice that waits for rounds starts at most ``2 + 16 · 4 = 66`` cycles later than it would have. A round due while a deadline candidate waits delays nothing, because deadline candidates go first.

Each cycle the deficit of a best-effort context becomes

``D[c] = clamp(D[c] + r · Q[c] - charge[c], D_MIN[c], D_MAX[c])``

where ``r`` is 1 in the cycle in which a round is applied and 0 otherwise, ``charge[c]`` is the charge that lands in that cycle (see `Charge`_), and the bounds are ``D_MIN[c] = -16 · Q[c]`` and ``D_MAX[c] = 16 · Q[c]`` (at the reset values, -64 KiB and 64 KiB for weight 1). ``Q``, ``D_MIN`` and ``D_MAX`` are taken from ``DRR_QUANTUM`` and ``WEIGHT`` at each round and held until the next, so a change of either takes effect at the next round, and a deficit outside the new bounds is brought inside them by the clamp in the cycles after it. The bounds decide what a context is owed or owes for time in which it did not compete:

* A context that sits idle, or waits on its own fences, while others run is owed at most ``D_MAX``. When it returns it has precedence on every unit until it has moved that much, after which it shares equally again.
* A context that runs alone on a unit that no other best-effort context wants owes at most ``|D_MIN|``. When the others then compete with it on a unit, it waits at most until they have moved that much more than it has, after which it shares equally again.

Over an interval in which every best-effort context keeps candidates waiting and the deficits stay inside the bounds, each context's bytes differ from its weighted share by at most ``D_MAX - D_MIN`` plus one segment's overdraw, 128 KiB and a segment at weight 1, which is under 1% of the 15 to 40 MB that a best-effort context moves in 1,000,000 cycles beside both eyes. This is the case the isolation target speaks of. The order of step 2 also serves a context whose work waits on one unit while the other units ask for rounds. It gains a quantum a round but moves bytes only on that unit, so with one turn in the rotation there it reached ``D_MAX`` and lost the rounds above it. By the room it takes that unit ahead of the contexts that spend their credit on other units as well. In ``sched_drr_shared`` (``make test``) the five contexts then spread by 4.3% in the simulator and 2.8% in Verilator at seed 1, and by 2.5% to 5.4% over seeds 1 to 3 in both, against 12.7% and 16.1% with round robin. A context that leaves its units without candidates for longer than its ``D_MAX`` covers, because its own jobs wait on its fences, can be short of its share by more, because a unit never idles to let it catch up. So can a context whose turns end by time, because it gets the round-robin share of a unit's time (see `Owed turns`_) rather than more turns to make up its bytes.

Charge
~~~~~~

A best-effort context is charged every byte that ``i_ctx_bytes`` counts for it, whichever unit or stream moved it, boosted or not, at most 4 cycles after the count. Charges of one context from several units in the same cycle arrive as one difference of its counter. A deadline context's deficit is held at 0, so a context that a commit makes best effort starts from zero. The reset of a stopped context (``RESET``, which the scheduler sees as the fall of ``i_stop``) sets the deficit to zero, and an abort leaves it as it is. A ``RESET`` of an idle context leaves the deficit as it is, which is harmless because it is bounded.

Because the deficit falls while the segment runs, a unit sees a context run out of credit in mid-segment. The warp unit then gives way at the next row segment (see `Preemption and priority inheritance`_), and the other units at the end of the segment.

``FLOW_QUANTUM`` (reset value 8 KiB) no longer credits anything. It sets how long a best-effort turn on the flow unit lasts at least, because a change of context costs the save beat, the restore read and a reload of the I rows and J lines there. The turn is counted in the bytes of the flow unit's own streams (``i_flow_bytes``, read streams 5 to 7 and write stream 4), so a context that moves much on other units at the same time does not cut its flow turns short. The flow unit's design notes (Switch cost) measure a level-0 switch with ``flow_switch_cost`` in ``make test``, where each resumed row follows a full-width row of another context. A level-0 block row of a 1080-wide level moves about 9.9 KB there (3,584 bytes of I tile rows and 3,712 bytes of J lines on average, 1,536 bytes of the coarser field and 1,088 bytes of output field), and the first row after a switch about 31.3 KB with its reload, so at level 0 one row uses up an 8 KiB turn. A row takes about 5,580 cycles, and the switch costs 436 cycles, 7.8% of it. At the top level, where ``flow_switch_cost_top`` in ``make test`` alternates the level-0 rows of two such jobs, a switch that resumes a job costs 741 cycles, 13.9% of a 5,314-cycle row, with that case's frames. Other frames give other figures (flow design notes, Switch cost). Both miss the 5% that the switch may cost. A larger ``FLOW_QUANTUM`` alone would not lengthen a level-0 turn, because a weight-1 turn ends by time after 4,096 cycles (see `Turn length`_), within the first row. At coarser levels a turn takes several rows. ``DRR_QUANTUM`` keeps its 4 KiB reset value. The refill quantum only sets how often rounds come, and with the deficit bounded at 16 quanta a round costs nothing in fairness.

Turn length
~~~~~~~~~~~

A turn also ends by time. While another best-effort candidate waits for the unit, we count the cycles in which the turn holder runs a best-effort segment there, and once the count reaches ``WEIGHT · 4,096`` the turn has ended by time. At the next choice the holder is left out even if it has credit, and the turn passes as in step 2, after refill rounds if no other candidate of the unit has credit. If no other best-effort candidate is left by then, the holder goes on. The count starts again from zero whenever the turn passes to another context, and cycles in which nobody else waits, or in which deadline work holds the unit, are not counted. Turns on the scatter unit are not timed, because its lock keeps a job on the unit until the job ends.

We need this because the deficit is counted in bytes. A context that its token bucket, its quota or the best-effort cap holds back moves few bytes a cycle and would otherwise keep the unit until its credit was used up, however many cycles that took.

The turn of the holder of unit ``u`` has ended when it runs a best-effort segment on ``u``, another best-effort candidate waits for ``u``, and one of these holds:

* its turn has ended by time;
* it has no credit, and on the flow unit it has moved at least ``FLOW_QUANTUM · WEIGHT`` bytes on the flow unit's streams since its turn began. Whether the waiting candidates have credit does not matter, because the choice after the turn asks for refill rounds when none of them has. Were the turn to end only when another candidate has credit, a holder whose rivals had all spent their credit too would keep the warp unit to the end of its strip, 64 KiB of output for a 32-row strip at full width, and ``sr6_warp_drr`` spread by 10.5% that way;
* on the scatter unit, another best-effort context offers a scatter job, whether or not the unit is locked to the running job.

An ended turn raises ``o_preempt[u]`` (see `Preemption and priority inheritance`_). The warp unit then gives way at the next row segment, the pyramid and the depth unit make no more reads ahead for their next segment, and the flow and scatter units go on to the end of their segment. On every unit an ended turn lets a stalled segment be given up (see `Giving up a stalled segment`_). On the scatter unit the turn ends only for the give-up, and the lock still keeps a job that is not given up until it ends.

A best-effort candidate that comes next in step 2 therefore waits at most ``WEIGHT · 4,096`` cycles of the holder's segments, plus the rest of the holder's segment in progress or its give-up, and the 24 cycles of the choice. Contexts with less room can go before it, and one whose turns end by credit can take several turns first, because a turn raises its room only by the bytes that it moved. A context whose turn ended by time takes no second turn before it while it has credit (see `Owed turns`_).

Owed turns
~~~~~~~~~~

A context that moves few bytes a cycle keeps the least room, because it spends almost nothing, so by room alone it would win nearly every turn on its unit and hold each one for a whole timed turn. A unit held by a context that barely moves is nearly idle for everyone else. We therefore let a turn that ends by time cost a place in the rotation. When a unit's turn passes from a holder whose turn has ended by time, that holder owes a turn to every other context except the one that takes the turn. Each best-effort start that the unit chooses for a context pays that context's turn in every debt on the unit and clears the debts of the started context itself. While a context owes a turn to a candidate that has credit, step 2 leaves it out. Starts of deadline segments and of a locked scatter job pay nothing, and debts stay across jobs, stops and class changes until they are paid or the block is reset.

A context whose turns end by time therefore takes no second turn on a unit while another context that has not had a turn there since is a candidate with credit. It gets at most one turn of ``WEIGHT · 4,096`` cycles and the rest of its segment for every turn of each of the others that keep credit, which is what round robin gives it, and it still gets that turn, because a candidate that owes nothing is never left out. Debts cannot run in a circle, because a context that took a turn after another's timed turn passed is no longer owed by it, so step 2 always finds a candidate when one has credit. Contexts whose turns end by credit owe nothing and share bytes by room as before. Note that round robin can still give a slow context most of a unit's time, when the turns of the others end by credit after a few hundred cycles.

For example, with contexts 4, 5 and 6 of weight 1 waiting for the warp unit, context 4 held back by its bucket to half a byte a clock and contexts 5 and 6 moving 8 bytes a clock, context 4 holds the unit for 4,096 cycles and the turn passes to context 5, say. Context 4 now owes context 6 a turn, so it is left out while context 6 has credit, even though its room is least. Once context 6 has started, context 4 owes nothing and takes the next turn by its room. ``sched_drr_slow`` (``make test``) runs this case for 200,000 cycles. Context 4 took 38 turns, as many as each of the others, and 80.6% of the unit's cycles in Verilator (80.4% in the simulator), against 42 turns to 21 and 88.9% of the cycles with the choice by room alone.

We chose this over charging a timed turn the shortfall of its bytes up to a quantum. A quantum is 4 KiB at weight 1, while a context with credit up to ``D_MAX`` moves up to 64 KiB in its turn, so a slow context charged a quantum a turn would still win many turns for each of theirs. Owed turns bound it to round robin whatever the byte rates, and they add no charge to the deficit's pipeline.

Held flow writes
~~~~~~~~~~~~~~~~

The flow unit raises ``i_flow_held`` of a context while one of its write lanes holds that context's writes and the lane's next burst has once waited 512 cycles in a row without being let out by the AXI engine. The bit falls when the lane is empty. While it is high, a best-effort context is no candidate on the flow unit, in the same way as a stopped one, so at the next boundary the unit goes to another best-effort candidate, or stays free if there is none. Deadline contexts are never left out, because their segments are boosted and their writes are let out. The bit is registered before the choice, so a bit that rises in the cycle before a choice is seen at the next boundary.

We need this because a flow row of a context whose writes cannot be granted (a write quota of 0, for example) can still end, but the first row of the next level waits for the context's own writes before it reads the coarser field, and would then hold the unit until the writes were granted. The 512 cycles lie well above the write latency of a context that only touches its quota in normal streaming, so such a context is never passed over. In ``flow_leave_quota0`` (``make test``), context 1 has its write quota committed to 0 in its first level-3 row, and context 2 made its first flow read 1,049 cycles and its first flow write 1,440 cycles after its doorbell. Without the rule it made neither within 17,400 cycles.

The rule acts only at boundaries. If a context's writes stop being granted less than 512 cycles before the end of the last row of a level, its next segment can already be the first row of the next level. The flow unit closes that gap itself, because it checks ``o_ctx_held`` before that row reads the coarser field and gives the row up (see `Giving up a stalled segment`_).

Weighted share across units
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The deficit divides bytes by weight among contexts that keep candidates waiting, but a context can never move more than its units give it. A context whose work sits only on the flow unit, for example, moves far fewer bytes a cycle than one on the warp unit, so at any weight it may fall short of a plain weighted share of all best-effort bytes, and what it leaves goes to the others. We therefore state the share of such a mix as the weighted max-min share, found by water filling:

#. Each context starts with a share of the best-effort bytes in proportion to its weight.
#. A context whose work sits only on units that cannot give it that share is held to what they give it. That limit is what the context moves over the same window when only the contexts of those units run beside the eyes.
#. What the held contexts leave of the total is shared among the others by weight, and steps 2 and 3 are repeated until no share lies above its context's limit.

Every context is then to move its max-min share within the isolation target's 10%. A context that is held moves its limit, and the others share the rest as deficit round robin would share it among themselves. For example, take six contexts that move 9.0 MB in a window, contexts 3 (weight 1) and 7 (weight 4) with only flow jobs queued and contexts 2, 4, 5 and 6 at weights 1, 2, 2 and 4 on all units. The plain shares of contexts 3 and 7 are 9.0 · 1/14 = 0.64 MB and 9.0 · 4/14 = 2.57 MB. If the flow unit gives them 0.30 MB and 1.20 MB when they run alone beside the eyes, both are held there, and the other 7.5 MB is shared at 1:2:2:4, so context 2 is owed 0.83 MB and context 6 3.33 MB. Had the flow unit given context 3 0.80 MB, context 3 would not be held, and only context 7 would be.

Timing of a choice
------------------

The choice is pipelined. A start is offered 12 cycles after the unit's release at the earliest, and no later than 24 cycles after it while a deadline candidate waits. A best-effort choice takes two more cycles for each refill round. A job that has been a candidate through the 9 cycles before the start is offered takes part in the choice, and a job that became a candidate later may be left for the unit's next boundary. For example, a deadline strip offered 5 cycles before a best-effort start is offered may see the best-effort strip start, and it then preempts that strip as described below. A context that is stopped in the cycle of the choice is left out of it, and the earliest of the others is chosen in that same cycle, so stops of the leading candidates do not delay a start. One cycle before ``o_start_valid`` rises, ``o_cfg_load`` is pulsed for the chosen context.

A start, once offered, is held with the same contents until ``i_start_ready`` takes it, even if the context is stopped or its job is withdrawn in the meantime. The unit then ends that segment at once (``SEG_STOPPED``), because its context is stopped.

Preemption and priority inheritance
-----------------------------------

Deadline segments are never preempted. A deadline segment that finds its unit busy with another deadline segment waits for the end of that segment.

While a best-effort segment runs and a deadline candidate waits for the same unit ``u``, ``o_preempt[u]`` and ``o_boost[u][c]`` of the running context ``c`` are raised 2 cycles after the deadline candidate appears. ``o_preempt`` stays high until that segment is released, even if the deadline candidate goes away. While ``o_boost[u][c]`` is high, the AXI engine serves the requests of context ``c`` on the streams of unit ``u`` as deadline class, without the token bucket and with the global limits (32 reads and 16 writes) as their quotas. The context's requests on other units' streams keep its own class, quotas and bucket (see the memory chapter). The running segment then goes on to its next preemption point.

A unit can still hold requests of a segment after its release, and they sit ahead of the deadline segment's own requests on the unit's ports or in its pipeline. We therefore keep the boost past the release for as long as that work drains. Each unit ``u`` reports its own bit ``i_ctx_draining[u][c]`` for every context ``c``, as listed below. A best-effort context is boosted for unit ``u`` when it has run on ``u`` since its bit last fell, its bit is high, and either a deadline candidate waits for ``u``, or the context is blocked (``i_ctx_blocked[c]`` or ``i_flow_held[c]``, as for the give-up) and another context either runs a segment on ``u`` or is stopped and still holds ``u``, or the context's own segment on ``u`` is being given up (``o_give_up[u]`` is high), or a start is offered on ``u`` and not taken (``o_start_valid[u]`` high and ``i_start_ready[u]`` low), whichever context it belongs to. A stopped context holds ``u`` while its own bit ``i_ctx_draining[u]`` is high, a job of it is open on ``u`` or a start of it is offered there. The boost is raised 2 cycles after the deadline candidate appears or after the start handshake of the other segment, 1 cycle after the stop when the other context is stopped, 1 cycle after ``o_give_up[u]`` rises for the context's own give-up, 1 cycle after the first cycle in which an offered start is not taken, and it then stays until the bit falls or the context starts again on ``u``, even if the deadline candidate goes away or starts or the other segment is released. A deadline context is never boosted this way, and the boost is raised only in ``o_boost[u]``. For example, a best-effort scatter job displaced by a deadline job keeps its boost while its read of the next source row and its final-row bursts are still queued, so the deadline job's first read does not wait for the best-effort context's tokens.

The second condition covers best-effort work behind the leftovers of a context that cannot move data. A context that is only slow is not boosted for another best-effort context, because its leftovers drain at its own rate, and its bucket and the best-effort cap hold for them as for the rest of its traffic. Boosting every context that leaves work behind would let each one pass its bucket at every change of turn. The warp pipeline and the strip writer's pixel port are in order, so a strip released ``SEG_DONE`` or ``SEG_SUSPENDED`` can still have reads, beats or row segments ahead of the next context's strip. If the context then cannot move data (a bucket at rate 0, a quota of 0), they would never drain, and no give-up acts on them, because their context no longer runs. Every later segment of the unit, and the drain of an aborted context, would then wait for as long as the context stays blocked. An aborted context counts like a running one, because its strip can be the last work on the unit, and no later segment then starts that would boost the leftovers ahead of it. In ``soak_mix_s6`` (``make long``) context 5 was aborted in mid-strip behind the finished strip of context 7, whose reads waited for tokens of a bucket at rate 0, and it still read ``STOPPING`` when the case's poll timed out 19,455 cycles after the stop. With the boost the leftovers drain at the global limits, without the context's bucket and quotas. The bytes that a context moves this way are bounded by what it left in the unit, which is at most the ``N`` of the unit's row in the table of `Blocking term`_: 132 bursts (33 KiB) on the warp unit, 211 on the flow unit, 93 on the scatter and 273 on the depth unit, and on the pyramid the 32 reads made ahead for its next strip. They are charged to the deficit like any other bytes (see `Charge`_). A context that has nothing left on the unit at its release is not boosted, so a context that is merely slow is still held to its bucket whenever it does not run. The term of an offered start covers a unit that takes a start only once earlier work has left it. In ``boost_excess_warp_narrow`` (``make test``) the next strip of a context whose bucket had dropped to rate 0 was offered to the warp unit and not taken while the fills of its earlier strip waited for tokens, so no segment ran, nothing was given up or boosted, and another best-effort context made no read for 150,000 cycles.

A deadline context's leftovers are not boosted. Deadline segments are neither preempted nor given up, so a deadline context that cannot move data (a quota of 0, for example) holds its unit with its next segment in the same way as with the tail of a finished strip, and only software can free it in either case. A boost would shorten only the second wait, and it would let a deadline context pass the quota and bucket that software set to keep it from the other deadline contexts.

==========  ========================================================================================
Unit        ``i_ctx_draining[u][c]`` is high while the context has
==========  ========================================================================================
warp        beats in the warp pipeline or the tile cache, segments in the strip writer, or
            transactions on the warp unit's streams in the AXI engine
scatter     a read request presented, a segment record with bursts queued or not yet acknowledged,
            or transactions on the scatter's streams in the AXI engine
flow        a segment, a read, an unacknowledged write or a gradient command in the flow unit, or
            transactions on the flow unit's streams in the AXI engine
pyramid     transactions on the pyramid's ports in the AXI engine (a strip is released only
            after its last write response and with no read request presented)
depth       anything in the depth unit (``o_ctx_pending``: a segment, a read or write request
            presented or in flight, a queued write beat), or transactions on the depth unit's
            ports in the AXI engine
==========  ========================================================================================

The AXI engine's share is its ``o_unit_pending[u][c]``, which counts only the requests of the unit's own streams. Traffic of the same context on another unit therefore neither earns nor prolongs a boost on ``u``, and a best-effort context that keeps another unit busy gets no bucket bypass there. The boost never starts for a context that has not run on the unit.

==========================  ==============================================================================
Segment                     Preemption point
==========================  ==============================================================================
warp strip to memory        the end of the row segment in progress; the strip is released ``SEG_SUSPENDED``
                            with the index of the next row segment as its resume point
warp strip to the stream    the end of the strip (a stream strip is never suspended)
pyramid, flow, depth        the end of the segment (the unit can ignore ``o_preempt``)
scatter                     the end of the source block row; the job loses the unit (`Scatter jobs`_)
==========================  ==============================================================================

A stream strip that has started is never suspended, because the reorder buffer holds part of it and an eye's stream strip would then wait for the buffer to empty while the suspended strip waits for the eye. Instead, a best-effort stream strip keeps its boost until it is released. It is not given up either, and when its context is blocked it is boosted in place of the give-up (`Giving up a stalled segment`_).

A suspended strip is resumed later on the same unit with ``resume`` set, the same index and the resume point from its release. It stays a candidate of its class in the meantime, with the strip's own deadline, and its job takes no other strip until it is finished.

Best-effort warp strips also give way to each other. While a best-effort warp strip to memory runs and the turn of its context has ended (see `Turn length`_), ``o_preempt`` is raised. The strip is then suspended at the end of its row segment. The deficit is charged as the bytes move, so a context that runs out of credit overdraws it by at most one row segment and the few cycles of the preempt, even with 32-row strips at full width. This preemption does not boost the context.

Giving up a stalled segment
---------------------------

A best-effort segment whose context cannot move data (a bucket at rate 0, a quota of 0, writes that the engine does not let out) would hold its unit until software frees the context, because units give way only at their preemption points. Such a segment is given up instead. Its unit drops its unissued requests, lets its reads in flight drain, lets writes already issued complete, and releases it ``SEG_SUSPENDED``. The segment is redone from its restart point when the context next holds the unit, and the redo writes the same words again, so the output is bit-identical to an uninterrupted run.

A context is stalled on unit ``u`` while ``i_unit_waiting[u][c]`` is high and ``i_unit_issued[u][c]`` is low. The core forms ``i_unit_waiting[u][c]`` as the OR of the AXI engine's ``o_unit_waiting[u][c]`` (a request of ``c`` on one of the unit's streams at the head of a port or queued in the engine, not yet through its ``AR`` or ``AW`` handshake) and the unit's own ``o_ctx_stalled[c]``, which the strip writer and the flow unit drive for work that they hold back before it reaches the engine:

===============  ======================================================================================
Unit             ``o_ctx_stalled[c]`` is high while
===============  ======================================================================================
strip writer     it holds a closed row segment of ``c`` whose burst it does not present because
                 ``o_output_eligible[c]`` is low
flow             a lane holds a burst of ``c`` that it does not present because ``o_flow_eligible[c]``
                 is low, or a restore or coarse field read of ``c`` waits for ``c``'s own writes
pyramid,         low, because their requests wait in the engine, where ``o_unit_waiting`` sees them
scatter,
depth
===============  ======================================================================================

``i_unit_issued[u][c]`` is the engine's pulse for each burst of ``c`` on the unit's streams that completes its address handshake. The scheduler counts the cycles in which the running best-effort context of ``u`` is stalled on ``u``, and clears the count whenever a burst of it is issued there or it is not stalled. ``o_give_up[u]`` is raised once the count reaches ``GIVE_UP_CYCLES`` (1,024) while the turn of that context on ``u`` has ended, and stays high until the segment is released. The count runs whether or not the turn has ended, so a context that was already stalled when its turn ended is given up at once. A context that moves at least one burst every 1,024 cycles is never given up, however slowly it runs. A flow sweep that hits the J cache for thousands of cycles has nothing waiting and is not given up either.

A segment is given up at most once unless its context is blocked. The redo of a given-up segment is given up again only while ``i_ctx_blocked[c]`` from the AXI engine is high, which it is while the context's bucket is enabled with ``BUCKET_RATE`` 0 and its count below zero, or while its read or write quota is 0, or while the flow unit's ``o_ctx_held`` of the context is high. Otherwise the redo keeps the unit to its boundary like any segment. A warp redo that is suspended for a deadline segment is still the redo when it resumes, and only its end, a stop or a further give-up ends it. Without this rule a context that is slow but not blocked (a bucket rate of 0x30, about 0.19 bytes a clock, with a 4 KiB depth needs about 1,365 cycles of tokens a burst) would be given up at every turn and redo its first row forever. The cost is that a best-effort candidate can wait behind such a redo for as long as the redo takes at the context's rate, as before this rule existed.

``o_give_up`` is raised only for best-effort segments and never while a deadline candidate waits for the unit, because the boost then lets the context move. A deadline candidate that appears while ``o_give_up`` is high boosts the context as usual, and the give-up goes on. A stream strip is never given up, because the reorder buffer holds part of it.

A best-effort stream strip is boosted instead once its stall count has reached ``GIVE_UP_CYCLES`` while its turn has ended and ``i_ctx_blocked[c]`` of its context is high. These are the conditions under which a warp strip to memory of a blocked context would be given up, and ``o_boost`` rises in the next cycle. The boost is held until the strip is released, even if the context is unblocked before then. A stream strip whose context is only slow is not boosted and keeps the unit to its end at its own rate, as a redo does. Without the boost, a best-effort stream strip of a context whose bucket is committed to rate 0 in mid-strip would hold the warp unit against every best-effort candidate for as long as software leaves it blocked.

With the boost the strip finishes at the global limits. A best-effort candidate behind it therefore waits at most for the turn, ``GIVE_UP_CYCLES`` and the rest of the strip, and the rest of the strip is bounded by the stream-strip row of the table under `Blocking term`_ (18,464 cycles at 200 cycles of latency for 16 rows 2160 pixels wide). The blocked context moves at most the rest of one strip past its bucket and quotas in this way, and those bytes are charged to its deficit as they move.

While ``o_give_up[u]`` is high for context ``c``, the AXI engine completes the requests of ``c`` that reach the heads of the unit's given-up ports without issuing them, as ``CPL_DISCARD``, so a request that waits at a port for tokens does not block the next context. These ports are every read port of the unit, the write ports of the pyramid, the scatter and the depth unit, and the strip writer's output port. The flow unit's writes are not discarded, because its lanes present a context's writes only while the engine would let them out, and they belong to rows that are not redone. The strip writer presents a context's writes only while the engine would let them out too, but a burst accepted just before the context's bucket or quota dropped still waits at the head of the output port and would hold every other context's writes behind it, so it is discarded and redone. A ``CPL_DISCARD`` completion of a context that is not stopped comes only from a give-up, and a unit never counts it as an error.

Every request that the engine discards for a give-up must be redone. It is either a request of the given-up segment itself or one of work that the redo does again, and never a request of a segment that was released ``SEG_DONE`` or of a job that goes on. Where a unit can still hold such requests in the engine when ``o_give_up`` rises, the core passes the give-up to the engine only while the unit's discard gate ``o_discard_ready[c]`` is high. The warp unit, the strip writer and the scatter have such a gate, as described below. While a gate is low the give-up waits, and the segment is released only once the gate has opened and the unit has drained.

==========  =================================================  ================================================
Unit        Restart point of a given-up segment                Released
==========  =================================================  ================================================
warp        the first row segment of the strip whose burst     ``SEG_SUSPENDED``, resume point that row segment
            the strip writer has not requested
flow        the block row from its start, with the state that  ``SEG_SUSPENDED``, resume point 0
            the row started from (saved as for a switch)
pyramid     the strip from its first row                       ``SEG_SUSPENDED``, resume point 0
depth       the block row from its first tile                  ``SEG_SUSPENDED``, resume point 0
scatter     the job from its first source row, as a            ``SEG_SUSPENDED``, resume point 0
            displaced job
==========  =================================================  ================================================

A given-up segment is resumed like a suspended strip: with ``resume`` set, the same index and the resume point, and it stays a candidate of its class with its own deadline. A given-up segment is completed only after it has been redone and finished.

The unit releases a given-up segment once it holds nothing of it but writes already requested: no request of it presented, no read of it outstanding, no beat of it in its pipeline. A unit that sees ``give_up`` also drops the reads that it made ahead for its next segment, even if its segment ends in the same cycle, and the next segment then reads again what it needs. The scatter is the exception, because it cannot read a source row of a running job a second time. It keeps the read of its next row when its row ends as ``give_up`` rises, and its gate keeps the engine from discarding it. If the segment reaches its preemption point or its end in the cycle in which ``give_up`` rises, the release stands as it is and nothing is redone. The units differ in what they hold:

* The warp pipeline drains in order, so it can still hold beats of the context's previous strip, released ``SEG_DONE``, whose tile and vector reads wait at the engine's ports behind the same tokens. Those reads must not be discarded. The warp unit therefore raises ``o_discard_ready[c]`` only once no beat, tile cache request or vector read of an earlier strip of ``c`` is left between its issue stage and the pixel port, and the core passes the warp unit's give-up to the engine only while it is high. Until then the give-up waits. A blocked best-effort context is boosted on the warp unit from 1 cycle after its give-up rises (see `Preemption and priority inheritance`_), so the reads and beats of its earlier strips drain at the global limits instead of waiting for its tokens. The give-up then lasts at most the drain of what the context left in the unit, which is the warp row's ``N`` of `Blocking term`_ (132 bursts), on top of what it lasts for a context that is not blocked. Without the boost the give-up, and every best-effort candidate of the warp unit behind it, would wait until software unblocks the context. An earlier run of the given-up strip itself does not count as an earlier strip. When a strip suspended at a turn end is resumed before that run's beats have left, they belong to the given-up segment. Their reads are discarded with it, the strip writer drops them with the strip's other beats, and the redo does their row segments again, because the restart point lies at or before the first of them that the writer has not requested.
* The strip writer drops every beat of the given-up strip from the restart row segment on, and the closed row segments of that strip whose bursts it has not requested, until the strip is resumed. A burst of the strip that the engine discards is dropped as well, and the restart point moves back to the first such segment. The writer also raises ``o_discard_ready[c]`` only while no burst of an earlier strip of ``c`` is in the engine, and the core passes the give-up of the output port to the engine only while it is high, so the discard never meets a burst of a strip that was released ``SEG_DONE``. While ``c`` may write, the writer requests the closed row segments of its earlier strips during the give-up as at any other time, and holds ``o_discard_ready[c]`` low until none of them is left unrequested. The rest of the earlier strip can wait at the pixel port behind those segments, and the warp unit releases the given-up strip only once those beats have left. The restart point is reported once no burst of the given-up strip is outstanding.
* A suspended best-effort warp strip can still have beats in the pipeline after its release. If its next beat has waited ``GIVE_UP_CYCLES`` at the head of the strip writer's input while its context may not write, the writer drops the strip's tail from its first unwritten row segment on, in the same way, and the strip is resumed from that row segment rather than from the resume point of its release, so its beats no longer stand in front of another context's.
* On the warp unit a context whose strip was given up sits out the next best-effort choice while another candidate waits, and the choices after it while it stays blocked, so two contexts that cannot move do not take every turn between them. The pixel port is then free for the next context. Row segments of the context's earlier strips that are closed and not yet requested stay, within the writer's per-context limit, and are written as soon as the context may write again, also while its give-up lasts.
* The flow unit closes a row's open output burst with one beat of strobe 0, as on a stop, and requests it as usual, so its lane drains once the context may write. Writes of the given-up row already in a lane go out as the lane allows. Before a level's first row reads the coarser field, and whenever a best-effort restore or coarse field read waits for its own context's writes, the unit releases the row ``SEG_SUSPENDED`` at once, without reading, as soon as the context's ``o_ctx_held`` is high, and the scheduler leaves the context out of the flow unit's choice until its writes drain.
* The depth unit drops the row's unissued reads, drains its reads in flight and any reads made ahead for its next row, and waits for the responses of the row's writes already requested, which the engine may have discarded. It then releases the row ``SEG_SUSPENDED``. Because a row is released only after its last write response, no write of an earlier row of the context is left for the discard to meet, and the depth unit needs no discard gate. The redo reads and writes the whole row again.
* The scatter unit loses a given-up job like a displaced one. The lock is released, the job restarts from row 0 when it is chosen again, its rows released so far are still completed, and it is left out of the next choice while another candidate waits. The restart writes every destination row again, so the engine may discard the writes of the job's rows released before the give-up. It must not discard the writes of a row that stands, which is a row of an earlier job of the context or a row whose end met the rise of ``give_up``. The scatter therefore raises ``o_discard_ready[c]`` only once it has dropped the given-up job and no segment record of ``c`` other than the given-up job's is open, that is, every write of an earlier row of ``c`` has been acknowledged. A give-up that the scatter does not take, because the row ends in the cycle in which ``give_up`` rises, never opens the gate. For example, when row 18 ends as ``give_up`` rises while the final-row burst of row 17 waits unissued in the engine's port buffer for tokens, row 18 is released ``SEG_DONE``, the gate stays low, and the burst is issued once the context has tokens again. A give-up of a job that starts while the last rows of the context's earlier job wait for tokens is held until those rows are written.

A best-effort candidate behind a stalled segment therefore waits at most the turn (``WEIGHT · 4,096`` cycles of contested holding, or the turn's end by credit), ``GIVE_UP_CYCLES``, the drain of the given-up segment's reads in flight (at most 32 reads at the memory latency), and the 24 cycles of the choice, unless the segment is a redo whose context is not blocked or a discard gate of its unit waits for the context's earlier work. At weight 1 and 200 cycles of latency that is about 5,600 cycles after the turn began plus the drain, which for the flow unit includes the pipeline's sweep in progress (at most 2,200 cycles at level 0).

Blocking term
-------------

The wait of a deadline segment for a unit that best-effort work holds is at most

``B = 24 + C + ceil(N / q) · L``

cycles, where ``q`` is the smaller of the read and write quotas of the boosted streams, ``L`` the worst memory latency in cycles, ``N`` the bursts that the context still has to move on the way to its next preemption point and out of the unit's queues, and ``C`` the cycles that its pipeline needs for that work. The 24 cycles are the choice after the release. Because boosted streams are served with the global limits as their quotas, ``q`` is 16 whatever the context's ``QUOTA`` register holds, and a best-effort quota of 0 or 1 does not lengthen the wait. The boosted context shares the global limits with the deadline contexts' own traffic, so the term assumes that it gets its share of slots among the deadline-class ports of its tier. Every unit but the warp is in the second tier (see the memory chapter) and gets what the warp path leaves, about 13 bytes a clock while the warp runs.

The table gives ``N`` and ``C`` for the largest full-size work and ``B`` for ``L = 200``. For the warp, N counts the fills of the row segment in progress and of about 37 row segments held in the pipeline's queues, and the strip writer's 8 bursts. For the scatter, N counts the reads of the next source row and the writes of the final rows, and C the splat and fill passes at one entry a clock. For the flow unit the held segment is a level-0 row of 270 blocks that has just been switched to. N counts its reads: 68 bursts for the two I tile rows, at most 136 J pair fills for two tile rows, 6 coarse field reads and the restore. C counts its three sweeps at one block iteration in 8 clocks (6,480 cycles), the upsampling walk of 135 coarse columns at three cycles each, the level geometry and the switch steps of both segments, about 6,920 cycles in all. The row's field writes and the save of the held context are not in N, because the flow unit switches to the next context without waiting for write responses. A deadline flow segment that restores its own job waits for that job's own writes as well, but never for another context's. For the depth unit the held segment is a D32F block row 2160 pixels wide that has just started. N counts its 270 tile reads and the 3 bursts of its 540 bytes of codes, and C its 2,160 beats at one a clock with the conversion and the write of the codes. A D16 row has 135 reads and C of about 1,100 cycles, so its term is 2,924 cycles. These figures are estimates from the queue depths, not measurements, and B bounds the delay of the deadline strip's output as well as its start.

==========================  ========  ========  ==============
Segment held                ``N``     ``C``     ``B`` (q=16)
==========================  ========  ========  ==============
warp strip to memory        132       600       2,424
warp stream strip (16       780       8,640     18,464
rows, 2160 wide)
pyramid strip               1,120     13,000    27,024
flow block row              211       7,000     9,824
scatter block row           13        600       824
last scatter row of a job   93        5,100     6,324
(17 final rows written)
depth block row (D32F,      273       2,200     5,824
2160 wide)
==========================  ========  ========  ==============

The pyramid strip is therefore the longest block for the eyes. At 27,024 cycles it is 76% of the 35,500-cycle interval of a 16-row eye strip at 120 Hz, and the stream strip at 18,464 cycles is 52% of it. The global limits were chosen as the boosted quotas because they are the largest that the engine can grant, so a boosted context is never held back by a quota while it finishes the work that a deadline segment waits for. A deadline segment also waits for a running deadline segment (one whole segment) and, on the scatter unit, for a running deadline scatter job. On the pyramid and depth units it also waits for the reads that a deadline segment of another context made ahead for its next segment, at most 32 reads. A best-effort segment makes no reads ahead once ``o_preempt`` is high, and a segment preempted after it began to read ahead has less work left, those reads included, than the whole segment that its row counts, so the rows are unchanged. A scatter job starts its first row without clearing the rows that a displaced or stopped job left in the ring, so a displacement adds nothing to the term. The one exception is stated under `Scatter jobs`_.

Time from ABORT to STOPPED
~~~~~~~~~~~~~~~~~~~~~~~~~~

A stopped context issues nothing more. Its requests that wait in the engine complete at once without being issued, each unit ends its segment of the context, and the transactions that it issued before the stop complete on AXI and are thrown away (see the command and memory chapters). What is left is the work that the units and the memory already hold, so the context reaches ``STOPPED`` within a bound of the units that hold its work. For a context on unit ``u`` the time from the access phase of the ``ABORT`` write, or from the fault, to the first cycle of ``STOPPED`` is at most

``T(u) = 4 + B(u) + A(u) + L + 8 · (R + W)``

cycles. The 4 cycles are the wait of the command chapter before ``STOPPED``. ``B(u)`` is the unit's row of `Blocking term`_, because a unit lets go of a stopped segment no later than of a boosted segment at its preemption point, and the requests that a boosted holder would still move are dropped instead. ``A(u)`` is the work of other contexts that stands ahead of the stopped context's own in the unit's in-order queues. It is zero except on the warp unit, whose pipeline and strip writer's pixel port are in order. There another context's leftovers drain first, at the global limits when they belong to a blocked best-effort context (it is boosted while the stopped context holds the unit, see `Preemption and priority inheritance`_) and at their own quotas when they belong to a deadline context, so they take at most the warp row of the blocking term again, and the stream-strip row in ASW_MV. The last term is the drain of the transactions in flight. At most ``R`` reads and ``W`` writes of the context are outstanding at the stop, which are its read and write quotas, or the global limits of 32 and 16 where a boost had lifted them. Each completes within the worst memory latency ``L``, and their beats, at most eight a burst, pass one a cycle behind it. A context with work on several units drains them at the same time and takes the largest of their ``T(u)``.

The table gives ``T(u)`` at ``L = 200`` with the global limits, which the checks take because a boost can be up at the stop.

==============  ==============================  ==========  ==========  ==========
Unit            Row of the blocking term        ``B(u)``    ``A(u)``    ``T(u)``
==============  ==============================  ==========  ==========  ==========
warp            warp strip to memory            2,424       2,424       5,436
warp, ASW_MV    warp strip to memory            2,424       18,464      21,476
pyramid         pyramid strip                   27,024      0           27,612
flow            flow block row                  9,824       0           10,412
scatter         last scatter row of a job       6,324       0           6,912
depth           depth block row (D32F)          5,824       0           6,412
==============  ==============================  ==========  ==========  ==========

For example, a best-effort context at the reset quotas of 16 reads and 8 writes that ran only warp strips to memory in ASW_FLOW, and was not boosted at the stop, is ``STOPPED`` within 4 + 2,424 + 2,424 + 200 + 8 · 24 = 5,244 cycles at 200 cycles of latency.

Like the blocking term these are estimates from the queue depths, and they take ``q = 16``, which holds while every deadline context has read and write quotas of at least 16. Where the work ahead belongs to a deadline context with a smaller quota, ``B(u)`` and ``A(u)`` are taken with ``q`` at that quota, and a deadline context with a quota of 0 holds the stopped context for as long as it holds its own unit, until software frees it. A best-effort context that is only slow is not boosted for the stopped context, so its leftovers ahead of the stopped context's beats on the warp unit drain at its own rate, which ``T`` does not cover. A stopped stream strip is not covered either. It is closed with constant colour and offered to the display controller, so its end also waits for a grant of its channel, which the display controller paces.

Bytes past the bucket under a boost
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A boost lets one unit's streams of a best-effort context pass its bucket and quotas. The boosts of a blocked context's leftovers (another context runs on the unit, a stopped context holds it, or the unit gives up the context's own segment) end when the context's draining bit falls or it starts again on the unit, so one of them moves at most what the context left in the unit at its release. A boosted stream strip moves at most the rest of one strip, because a stream strip runs to its end. A boost for a waiting deadline candidate also covers the running segment up to its preemption point, which the ``N`` of the unit's row in `Blocking term`_ bounds. Bursts carry at most 256 bytes, so the bytes that the boosted streams of one context move from one rise of the boost to the next, while its bucket is empty or its quota is full, are at most these:

=========================  ====================================================  ==========  ===========  ===========
Unit                       Work that a boost of leftovers can move               Bursts      Leftovers    Running
                                                                                             (bytes)      segment
                                                                                                          (bytes)
=========================  ====================================================  ==========  ===========  ===========
warp, strips to memory     fills of the row segments held in the pipeline's      132         33,792       33,792
                           queues and the strip writer's 8 bursts
warp, stream strip         the rest of a 16-row strip 2160 wide                  780         199,680      199,680
pyramid                    the reads made ahead for its next strip (a strip's    32          8,192        286,720
                           writes are acknowledged before its release)
flow                       the flow block row of the blocking table              211         54,016       54,016
scatter                    the last scatter row of a job                         93          23,808       23,808
depth                      the depth block row                                   273         69,888       69,888
=========================  ====================================================  ==========  ===========  ===========

The bound holds for each rise of the boost. A context that is suspended and blocked again can pass its bucket again by as much after each suspension, and every such byte is charged to its deficit (see `Charge`_), so the excess costs it turns, not bandwidth of the others. For example, a blocked context whose warp strip is given up while its two earlier strips still wait in the pipeline for their fills moves those fills, and the earlier strips' bursts in the strip writer, past its bucket during the give-up, and the boost ends when they have left, after at most 33,792 bytes.

Scatter jobs
------------

The scatter unit keeps a job's destination ring on chip from row to row, so it runs one job at a time. While a scatter job has rows left and is neither stopped nor ended, the unit is locked to it and only that job is a candidate. A deadline job may displace a best-effort job. The best-effort job then loses the unit at the end of its current row, its rows released so far are still completed, and it restarts from row 0 when it is chosen again. A deadline scatter job therefore waits for at most one whole scatter job, which is 200,000 cycles for a full eye, plus one best-effort row. Deficit round robin charges a best-effort scatter job row by row but only chooses between jobs.

Rows that a stopped or displaced job left in the scatter ring are cleared while the unit has no job, at 68 cycles a ring row. A job waits for this before its first row only when the job started four jobs before it on the unit was stopped or displaced and its rows have not been cleared since, which adds at most 2,380 cycles (35 ring rows). After a block reset the whole ring is cleared in the same way before the first job's first row.

Depth and parallax jobs
-----------------------

A depth job usually runs beside the pyramid and flow jobs of the same frame, and the scatter job that uses its block depth waits for it and for the flow job on the context's fence. The depth unit is scheduled like the other units, earliest deadline first for deadline contexts and on the shared best-effort deficit otherwise, with turns, owed turns, give-up and boosts as stated above. Its preemption and give-up are stated in the depth chapter.

The translation of positional timewarp comes with the scatter job's descriptor, while the warp takes the rotation from the context's homography when each strip starts. The rotation can therefore be fresher than the translation, by the time from the scatter job's start to the warp strip's start. Nothing in the block corrects the difference.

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
a blocked best-effort context drains on a unit       the draining context is boosted until its bit falls or it starts again
while another context's segment runs there, or       on the unit, and a context that is not blocked is not
while a stopped context still holds the unit
new deadline candidate during a refill round         it wins the unit at the next cycle in which the choice is made
charges of one context from several units            summed in the context's byte counter, one charge a cycle
a charge and a refill round for one context          both are applied
give-up count reached while a deadline candidate     ``o_give_up`` is not raised, the context is boosted instead
waits
the given-up segment reaches its preemption point     the unit's release stands as it is (``SEG_DONE`` or suspended at its
as ``o_give_up`` rises                               preemption point), nothing is redone
a request of a segment released ``SEG_DONE``         it is issued and completes as usual, because the unit's discard gate
waits in the engine as ``o_give_up`` rises           holds the give-up back from the engine until it has completed
stop of a context whose segment is being given up    the segment is released ``SEG_STOPPED``
tokens of a context return while it is given up      the give-up goes on
a given-up warp context may write again while        those segments are written first, then the discard starts and the
segments of its earlier strip wait in the strip      strip is released ``SEG_SUSPENDED``
writer
a given-up warp strip was resumed while reads of     those reads are discarded with the strip at once, and their row
its earlier run still wait for tokens                segments are redone
===================================================  ======================================================================

Ports
-----

``asw_sched`` has parameter ``VARIANT`` and the clock and reset. Arrays are packed, index 0 at the least significant end. Arrays of five are indexed by ``unit_e`` (``NUM_UNITS``), the depth unit being unit 4 (``UNIT_DEP``).

=======================  =====  ===========================  ==========================================================
Port                     Dir    Type                         Function
=======================  =====  ===========================  ==========================================================
``i_time``               in     ``time_t``                   time base
``i_job_info``           in     ``job_info_t [5][8]``        offered job per unit and context
``i_ctx_cfg``            in     ``ctx_cfg_t [8]``            active copies (class and weight are used)
``i_drr_quantum``        in     24 bits                      ``DRR_QUANTUM``
``i_flow_quantum``       in     24 bits                      ``FLOW_QUANTUM``
``i_stop``               in     8 bits                       context stopped
``i_ctx_bytes``          in     ``[8][32 bits]``             bytes moved per context, from the AXI engine
``i_stream_grant``       in     4 bits                       per channel, a grant is available
``i_ctx_draining``       in     ``[5][8 bits]``              per unit and context, work left after a release
``i_unit_waiting``       in     ``[5][8 bits]``              per unit and context, a request waits to be issued or is
                                                             held back by the unit
``i_unit_issued``        in     ``[5][8 bits]``              per unit and context, a burst was issued (pulse)
``i_ctx_blocked``        in     8 bits                       per context, bucket at rate 0 and empty or a quota of 0
``i_flow_bytes``         in     ``[8][32 bits]``             bytes moved per context on the flow unit's streams
``i_flow_held``          in     8 bits                       per context, flow writes held (from the flow unit)
``o_cfg_load``           out    8 bits                       load the active copy, one cycle before a start
``o_start_valid``        out    5 bits                       per unit
``i_start_ready``        in     5 bits
``o_start``              out    ``seg_start_t [5]``
``o_preempt``            out    5 bits                       stop at the next preemption point (level)
``o_give_up``            out    5 bits                       give the running segment up now (level)
``o_give_up_ctx``        out    ``[5][8 bits]``              per unit, the context of a raised ``o_give_up``, to the
                                                             AXI engine
``i_release_valid``      in     5 bits
``i_release``            in     ``seg_release_t [5]``
``i_complete_valid``     in     5 bits
``i_complete``           in     ``seg_complete_t [5]``
``o_boost``              out    ``[5][8 bits]``              per unit and context, inherited deadline class of the
                                                             unit's streams, to the AXI engine
``o_job_done_valid``     out    1
``o_job_done``           out    ``job_done_t``
``o_miss_valid``         out    1                            a segment completed late
``o_miss_ctx``           out    ``ctx_t``
``o_unit_busy``          out    8 bits
=======================  =====  ===========================  ==========================================================

While ``i_rst_n`` is low, ``o_start_valid``, ``o_cfg_load``, ``o_preempt``, ``o_give_up``, ``o_boost``, ``o_job_done_valid`` and ``o_miss_valid`` are low from its first cycle, and a reset drops every job, deficit and pending report. A job offered in the first cycle after reset is taken like any other.
