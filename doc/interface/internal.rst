The units talk through the packages ``asw_pkg``, ``asw_axi_pkg`` and ``asw_seg_pkg`` in ``rtl/pkg``. This section fixes the handshakes between them, so that units can be built and tested apart. It is not visible at the block's ports.

Memory request port
-------------------

Every requesting unit has one or more read ports, write ports, or both, on the AXI engine. Each port issues on one stream number, its own except for the depth unit's read port 8, which shares read stream 4 with the pyramid's port 4 (see the memory chapter).

=======================  =====  ====================================================================
Signal                   Dir    Meaning
=======================  =====  ====================================================================
``rd_req_valid/ready``   u→e    read request ``mem_req_t`` (context, address, beats minus one, tag)
``rd_cpl_valid``         e→u    one beat of read completion ``rd_cpl_t``, no ready
``wr_req_valid/ready``   u→e    write request ``mem_req_t``
``wr_beat_valid/ready``  u→e    write data ``wr_beat_t``, len+1 beats after each accepted request
``wr_cpl_valid``         e→u    write completion ``wr_cpl_t``, no ready
=======================  =====  ====================================================================

Every accepted request gets exactly one completion. A read completes with len+1 beats, the last with ``last`` set, or with a single beat with ``last`` set and status ``CPL_ERROR`` or ``CPL_DISCARD`` if it was never issued. A write completes with one ``wr_cpl``. Completions carry the request's tag, and completions of one context on one port return in request order. Read beats of different requests may interleave on one port, so a unit matches beats to requests by tag. Completions arrive three cycles after their AXI response. The order between a never-issued request's completion and earlier completions of the same context is free. A unit must have room for a whole burst before it requests it, because completions cannot be held back, and for a write it must hold the whole burst so that its beats follow without gaps. The engine takes the beats of an accepted write even if it never issues it. Status ``CPL_DISCARD`` marks completions of a stopping context, whose data must be dropped. ``CPL_ERROR`` marks an error response or a window fault.

Segments
--------

The scheduler starts one segment at a time on each of the five units (``unit_e``).

======================  =====  ===================================================================
Signal                  Dir    Meaning
======================  =====  ===================================================================
``start_valid/ready``   s→u    ``seg_start_t``: context, segment index, resume flag and resume point
``preempt``             s→u    level, stop the running segment at its next preemption point
``give_up``             s→u    level, give the running best-effort segment up now and release it ``SEG_SUSPENDED``
                               at its restart point
``release_valid``       u→s    ``seg_release_t``: the unit can take another start; status ``SEG_DONE``,
                               ``SEG_SUSPENDED`` with the resume point, ``SEG_STOPPED`` or ``SEG_ERROR``
``complete_valid``      u→s    ``seg_complete_t``: the segment's writes have all been acknowledged
======================  =====  ===================================================================

A unit that sees ``give_up`` stops making requests for the segment, drops those it has not presented, drains its reads in flight and releases the segment ``SEG_SUSPENDED`` with the restart point that the scheduling chapter gives for it. Writes that it has already requested complete, and the redo writes the same words. A unit honours ``preempt`` only once the running segment has made progress (for the warp unit, one row segment), so every start moves its job forward, and the scheduler drops ``preempt`` in the cycle after it sees the release. For the warp unit the release comes from the warp pipeline and the completion from the strip writer. For the other units both come from the unit. Completions of one context on one unit arrive in the order in which its segments were finished, and completions of different contexts may pass each other. A suspended segment is completed only after it has been resumed and finished. A segment released ``SEG_STOPPED`` or ``SEG_ERROR`` is never completed. The warp pipeline delivers every beat of a strip that it released ``SEG_DONE``, also when its context is stopped. Every strip whose last beat reaches the strip writer is completed exactly once, in order per context, once every burst requested for it has completed: ``SEG_ERROR`` if a burst completed ``CPL_ERROR`` or ``CPL_DISCARD``, otherwise ``SEG_STOPPED`` if pixels were dropped because ``stop`` was high, otherwise ``SEG_DONE``. While ``stop`` of a context is high the writer drops its pixels and requests no new burst for them, and bursts already requested complete normally. The writer takes beats into a two-beat input buffer and applies ``stop`` as a beat leaves it, so a beat taken at the port before ``stop`` rose can still be dropped. No beat of a context reaches the strip writer after its ``stop`` has fallen. To make sure of that, the warp unit reports ``ctx_busy`` for every context that has a beat anywhere between its issue stage and its pixel port, tile cache requests included. The command processor counts a context as held by a unit while this is high, so the context reaches ``STOPPED`` only once its pixels have drained. The flow unit reports ``ctx_busy`` in the same way for every context of which it holds a segment, a read, a write or a gradient command, so a stopped context's flow writes are requested before it can restart. A row whose burst is still open counts as a write of its context. The strip writer drives ``ctx_pending`` (one bit a context), high while it holds a beat in its input buffer, a segment being filled, a closed segment not yet acknowledged or dropped, a burst whose last write beat has not left, or a strip whose last beat has arrived and whose completion has not been sent. It falls at most 3 cycles after the context's last write completion, write beat or strip completion, and an open strip with nothing else held does not keep it high. The writer collects row segments in eight buffers of 256 bytes. A buffer is held from the first beat of a segment until its last write beat has left or the segment is dropped. Every context holds at most six buffers, best-effort contexts (``i_deadline_class`` low) together hold at most five, and one best-effort context holds at most four. A beat that would open a segment beyond any of these limits waits at the head of the input buffer, which takes one more beat before the pixel port stalls. A throttled best-effort context therefore leaves three buffers to the deadline contexts and one to a second best-effort context, and an eye at its write quota leaves two to the other eye. With three or more best-effort contexts that one buffer is shared, so a best-effort context can find none while two others hold five. The context and class are taken when the segment opens. Note that the limits keep a buffer free, not the port, because beats arrive in order: once a throttled best-effort context presents a segment beyond its own four buffers, the beats behind it wait until one of its buffers has been written. The vector scatter drives ``ctx_pending`` (one bit a context), high while a segment record of the context is in use, which is from the cycle after the segment's start until the record retires, while a read request of the context is presented, and while a job of the context has source rows that are not fully requested, which is from the third cycle after its first segment's start until the last burst of its last row is taken or the job is dropped. The bit therefore stays high between the bursts and rows of a job's reads. Records retire in order, each once its segment has been released and every burst of it has been acknowledged or dropped. Every request that the scatter presents on its read or write port is covered by the bit of the request's context in the same cycle. The scheduler keeps a boost for a best-effort context past its release while its work drains from the unit it ran on, as "Preemption and priority inheritance" in the scheduling chapter states, because the leftovers of that context would otherwise wait for tokens ahead of the deadline work. The depth unit drives ``ctx_pending`` (one bit a context), high while it holds anything of that context: a segment, a read or write request presented or in flight, reads made ahead for its next row, or a queued write beat. The core forms the draining bits of each unit from these reports (``ctx_busy`` and ``ctx_pending`` of the warp path, ``ctx_busy`` of the flow unit, ``ctx_pending`` of the scatter and of the depth unit) and from the AXI engine's ``unit_pending`` of that unit, which counts only the unit's own ports. The flow unit's ``ctx_held`` goes to the scheduler, which leaves a best-effort context with its bit high out of the flow unit's choice. The strip writer takes the engine's ``output_eligible``, which follows the warp unit's boost, the flow unit takes ``flow_eligible``, which follows the flow unit's boost, and the command processor takes ``rd_eligible`` and ``wr_eligible``. One cycle before each start the scheduler pulses ``cfg_load`` for the context, so that the register block can load its active copy, and the unit samples the active copy in the cycle of the start handshake.

Jobs and contexts
-----------------

The command processor offers each context's next job for each unit as ``job_info_t`` (valid once the job is decoded, its fence wait is met and its context runs) and the decoded descriptor (``warp_job_t``, ``scatter_job_t``, ``pyramid_job_t``, ``flow_job_t``, ``depth_job_t``), which stays stable while the job runs. When the last segment of a job completes, or its context stops, the scheduler reports ``job_done_t``. ``stop`` (one bit a context) is high from an abort or fault until the context is reset. While it is high, units end segments of that context at once, the scheduler starts none, and the AXI engine completes the context's new requests without issuing them.

Tile cache port
---------------

The warp pipeline sends ``tc_req_t`` (four quads) with a ``TC_USER_W``-bit payload, and the tile cache returns the sixteen texels of those quads with the same payload, in request order, on a valid and ready pair. Requests of a stopped context still get a response, with undefined texels, so the pipeline drains in order. ``invalidate_valid`` with a context drops that context's lines. It is sent at the start of a job's first strip and when the context stops. A request accepted in the cycle of an invalidate, or later, never hits a line whose fill was requested before the invalidate, while earlier requests may see either the old or the new data. A line whose fill ends with an error or discard stops hitting at most 22 cycles after the fill's last beat.

Pixel port
----------

The warp pipeline passes ``pixel_beat_t`` (four pixels, their position, strip index, and the last-of-row-segment and last-of-strip marks) to the strip writer, or in ASW_MV to the stream path, on a valid and ready pair. The core sends a beat to the stream path when the job of the beat's context has its stream target set. The warp unit's completions come from both, and a completion of the stream path waits in a queue of four for a cycle in which the strip writer sends none. A stream strip's ``SEG_STOPPED`` completion can pass an earlier strip's ``SEG_DONE`` completion of the same context (see `Stream output`_).

Gradient command port
---------------------

The flow solver (``asw_flow``) drives the gradient unit (``asw_grad``) with one ordered stream of ``grad_cmd_t`` commands on a valid and ready pair, and takes ``grad_result_t`` results back on another, both from ``asw_flow_pkg``.

A command with ``row`` set opens a block row: context, the level bases of I and J, the level's pitch, width and height, and the block row. J cache lines carry the context of the row command that filled them, and a row command hits only lines of its own context. ``invalidate`` on a row command drops every line of its context and no other. The solver sets it on the first row of each level, which also covers the first row of each job, because a new level reads another J surface and a new job may find a new frame rendered into the same buffers. A command with ``row`` clear is one block iteration of the row opened last: the block column, the block's current vector (1/32 level pixel) and a ``GRAD_USER_W``-bit payload. The unit answers every block iteration with exactly one result, in command order, carrying ``Gxx``, ``Gxy``, ``Gyy``, ``bx`` and ``by`` as the Flow section defines them and the payload. Row commands get no result. A row may be swept any number of times, and the next row command may follow at once, so the unit can load the next row's I rows while it finishes the last sweep.

``i_stop`` (one bit a context) drops every queued and unfinished command of a stopped context without a result. ``o_idle`` is high when the unit holds no command and has no read outstanding. The unit reads I rows on read stream 5 and J tiles on read stream 6.

Module ports
------------

==================  ===========================================================================================
Module              Ports beyond clock and reset
==================  ===========================================================================================
``asw_cmd``         APB, ``o_irq``, read port (stream 0), write port (stream 0), ``i_rd_eligible``,
                    ``i_wr_eligible``, ``i_fault_valid``/``i_fault``, ``i_ctx_idle``, ``i_protocol_error``,
                    ``o_ctx_cfg``, ``o_stop``, ``o_be_read_cap``, ``o_be_write_cap``, ``o_drr_quantum``,
                    ``o_stream_watchdog``, ``o_flow_quantum``, ``i_cfg_load``, ``o_job_info``, ``o_warp_job``, ``o_scatter_job``,
                    ``o_pyramid_job``, ``o_flow_job``, ``o_depth_job``, ``i_job_done_valid``/``i_job_done``,
                    ``i_unit_busy``, ``i_miss_valid``/``i_miss_ctx``, ``i_stream_watchdog_event``,
                    ``i_count_valid``/``i_count_ctx``/``i_count_saturated``/``i_count_near``
``asw_axi_engine``  read ports ``[NUM_RD_PORTS]``, write ports ``[NUM_WR_STREAMS]``, ``i_ctx_cfg``,
                    ``i_be_read_cap``, ``i_be_write_cap``, ``i_drr_quantum``, ``i_boost``, ``i_stop``,
                    ``o_rd_eligible``, ``o_wr_eligible``, ``o_output_eligible``, ``o_flow_eligible``,
                    ``o_ctx_idle``, ``o_unit_pending``, ``o_fault_valid``/``o_fault``, ``o_protocol_error``, ``o_ctx_bytes``,
                    ``o_flow_bytes``, ``i_give_up``, ``o_unit_waiting``, ``o_unit_issued``, ``o_ctx_blocked``,
                    AXI4 manager
``asw_sched``       ``i_time``, ``i_job_info``, ``i_ctx_cfg``, ``i_drr_quantum``, ``i_flow_quantum``, ``i_stop``,
                    ``i_ctx_bytes``, ``i_flow_bytes``, ``i_unit_waiting``, ``i_unit_issued``, ``i_ctx_blocked``,
                    ``o_cfg_load``, segment ports ``[NUM_UNITS]``, ``o_give_up``, ``o_give_up_ctx``, ``o_boost``, ``o_job_done_valid``/``o_job_done``,
                    ``o_miss_valid``/``o_miss_ctx``, ``o_unit_busy``, ``i_ctx_draining``, ``i_flow_held``,
                    ``i_stream_grant``
``asw_warp``        segment port, ``i_warp_job``, ``i_ctx_cfg``, ``i_stop``, tile cache port (requester),
                    read port (stream 2), pixel port (source), ``o_ctx_busy``, ``o_discard_ready``,
                    ``o_give_up_valid``/``o_give_up_ctx``/``o_give_up_strip``,
                    ``i_restart_valid``/``i_restart_point``, ``i_input_held``
``asw_tc``          tile cache port (server), ``i_stop``, read port (stream 1)
``asw_out_strip``   pixel port (sink), ``i_warp_job``, ``i_stop``, ``i_deadline_class``, ``i_wr_eligible``,
                    write port (stream 1), segment completion, ``o_ctx_pending``, ``o_ctx_stalled``,
                    ``i_give_up_valid``/``i_give_up_ctx``/``i_give_up_strip``,
                    ``o_restart_valid``/``o_restart_point``, ``o_input_held``
``asw_out_stream``  grant handshake, ``o_stream_grant``, the warp unit's ``i_start_valid``, ``i_start_ready``
                    and ``i_start``, ``i_warp_job``, ``i_stop``, pixel port (sink), header port, AXI4-Stream,
                    ``i_other_complete``, segment completion, ``o_ctx_busy``, ``i_watchdog``,
                    ``o_watchdog_event``
``asw_flow``        segment port, ``i_flow_job``, ``i_ctx_cfg``, ``i_stop``, gradient command port (requester),
                    ``i_grad_idle``, read port (stream 7), write port (stream 4), ``i_wr_eligible``,
                    ``o_ctx_busy``, ``o_ctx_held``
``asw_grad``        ``i_cmd_valid``/``o_cmd_ready``/``i_cmd`` (``grad_cmd_t``), ``o_result_valid``/
                    ``i_result_ready``/``o_result`` (``grad_result_t``), ``i_stop``, ``o_idle``, read port
                    (stream 5, prefix ``irow``), read port (stream 6, prefix ``jtile``)
``asw_pyr``         segment port with release and completion, ``i_pyramid_job``, ``i_stop``, read port
                    (port 4, stream 4), write port (stream 3)
``asw_dep``         segment port with release and completion, ``i_depth_job``, ``i_stop``, read port
                    (port 8, stream 4), write port (stream 5), ``o_ctx_pending``
``asw_scat``        segment port with release and completion, ``i_scatter_job``, ``i_stop``, read port
                    (stream 3), write port (stream 2), ``o_ctx_pending``, ``o_discard_ready``,
                    ``o_count_valid``/``o_count_ctx``/``o_count_saturated``/``o_count_near``
==================  ===========================================================================================

Arrays indexed by context, unit or stream are packed arrays on the ports, index 0 at the least significant end. Port names follow the signal names above with ``i_`` or ``o_`` and, on a unit with several ports, a prefix (``i_tc_rsp_valid``).

``asw_dep`` has exactly the ports of ``asw_pyr``, with ``input depth_job_t [NUM_CTX-1:0] i_depth_job`` in place of ``i_pyramid_job`` and with ``output logic [NUM_CTX-1:0] o_ctx_pending`` added. The scatter's count port is ``o_count_valid`` (one cycle, once for each job with parallax enabled whose last segment completes ``SEG_DONE``, in the cycle of that completion), ``o_count_ctx`` (``ctx_t``), ``o_count_saturated[31:0]`` and ``o_count_near[31:0]``. The command processor adds the counts to the context's registers as the command chapter states.

Common modules
--------------

=================  ==========================================================================================
Module             Parameters and ports
=================  ==========================================================================================
``asw_fifo``       ``WIDTH``, ``DEPTH`` (flops). ``i_flush``, ``i_in_valid``, ``o_in_ready``, ``i_in_data``,
                   ``o_out_valid``, ``i_out_ready``, ``o_out_data``, ``o_count``. Show-ahead.
``asw_fifo_ram``   as ``asw_fifo``, storage in ``asw_ram_1r1w``, for deep FIFOs. Show-ahead, full throughput.
``asw_skid``       ``WIDTH``. ``i_in_valid``, ``o_in_ready``, ``i_in_data``, ``o_out_valid``, ``i_out_ready``,
                   ``o_out_data``. Registered ready, full throughput.
``asw_rr_arb``     ``N``. ``i_request[N]``, ``i_advance``, ``o_grant[N]`` (one-hot, combinational),
                   ``o_grant_index``. Priority rotates past the granted requester when ``i_advance`` is high.
``asw_ram_1p``     ``WORDS``, ``WIDTH``. ``i_enable``, ``i_write``, ``i_address``, ``i_write_data``,
                   ``o_read_data`` (one cycle after a read, held until the next read).
``asw_ram_1r1w``   ``WORDS``, ``WIDTH``. ``i_read_enable``, ``i_read_address``, ``o_read_data`` (one cycle, held until the next read),
                   ``i_write_enable``, ``i_write_address``, ``i_write_data``. A read of the address being
                   written in the same cycle is not allowed.
``asw_recip``      ``USER_W``. ``i_advance`` (whole pipeline moves when high), ``i_valid``, ``i_mantissa[23:0]``
                   (bit 23 set), ``i_user``, ``o_valid``, ``o_reciprocal[24:0]``, ``o_user``; fixed latency
                   ``asw_recip_pkg::LATENCY`` in advancing cycles; arithmetic as under `Reciprocal`_.
=================  ==========================================================================================
