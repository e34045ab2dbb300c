The command processor keeps at most one descriptor of each context between memory and the job slots. It reads the descriptor at ``RING_HEAD``, decodes and checks it, and moves it into the job slot of its unit. There is one job slot for each context and unit (pyramid, flow, scatter, warp, depth), 40 in all, so a context can have five jobs decoded at once, one on each unit.

Context states
--------------

=============  ==================================================================================
State          Meaning and exit
=============  ==================================================================================
``IDLE``       ``ENABLE`` is clear and the context has nothing queued, running or outstanding. Setting
               ``ENABLE`` moves it to ``RUN``.
``RUN``        ``ENABLE`` is set, or is clear while work is still queued, running or outstanding. The
               state returns to ``IDLE`` once ``ENABLE`` is clear and all of that has finished.
``STOPPING``   Entered on ``ABORT`` (from ``IDLE`` or ``RUN``) or on a fault. Left for ``STOPPED``
               once the conditions under `Stopping`_ hold.
``STOPPED``    Left only by ``RESET``, which gives ``IDLE``.
=============  ==================================================================================

A context is active when its state is ``RUN``, its ``ENABLE`` is set and the global ``CONTROL.ENABLE`` is set. Clearing either enable pauses the context: no descriptor read is started and no new job is offered to the scheduler. A read requested before the write, at most one a context, can still be issued. It waits at the AXI engine like any other read, and with its context's limits open and no other read ahead of it, it is valid on ``AR`` at most 5 cycles after the access phase of the write (9 for a best-effort context). A job that has already been offered stays offered until it is reported done, because the scheduler takes an offer as fixed, so it can still start and run to its end. Reads already issued are decoded, and signals and fence writes go on. Jobs that were not offered yet are offered once the context is active again. A paused context that still holds jobs stays in ``RUN``, so ``RESET`` is refused, and software drops those jobs with ``ABORT`` first.

``STATUS`` bit 8 is set while the context has a descriptor read in flight or a descriptor waiting for decode, a job in a slot, a signal not yet retired, a fence write not yet acknowledged, or a unit that holds one of its segments. The global ``STATUS.IDLE`` is set when no context has any of these and every context has nothing outstanding on AXI.

Fetch and decode
----------------

A context requests a descriptor read when it is active, ``RING_HEAD`` differs from ``RING_TAIL`` and it has no descriptor in flight or waiting for decode. The read is one request of four beats (len 3) at ``RING_BASE + RING_HEAD · 128`` on read stream 0. Only contexts whose ``rd_eligible`` bit from the AXI engine was high in the cycle before are presented, because the command processor registers the bits before its arbiter. Among them the port is given round robin, and the priority moves past a context when its request is accepted. A request that has not been accepted is withdrawn, or replaced by another context's, in the cycle after its context's eligibility drops, or in the cycle in which the context stops, so an ineligible context does not hold the port. A request accepted just before its context's eligibility drops can still reach the head of the engine's port, and the engine then bounces it (see the memory chapter). A descriptor read that completes with ``CPL_DISCARD`` while its context is not stopping was bounced. ``RING_HEAD`` stays where it was, and the same read is requested again under the rules above. Fence writes on write stream 0 follow the same rules with ``wr_eligible``, and a bounced fence write stays at the head of its context's queue and is requested again.

When all four beats of a descriptor have arrived, it waits for the job slot of its type's unit. Descriptors whose slot is free are decoded one at a time, round robin among contexts. A descriptor whose type is unknown or not built does not wait for a slot, but one that fails another check of `Malformed descriptors`_ (below) faults only once its slot is free. Decoding takes about twenty cycles. In the cycle in which the job is written into its slot, ``RING_HEAD`` advances by one modulo the ring size, and the next descriptor read of that context can then be requested. Words that the descriptor tables do not list for the job's type are read but not used, and so are bits that they do not list.

============================================================  ================================
Item                                                          Value
============================================================  ================================
Descriptor reads in flight, per context                       at most 1
Descriptors fetched ahead of the job slots, per context       at most 1 (in flight or waiting)
Jobs decoded and not finished, per context                    at most 5, one a unit
Descriptor reads in flight, all contexts                      at most 8
Fence writes in flight, per context                           at most 1
Retired signals waiting for their fence write, per context    at most 2
============================================================  ================================

Because decode is in ring order, a descriptor whose slot is occupied holds back every descriptor behind it in its ring, also those for other units. A job must therefore not wait for a fence value that only a later descriptor of its own context signals when a descriptor for an occupied slot lies between them, because the context then never makes progress.

The block does not detect such a hang. Software sees it as a context whose ``FENCE`` stops moving while ``STATUS`` bit 8 stays set, and recovers it as it would a faulted context: it writes ``ABORT``, waits for ``EVENT.STOPPED``, writes ``RESET`` and then restarts the ring. Because ``RESET`` clears ``RING_HEAD``, ``RING_TAIL``, ``FENCE`` and ``ENABLE``, the new descriptors are written from ring index 0, their fence waits count from 0, and the context is enabled again before its doorbell. The other contexts keep running throughout. The cases ``fence_hang_abort`` and ``fence_hang_reset`` run this sequence while the eyes and a best-effort context run beside the hung one.

Each slot offers its job to the scheduler as ``job_info_t``. ``valid`` rises once the context is active and the job's fence wait is met (or ``WAIT`` is clear), and then stays high until the job is reported done or the context stops. The wait is checked against ``FENCE`` every cycle and is met from at most two cycles after ``FENCE`` reaches the value. Once met, it stays met for that job. The decoded job and its ``job_info_t`` do not change until the slot is freed. ``valid`` falls in the cycle after the ``job_done`` report of the job, and the next job of that slot is offered no earlier than one decode later, so the scheduler never sees two jobs back to back without ``valid`` low between them.

The ``num_segments`` field of ``job_info_t`` is computed during decode, without a divider:

=========  ====================================================  ==================================================
Job        ``num_segments``                                      Example
=========  ====================================================  ==================================================
warp       ``ceil(height / strip rows)``                         height 136, strip rows 32: 5
scatter    field height in blocks                                270 blocks: 270
pyramid    sum over levels 0 to last of ``ceil(H / 2^(l+4))``    H 2160, last level 3: 135 + 68 + 34 + 17 = 254
flow       sum over levels 0 to top of ``ceil(H / 2^(l+2))``     H 1080, top level 3: 270 + 135 + 68 + 34 = 507
depth      ``ceil(height / 8)``                                  height 2160: 270
=========  ====================================================  ==================================================

Here H is the height in the descriptor (the full-resolution frame for a pyramid job, level 0 for a flow job). ``deadline`` and ``strip_interval`` are copied from words 2 to 4, and ``to_stream`` and ``channel`` from word 9 of a warp job (zero for other jobs). A depth job is decoded into ``depth_job_t`` and offered on the depth unit's slot.

Completion, signals and fence write-back
----------------------------------------

The scheduler reports each finished job with ``job_done``, at most one a cycle, so two units that finish jobs of one context together are reported in two cycles, in an order the scheduler chooses. A job without ``SIGNAL`` frees its slot in the next cycle. A job with ``SIGNAL`` keeps its slot until its signal retires. Signals retire in ring order, at most one a cycle for each context: the oldest signalling job retires once it has finished, then ``FENCE`` increments, its slot is freed, and a fence write is queued with the new value. A retire waits while two fence writes of its context are already queued.

The fence write is one request with len 0 at ``FENCE_ADDR`` (bits 39:5 for the 32-byte beat), and one beat with the value in the 32-bit lane ``FENCE_ADDR[4:2]`` and a strobe of four bytes there. Fence writes of a context are issued in retire order, one at a time. When a write completes with status OK and its descriptor had ``IRQ`` set, ``EVENT.FENCE`` is set. The order seen by software is therefore: ``FENCE`` increments, waiting jobs become eligible, the value reaches memory, and then ``EVENT.FENCE`` and the interrupt follow.

A job reported with ``error`` set frees its slot and its signal is dropped without incrementing ``FENCE``. Its context is stopping by then or soon after, because an error always comes with a fault.

Malformed descriptors
---------------------

The checks of the table under `Descriptors`_ are applied to the surfaces that the job uses. The vector field of a warp job with zero field set, its output surface when it targets the stream, the block depth surface of a scatter job without depth enable, and the source field of a scatter job with parallax enabled and motion disabled are not checked. A depth job is legal in both variants. When several checks fail, the cause is the first of ``DESC_TYPE``, ``DESC_ALIGN`` and ``DESC_SIZE``. A pyramid or flow job in ASW_MV and a stream target in ASW_FLOW also give ``DESC_TYPE``, because those variants do not carry the unit.

The minimum pitches, with W the width and BW the width in blocks, are:

=========  =========================================  ===========================
Job        Surface (pitch word)                        Minimum pitch in bytes
=========  =========================================  ===========================
warp       source (12)                                 ``ceil(W / 8) · 256``
warp       vector field (15)                           ``ceil(W / 8) · 4``
warp       output (18)                                 ``W · 4``
scatter    source (12), destination (18)               ``BW · 4``
scatter    block depth (15)                            ``BW · 2``
depth      depth surface (12), D16                     ``ceil(W / 8) · 128``
depth      depth surface (12), D32F                    ``ceil(W / 8) · 256``
depth      block depth (15)                            ``ceil(W / 8) · 2``
pyramid    source (12)                                 ``ceil(W / 8) · 256``
flow       output field (18)                           ``ceil(W / 4) · 4``
=========  =========================================  ===========================

A malformed descriptor faults its context with ``FAULT_ADDR`` set to the descriptor's address, and ``RING_HEAD`` stays at the faulting descriptor so that software can find it. A read error on a descriptor is reported by the AXI engine (``WINDOW_RD`` or ``RESP_RD``), and ``RING_HEAD`` also stays at that descriptor.

Stopping
--------

When a context enters ``STOPPING``, its jobs in slots are dropped (``valid`` falls at once), the descriptor waiting for decode is dropped, retired signals whose fence write has not been requested are dropped, and ``stop`` rises for the scheduler, the units and the AXI engine. ``RING_HEAD`` then points at the first descriptor that was not decoded. ``FENCE`` keeps the value of the signals that retired before the stop. A descriptor read or fence write that is in flight completes through the AXI engine and is thrown away, and ``EVENT.FENCE`` is not set for it. The fence value may or may not have reached memory.

The context becomes ``STOPPED``, and ``EVENT.STOPPED`` is set, in the first cycle at least four cycles after the stop in which all of these hold: the AXI engine reports the context idle (``ctx_idle``), the scheduler reports no unit busy for it (``unit_busy`` low), and the command processor has no descriptor read or fence write of the context outstanding. The scheduler must keep ``unit_busy`` high until it has sent every ``job_done`` of the context, because reports of a context that is stopping or stopped are ignored.

The first fault since the last context reset or block reset, from the AXI engine or from decode, is recorded in ``FAULT_CAUSE`` and ``FAULT_ADDR``, and sets ``EVENT.FAULT``. Later faults are not recorded and set no event, but a fault that arrives while the context is stopping after an ``ABORT`` is recorded if it is the first. ``MISS_COUNT`` counts every ``miss`` report of the context and saturates at 0xFFFF_FFFF, and each report sets ``EVENT.MISS``.

The scatter reports the parallax counts of each job once, on ``count_valid`` with the context and the job's two 32-bit counts, in the cycle in which it sends the completion of the job's last segment with ``SEG_DONE``. The command processor adds them to ``PARALLAX_SATURATED`` and ``PARALLAX_NEAR`` of that context in the next cycle, modulo 2^32, unless the context is ``STOPPING`` or ``STOPPED``.

When things meet
----------------

=================================================================  ===============================================================
Case                                                               Outcome
=================================================================  ===============================================================
A doorbell write in the cycle in which a fetch of the context      The fetch uses the old ``RING_TAIL``, the new tail is seen from
is chosen                                                          the next cycle.
A ``RING_TAIL`` write while the context is ``STOPPING`` or         Stored, but nothing is fetched. ``RESET`` then clears it.
``STOPPED``
``ABORT`` while a descriptor read is in flight                     The beats are dropped as they arrive, the descriptor is never
                                                                   decoded, and ``RING_HEAD`` stays at it.
``ABORT`` while a fence write is in flight or waiting for its      An accepted write completes and is ignored. A write that was
request to be accepted                                             presented but not accepted is withdrawn.
``ABORT`` in the cycle in which a job is written into its slot     The job is written and ``RING_HEAD`` advances, then the job is
                                                                   dropped by the stop in the next cycle.
``ABORT`` and a fault in one cycle, or a fault during              The fault is recorded if it is the first, and ``EVENT.FAULT`` is
``STOPPING`` after an ``ABORT``                                    set. The stop itself happens once.
A fault from the AXI engine and a decode fault of one context      The AXI engine's fault is recorded.
in one cycle
``ABORT`` in ``STOPPING`` or ``STOPPED``                           No effect.
``RESET`` followed by a doorbell                                   ``RESET`` clears ``ENABLE``, so the new ``RING_TAIL`` is stored
                                                                   and the fetch starts when ``ENABLE`` is set. A write with
                                                                   ``RESET`` set does nothing else, whatever its other bits.
``COMMIT`` written in the cycle in which ``cfg_load`` of the       That cycle loads only a commit that was already pending. The
context arrives or its commit wait ends                            flag is set after it, and a new 1,024-cycle wait starts.
``COMMIT`` written while a commit is pending                       The flag stays set, and the wait goes on from the first
                                                                   ``COMMIT``. Its load takes the shadow writes of both.
``cfg_load`` of the context in the cycle in which its commit       One load.
wait ends
A shadow write in the cycle in which a load takes a pending        The active copy gets the value from before the write, and the
commit (``cfg_load`` or the end of the wait)                       write waits for the next ``COMMIT``.
``ABORT`` or a fault while a commit is pending                     The wait goes on, and the commit is loaded at its end unless a
                                                                   ``RESET`` loads the active copy first.
Two units finish jobs of one context in one cycle                  ``job_done`` reports them in two cycles. Signals still retire in
                                                                   ring order.
A W1C write clears a bit of ``EVENT`` or ``IRQ_STATUS`` in the     The new event wins and the bit stays set.
cycle in which the event sets it
An APB access in the first cycle after a block reset               The setup phase can be in that cycle, and the access completes
                                                                   in the next with zero wait states. Reads return reset values.
An APB access right after a ``RESET`` write                        Reads return the values after the reset.
=================================================================  ===============================================================

The register block decodes an APB access in its setup phase and performs it in the access phase, so a read returns the value that the register held in the setup cycle. ``o_irq`` follows ``IRQ_STATUS & IRQ_ENABLE`` one cycle later.
