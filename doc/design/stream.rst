=============
Stream output
=============

The stream path (``asw_out_stream``, ASW_MV only) takes the warp's stream strips, which arrive in column-block order, and sends them to the display controller line by line on the AXI4-Stream. Between the two sits one reorder buffer of 544 segments of 256 bytes, used in place: the read of one strip frees the addresses in exactly the order in which the next strip writes them, so a strip drains while the next one fills and the buffer never needs room for two. The addressing rules are those of "Stream output" in the interface specification. This note describes how the hardware gets there.

========================  ======================================================================
Module                    Job
========================  ======================================================================
``asw_out_stream``        grant counters, start queue, busy contexts, completion queue, buffer RAM
``asw_out_pixel_input``   pixel port, two-beat input buffer, beats held per context
``asw_out_stream_write``  opens started strips, writes beats in place, fills stopped strips
``asw_out_stream_read``   header, line-order reads, output queue and register, TREADY watchdog
``asw_out_stream_pkg``    sizes, strip records, modular address step, RGB10A2 conversion
========================  ======================================================================

The pixel port ends in the same two-beat input buffer as the strip writer's (``asw_out_pixel_input``), so ``o_pixel_ready`` comes from a register rather than from the comparison of the beat's context and strip with the open strip. A context with a beat in the buffer is busy, and ``stop`` is applied as the beat leaves the buffer.

Grants and starts
=================

Each channel has a 4-bit grant counter. ``o_grant_ready`` is low for a channel at 15, and ``o_stream_grant`` of a channel tells the scheduler that it can start a stream strip there. The grant is taken on the warp unit's start handshake, which the core hands to us as it is, because a start for a context that has just stopped still consumes a grant and still owes the display a header.

Every start goes through one register stage, where we work out the strip's lines (the strip rows, or what is left at the frame bottom), its column blocks ``ceil(W / 64)``, the beats of its last column block and N - 1, and then into a queue of four strips. We hide all grants while three stream strips are started and not yet complete in the buffer, which keeps the queue from overflowing (the scheduler has at most one more start in flight). In a normal frame only two are ever open, the one being written and the one the warp is walking.

Writing in place
================

The write side opens the strip at the head of the queue when the strip before is closed and either the buffer is empty or the new strip has the same width and lines. At the open it takes S = 1 for an empty buffer and otherwise the step that the strip before left behind. Beats then arrive in walk order and are written at word ``16 · A(t) + beat``, where A(t) is the segment address. We never multiply t by S. A(t + 1) is A(t) + S with one conditional subtraction of N - 1, and the last segment goes to N - 1. The step for the next strip, ``S · lines mod (N - 1)``, is summed the same way, one modular addition a cycle for ``lines`` cycles after the open, and the last segment waits until that sum is ready.

A beat of segment t may be written once the read side has issued every read of line-order segment t of the strip before. That segment sits at the very address that t gets now, so this one comparison (``i_read_segments > t``) is the whole in-place rule. When the buffer is empty the read side is idle and writes go straight in. Lanes past the frame width are stored as zero, and RGB10A2 pixels are converted to RGBA8 on the way in, so the read side only copies words.

Here is a small case. A 130-pixel-wide job with 8-row strips has three column blocks and N = 24, so N - 1 = 23. The first strip is written at A(t) = t, and read back in line order with step 8, so line-order segment 1 (row 0, column block 1) is read from address 8. The second strip's segment 1 (column block 0, row 1) is written there with S = 8, and the third strip uses S = 64 mod 23 = 18. After 11 strips S is 1 again.

Reading and headers
===================

A closed strip moves to the read side, which is always idle at that moment, because the close of a strip needs the last read of the strip before. The header is offered once the output queue and the output register are empty, so the last beats of the previous strip have left first. After the header handshake the read side walks rows, column blocks and beats, reading one word a cycle while its three-entry output queue and the output register behind it have room, and marks TUSER on the first beat and TLAST on the last beat of every line. Its read address uses the next strip's step, which the write side hands over with the strip. Every AXI4-Stream output comes straight from the output register, which loads from the queue whenever it is empty or TREADY is high, so the queue's read multiplexer stays out of the path to the display controller.

The watchdog counts consecutive cycles with ``o_tvalid`` high and ``i_tready`` low, saturating at 2^32 - 1, and pulses ``o_watchdog_event`` in the cycle in which the count reaches ``STREAM_WATCHDOG``. The register block sets the interrupt bit one cycle later.

Stopped strips
==============

Beats of a stopped context are dropped as they leave the input buffer, whichever strip they belong to, so nothing behind them waits. If the open strip's context stops, the write side latches the stop and writes zero beats from where it was to the end of the strip, under the same in-place rule, and closes the strip with the error flag. A strip started for a context that was already stopped is filled the same way from its first beat. The context stays busy (``o_ctx_busy``, which the core adds to the warp unit's busy bits) until its strip is closed, so a context reset can never meet a strip that is half written.

A strip that was written whole completes ``SEG_DONE`` one cycle after its last beat leaves on the stream, because that is when the display has it and the deadline means something. A strip whose last beat is dropped completes ``SEG_STOPPED`` right there, since it may still be waiting in the buffer or never reach it. Each kind waits in a four-entry queue of its own until the strip writer sends no completion, delivered strips first. An assertion checks that the queues never overflow, which would take five stream strips ending while the strip writer completes a strip in every cycle. This is not proven.

Performance and size
====================

With no backpressure the stream carries 0.996 beats a cycle over 2160-pixel-wide 8-row strips (3.98 pixels a clock), and 3.18 pixels a clock with 20% random backpressure on TREADY and on the pixel port. Both figures come from the unit testbench (``out_stream`` in ``make test``). Over a full 2160x2160 eye the block streams 3.681 pixels a clock with TREADY always high (``stream_full_eye_throughput``) and 3.174 pixels a clock with TREADY low on 20% of the cycles as well (``stream_full_eye_tready_drops``), both in ``make throughput``. With TREADY low on 20% of the cycles the stream cannot carry more than 3.2 pixels a clock, so the 3.4 pixels a clock of the warp target cannot hold on the stream under that backpressure. The loss per strip is a few cycles at the header, while the last beats of the strip before leave the output queue, and one more cycle for the output register.

The buffer is one ``asw_ram_1r1w`` of 8,704 words of 128 bits, which the wrapper builds from 136 register-file macros of 128 x 64 bits. That is large, and a pair of one-port banks written and read on alternate segments would be smaller. This has not been tried.

Verification
============

``tb_asw_out_stream`` drives the stream path as the scheduler, the warp and the display would, and checks it against a reference written from the specification:

* every RAM write and read address against t·S mod (N - 1), with S worked out per strip from the rule for an empty buffer, and a shadow of the buffer that fails on a word overwritten before it was read or read before it was written;
* every header, beat, TUSER, TLAST and TDEST, and the pixels against the beats that were taken at the port (converted from RGB10A2 by the testbench's own function), zero past the width and in filled beats;
* every completion with its status, the grant counters and ``o_grant_ready``, and the watchdog cycle.

The reference takes a beat as kept or dropped where it leaves the input buffer, which it reads from the write side's handshake, and checks that it left unchanged and in order.

It runs 47 strips at 2160 wide with S continuing past its period of 45, widths of 8, 64, 72, 130, 136, 200, 256, 520, 1000 and 2100 in RGBA8 and RGB10A2, width and height changes between strips, short last strips, a channel without grants while another streams, a stop in mid-strip, a strip started after its context stopped, a stop after a strip's last beat was issued, the watchdog on and off, grant counters at 15, and a reset in mid-strip with a grant handshake in the first cycle after it. At the top level the stream cases of ``dv/tests/tests.txt`` compare every header and line with the model, and all of them pass.
