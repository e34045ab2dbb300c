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
``asw_out_strip_issue``    buffer lists, arbiter, write requests and tag slots,
                           buffer RAM, beat sender, completions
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

The beat sender reads a burst's words one a cycle into a three-entry queue while it has room, and releases the buffer with the last read. A FIFO of burst contexts, counted per context, keeps ``ctx_pending`` high until the last beat has left, because a discard completion can arrive before the beats of its burst. Completions reach the tracker one cycle after the write port.

Verification
============

``tb_asw_out_strip`` (``out_strip``) drives the pixel port from several contexts and answers the write port with latency, backpressure, discard and error completions, and checks every byte against its own expectation. Its model takes a beat as kept or dropped where the beat leaves the input buffer, which it reads from the fill side's handshake, and checks that the beat left the buffer unchanged and in order. The assertions sit with the state they check. Two inputs of ``asw_out_strip_issue``, ``i_buffer_free`` and ``i_ctx_pending``, and ``i_ctx_pending`` of ``asw_out_strip_address`` are read only by their assertions, so they go unused in synthesis.
