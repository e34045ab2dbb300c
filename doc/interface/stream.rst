Stream output
=============

In ASW_MV a warp job with the stream target sends its frame to the display controller instead of memory. The warp produces column blocks and the display wants lines, so finished strips pass through one reorder buffer of 16 rows of 2160 pixels (544 segments of 256 bytes) before they stream out. Stream strips are 8 or 16 rows.

Grants and headers
------------------

The display controller grants room for one whole strip on a channel with a handshake on ``i_grant_valid``, ``o_grant_ready`` and ``i_grant_channel``. The block counts the grants of each channel (up to 15 outstanding, ``o_grant_ready`` is low for a channel at 15). The scheduler starts a stream strip only when its channel holds a grant and takes one grant when it starts it, so a channel whose FIFO is full never holds the buffer or the warp unit, and other channels go on. A stream strip that has started is never suspended. If a deadline strip waits for the warp unit while a best-effort stream strip runs, the running strip keeps deadline class and bypasses its token bucket until it is complete.

When a strip is complete in the buffer its header is offered on ``o_hdr_valid`` with the channel, the strip index within its job, the number of lines, the line width and the error flag. Because the strip was granted, the display controller must accept the header within a bounded time. The strip's lines then follow on the stream in order, top line first. The first beat of a strip follows the handshake of its header. Each line is ``ceil(width / 4)`` beats, pixels beyond the width in the last beat are zero, ``o_tlast`` marks the last beat of each line and ``o_tuser`` the first beat of the strip. ``o_tdest`` carries the channel. Headers and strips leave in the order in which the strips were completed in the buffer, which is the order in which they were started. A header is offered only after the last beat of the strip before has been taken, so the beats of two strips never interleave with their headers.

Reorder addressing
------------------

The buffer is used in place. Let N be the strip's row count times its segments a row (``ceil(width / 64)``). The t-th segment in write order of a strip (t from 0 to N - 1) is stored at address ``t · S mod (N - 1)`` for t below N - 1, and the last segment at N - 1. The segments are read back in line order from the same addresses, so the read of one strip frees the addresses in the order in which the next strip writes them. After each strip, S is multiplied by the strip's row count modulo N - 1. S is 1 whenever the buffer is empty, and a strip of a different width or height than the one before waits until the buffer is empty. The buffer counts as empty when the last segment of the strip before has been read, and S is fixed when a strip's first segment is about to be written. A job's last strip can have fewer rows than its strip rows, which makes it a strip of another height. With N of 1 or 2 every segment sits at its own index.

For example, a 2160-pixel-wide job with 8-row strips has N = 272. The first strip after an empty buffer is written with S = 1 and read back with S = 8 (segment t = 3 of line order, row 0 of column block 3, sits at 24), the next strip is written with S = 8, and after 45 strips that follow each other without the buffer emptying S is 1 again.

Stopped strips and the watchdog
-------------------------------

A stream strip whose job is stopped by an abort or fault is still closed: its unwritten segments are filled with the value 0x0000_0000 and it is offered with the error flag set, so the buffer order, S and the handshakes always advance. Beats that were written before the stop stay, and every later beat of the strip, including the rest of a segment in progress, is zero. This also holds for a strip that was started after its context stopped and never received a beat. A context that has a stream strip started and not yet complete in the buffer counts as held by the warp unit, so it stays ``STOPPING`` until its strip is closed. So does a context with a beat in the stream path's two-beat input buffer, where ``stop`` is applied as the beat leaves it.

A stream strip is completed towards the scheduler, and checked against its deadline, when the last beat of its last line has been taken on the stream, so a job signals its fence only once the display has all of it. A strip whose last beat reaches the stream path after its context stopped is completed ``SEG_STOPPED`` at once, and a strip whose last beat never arrives is not completed. Such a ``SEG_STOPPED`` completion can pass the ``SEG_DONE`` completion of an earlier strip of the same context that is still in the buffer.

If ``o_tvalid`` stays high without ``i_tready`` for ``STREAM_WATCHDOG`` cycles inside an accepted strip, ``IRQ_STATUS.STREAM_WATCHDOG`` is set in the next cycle. A stall raises it once, however long it lasts. The strip keeps waiting.
