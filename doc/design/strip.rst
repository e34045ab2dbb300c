============
Strip writer
============

The strip writer (``asw_out_strip``) takes the warp's pixel beats and writes them to the output surface of their context. Each row segment of 64 pixels is collected in a buffer of 256 bytes and written as one burst, and a strip is completed once every burst of it has completed. The rules at its ports (buffer limits, ``ctx_pending``, completion order and status) are those of "Segments" under "Internal interfaces" in the interface specification.

=========================  ====================================================================
Module                     Job
=========================  ====================================================================
``asw_out_strip``          strip tracker, pending contexts, reset gating of the outputs
``asw_out_pixel_input``    pixel port, two-beat input buffer, beats held per context
``asw_out_strip_fill``     buffer pool, segment fill, buffer limits, RAM writes
``asw_out_strip_address``  burst address in three stages
``asw_out_strip_issue``    arbiter, write requests and tag slots, completions
``asw_out_strip_list``     buffer lists, cut of a given-up or dropped strip
``asw_out_strip_redo``     restart and redo points, tail drop of a suspended strip,
                           discard readiness
``asw_out_strip_send``     buffer RAM, beat sender
``asw_out_tracker``        strip records, in-order strip completion
=========================  ====================================================================

The pixel port ends in an ``asw_skid`` (``asw_out_pixel_input``), so ``o_pixel_ready`` comes straight from a register. The buffer limits and the record room depend on the beat's context, so a ready taken from them would follow the pixel input through several levels of logic, which does not fit the slow corner. The fill side sees the beat from the buffer's output register and can still take one every cycle. We count the beats of each context in the buffer and add them to ``ctx_pending``, and ``stop`` is applied as a beat leaves the buffer, so a beat taken at the port just before its context stopped can still be dropped.

Collecting segments
===================

The fill side keeps one buffer taken from the pool (the lowest-numbered free one) ahead of the next segment. Two pixel beats (four pixels each) make one 256-bit RAM word, and the eight lane-valid bits of the word are stored beside it as the write strobes, so the RAM (``asw_ram_1r1w``) has 64 words of 264 bits. When a segment closes, the next buffer is taken in the same cycle, so the first beat of the next segment can follow at once while any buffer is free.

The buffer limits are counted from a context and class kept per buffer, taken from the segment's first beat. They are looked up with the context of the beat at the head of the input buffer, so they hold back only a valid beat that would open a new segment.

Issuing bursts
==============

A closed segment gets its burst address in three stages (``asw_out_strip_address``), because the row times the pitch is split into two 12x16 partial products. It then joins its context's list of buffers, in close order. An ``asw_rr_arb`` picks among the contexts with a listed buffer whose write eligibility is high, or whose ``stop`` is high, in which case the head segment is dropped instead of requested. A burst takes the lowest free of 16 tag slots, which hold its context and strip record until its write completion.

The beat sender (``asw_out_strip_send``) reads a burst's words one a cycle into a three-entry queue while it has room, and releases the buffer with the last read. A FIFO of burst contexts, counted per context, keeps ``ctx_pending`` high until the last beat has left, because a discard completion can arrive before the beats of its burst. Completions reach the tracker one cycle after the write port, and so do the segments dropped for a stop, a cut or a give-up at the end of the address stages. The tracker therefore holds a dropped segment in its count one cycle longer, which keeps ``ctx_pending`` high for that cycle and never lets a strip complete early.

A context's ``o_ctx_stalled`` bit is high, one cycle late, while its list holds a segment and its write eligibility is low and it is not stopped, so the scheduler can count the stall toward a give-up.

Giving up a strip
=================

The warp and the writer meet on these ports, and the scheduler reads ``o_ctx_stalled``.

=====================  =====  ==============================================================================
Port                   Dir    Meaning
=====================  =====  ==============================================================================
``i_give_up_valid``    in     the strip ``i_give_up_strip`` of ``i_give_up_ctx`` is given up, until its release
``o_restart_valid``    out    ``o_restart_point`` is final
``o_restart_point``    out    row segments of the strip requested so far, the restart point
``o_input_held``       out    per context, the input buffer may hold a beat of the context
``o_ctx_stalled``      out    per context, a closed segment waits for the context's write eligibility
``o_discard_ready``    out    per context, the engine may discard the context's output bursts
``i_suspended``        in     per context, the warp released a strip of the context ``SEG_SUSPENDED``
``i_suspended_strip``  in     per context, the index of that strip
``i_run_start_valid``  in     a warp start of ``i_run_start_ctx``, which ends a tail drop
``o_redo_valid``       out    per context, the tail of strip ``o_redo_strip`` is being dropped
``o_redo_point``       out    per context, the first segment of that strip that has not been written
``o_redo_busy``        out    per context, a burst of that strip is still outstanding
=====================  =====  ==============================================================================

The warp names a given-up strip with ``i_give_up_valid``, ``i_give_up_ctx`` and ``i_give_up_strip`` until it releases the strip. While these are high the writer drops every beat of that strip as it leaves the input buffer, without a buffer and without touching the strip record, and abandons the strip's open segment. The context's other strips are not affected.

The closed segments of the strip that have not been requested are dropped as well. They are always the last entries of the context's list, because the strip's beats arrive after those of its earlier strips, so we cut them off in one cycle. The new tail is the listed entry whose successor is the first of them, their buffers return to the pool, and the tracker takes their count off the strip record. The cut is made in the second cycle of the give-up from a register that holds the give-up's context and strip, because comparing the give-up port with every listed segment and counting the matches did not fit the slow corner on the way to the tracker. The context takes no pick in the first cycle of the give-up or in the cycle of the cut, so the cut drops exactly the segments that were listed when the give-up rose. A segment of the strip that is still in the three address stages is dropped as it comes out of them instead of being listed, and in the cycle of the cut this also holds for a give-up that has already fallen.

For each context we count the segments of its current strip that have been requested, and a strip's segments are requested in walk order from its first one. The count taken in the first cycle of the give-up is therefore the first row segment that the writer has not requested, which the specification makes the restart point. It goes back on ``o_restart_point`` with ``o_restart_valid``, which rises 4 cycles after the give-up so that no segment closed before it is still in the address stages. ``o_input_held`` is registered from the beats in the input buffer and those taken at the port, so it is high whenever the buffer holds a beat of the context, and the warp releases the strip only once the context's bit is low. The count follows the request register, one cycle after the pick, and it is read in the second cycle of the give-up, because the pick in the cycle before the give-up is counted only then. The count restarts at the first request of another strip, and it is forgotten after a strip's last segment is requested and while the context is stopped.

For example, a strip of 16 segments whose first 9 have been requested, with segments 9 to 11 listed and segment 12 half filled, is given up. Segments 9 to 11 return their buffers and leave the record's count, segment 12 is abandoned, the beats still arriving are dropped, and the restart point is 9. Segments 0 to 8 complete as usual, and the strip completes once the redo has delivered segments 9 to 15 and their bursts have completed.

Bursts already requested can still wait in the engine. We present a context's burst only while its eligibility is high, but a bucket or quota committed in the next few cycles leaves the burst at the head of the output port, where it holds its buffer and blocks every other context's writes. The engine therefore discards the given-up context's requests on the output stream too, and we treat a ``CPL_DISCARD`` completion of the given-up strip as a dropped segment rather than a failure. Each tag slot keeps the strip and the segment index of its burst, so the restart point and the requested count move back to the first discarded segment, and ``o_restart_valid`` waits until no burst of the strip is outstanding. A discard must never meet a burst of one of the context's earlier strips, because those are not redone. ``o_discard_ready[c]`` is high only while no such burst is in the engine, and the core ANDs it into the give-up that it passes to the engine. For example, if segments 9 and 10 were requested one cycle before the bucket went to 0, the restart point is first 11 and then 9 once both have come back discarded.

The context takes no pick while its ``o_discard_ready`` bit is high, or in the first cycle of its give-up, before the cut. Segments of its earlier strips that are still listed are requested during the give-up as usual while the context is eligible, and the bit stays low until none is listed. Holding them for the whole give-up would hang it. Once the context holds its four buffers, the rest of the earlier strip waits at the pixel port, and the warp releases the given-up strip only after those beats have left. A pick of the context is counted as listed in its own cycle, and its burst holds a tag slot from the next, so the bit never rises while the burst reaches the port. For example, a context at a write quota of 0 holds four closed segments of strip 0, with the rest of strip 0 and the start of strip 1 in the pipeline, and strip 1 is given up. When the quota returns, the four segments and the rest of strip 0 are written, the beats of strip 1 are dropped as they arrive, the bit rises once the last burst of strip 0 has completed, and the warp releases strip 1 with restart point 0.

A strip that the warp suspended at a turn end can have beats left in the pipeline. If its context then loses its write eligibility, those beats reach the head of our input buffer once the context's buffers are full and wait there in front of every other context's beats, including those of a given-up strip that must drain before its release. The issue stage counts the cycles in which the head beat waits, its best-effort context is not eligible and not stopped, and the warp reports the beat's strip as suspended (``i_suspended``, ``i_suspended_strip``). After 1,024 such cycles we drop the strip's tail in the same way as a give-up: its listed segments are cut, its beats are dropped as they leave the input buffer, the engine discards the context's reads and bursts (``o_redo_valid`` joins the give-up in the core), and the first segment that we have not written becomes the redo point. The warp resumes the strip from ``o_redo_point`` instead of the scheduler's resume point, once none of its beats is left and ``o_redo_busy`` shows that none of its bursts is outstanding, and its start ends the drop.

Verification
============

``tb_asw_out_strip`` (``out_strip``) drives the pixel port from several contexts and answers the write port with latency, backpressure, discard and error completions, and checks every byte against its own expectation. Its model takes a beat as kept or dropped where the beat leaves the input buffer, which it reads from the fill side's handshake, and checks that the beat left the buffer unchanged and in order. The test ``out_strip_give_up`` (the same testbench with ``+test=give_up``) gives up a best-effort strip whose context is not eligible and whose earlier strip still has segments waiting, checks that a deadline context behind it streams, and redoes the strip once writes resume. A second context is given up the same way and boosted in the middle of its give-up, so its first strip's waiting segments are written while none of the second strip's is. A third context holds more closed segments of its first strip than it may hold buffers, so that strip's later beats wait at the pixel port in front of the given-up strip's, and it becomes eligible again one cycle into the give-up. The first strip's segments must then be written during the give-up, so that its beats leave the pixel port and the give-up settles. While a give-up lasts, the testbench fails if ``o_discard_ready`` of the context is high while a burst of one of its earlier strips is at the write port or outstanding. It then gives up an eligible context's strip four times in mid-strip, checks each restart point against the requests it has seen, and redoes the strip, and it stops a context during a give-up. In every case each pixel must be written exactly once with its value, so a beat kept after the give-up, which the testbench sends with its pixels inverted, fails the test. The test ``out_strip_stop_at_give_up`` (``+test=stop_at_give_up``) stops a best-effort context in the first cycle of its give-up, as the warp does when the context stops, so the give-up falls in the cycle of the registered cut. The context is held from writing with segments of its first strip and of the given-up strip listed, and over 20 runs the give-up rises 0 to 4 cycles after one of the given-up strip's segments has closed. A deadline context streams beside it and must be written exactly once, the stopped context must request nothing after its stop, and its job is run again after its reset. The testbench counts the cuts that take segments, that keep an earlier strip's, and that meet a segment leaving the address stages, and fails if any kind is missing. Note that a stopped context's segments are dropped at the head of its list anyway, so a cut that was skipped in that cycle would not show at the ports, and only that count and the assertions on buffer releases catch it. The assertions sit with the state they check. Two inputs of ``asw_out_strip_issue`` and ``asw_out_strip_list``, ``i_buffer_free`` and ``i_ctx_pending``, and ``i_ctx_pending`` of ``asw_out_strip_address`` are read only by their assertions, so they go unused in synthesis.

Limitations
===========

* Only the tail of a strip released ``SEG_SUSPENDED`` is dropped. The last beats and segments of a best-effort strip released ``SEG_DONE`` are not dropped, but while their context is blocked (a bucket at rate 0, a quota of 0) the scheduler boosts it on the warp unit whenever another context runs there or is stopped and still holds the unit, so ``o_output_eligible`` lets them out at the global write limit and they hold up the pixel port only for their own drain (see "Preemption and priority inheritance" in the scheduling chapter). The beats of a deadline context are not boosted, so a deadline context that may not write holds up the pixel port for every context, and a given-up context's burst that waits in the engine behind such a burst is not discarded until it has gone.
* The unit testbench does not discard output bursts on a give-up and ties the suspended-strip inputs low, so the discard of stuck bursts and the tail drop are exercised only at the top level, where ``warp_giveup_two`` was seen to reach both.
