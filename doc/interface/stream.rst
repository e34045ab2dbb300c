Stream output
=============

In ASW_MV a warp job with the stream target sends its frame to the display controller instead of memory. The warp produces column blocks and the display wants lines, so finished strips pass through one reorder buffer of 16 rows of 2160 pixels (544 segments of 256 bytes) before they stream out. Stream strips are 8 or 16 rows.

Grants and headers
------------------

The display controller grants room for one whole strip on a channel with a handshake on ``i_grant_valid``, ``o_grant_ready`` and ``i_grant_channel``. The block counts the grants of each channel (up to 15 outstanding, ``o_grant_ready`` is low for a channel at 15). The scheduler starts a stream strip only when its channel holds a grant and takes one grant when it starts it, so a channel whose FIFO is full never holds the buffer or the warp unit, and other channels go on. A stream strip that has started is never suspended. If a deadline strip waits for the warp unit while a best-effort stream strip runs, the running strip keeps deadline class and bypasses its token bucket until it is complete.

When a strip is complete in the buffer its header is offered on ``o_hdr_valid`` with the channel, the strip index within its job, the number of lines, the line width and the error flag. Because the strip was granted, the display controller must accept the header within a bounded time. The strip's lines then follow on the stream in order, top line first. Each line is ``ceil(width / 4)`` beats, pixels beyond the width in the last beat are zero, ``o_tlast`` marks the last beat of each line and ``o_tuser`` the first beat of the strip. ``o_tdest`` carries the channel. Headers and strips leave in the order in which the strips were completed.

Reorder addressing
------------------

The buffer is used in place. Let N be the strip's row count times its segments a row (``ceil(width / 64)``). The t-th segment in write order of a strip (t from 0 to N - 1) is stored at address ``t · S mod (N - 1)`` for t below N - 1, and the last segment at N - 1. The segments are read back in line order from the same addresses, so the read of one strip frees the addresses in the order in which the next strip writes them. After each strip, S is multiplied by the strip's row count modulo N - 1. S is 1 whenever the buffer is empty, and a strip of a different width or height than the one before waits until the buffer is empty.

Stopped strips and the watchdog
-------------------------------

A stream strip whose job is stopped by an abort or fault is still closed: its unwritten segments are filled with the value 0x0000_0000 and it is offered with the error flag set, so the buffer order, S and the handshakes always advance. If ``o_tvalid`` stays high without ``i_tready`` for ``STREAM_WATCHDOG`` cycles inside an accepted strip, ``IRQ_STATUS.STREAM_WATCHDOG`` is set. The strip keeps waiting.
