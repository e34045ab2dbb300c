The depth unit (``asw_dep``) turns the application's full-resolution depth buffer into the block depth surface that the scatter reads for positional timewarp. It reads the depth surface a tile row at a time, finds the nearest sample of every 8x8 tile, converts that one sample to linear depth and writes the row of block depth codes. No state crosses a block row. The unit is in both variants, and an ASW_MV application may still write the block depth surface itself instead of running a depth job.

Operation
---------

A depth job of W x H pixels has ``BW = ceil(W / 8)`` blocks a row and ``ceil(H / 8)`` segments, one for each block row ``by``, which is tile row ``by`` of the depth surface. Segments are started in order from the top, and the deadline is the job's.

For each row the unit reads the tile row at ``src_base + by · src_pitch``. A D16 row is read in 256-byte bursts that each carry two neighbouring tiles (2i and 2i + 1), ``ceil(BW / 2)`` bursts in all, and a D32F row in one 256-byte burst a tile, ``BW`` bursts. When BW is odd, the last D16 burst carries one tile of the row, and whether it has 4 or 8 beats is free, because it stays inside its 256-byte block either way. The order of the reads within a row is free. Every sample read is cleaned and converted to ``d`` (see `Depth arithmetic`_), and the samples of a tile that lie outside the frame (``x >= W`` or ``y >= H``) are ignored, so the right column and the bottom row of tiles may hold anything there. The unit takes one 32-byte beat a clock and converts one block a clock.

The codes of the row are written to ``dst_base + by · dst_pitch + bx · 2`` for bx from 0 to BW - 1. The row's ``2 · BW`` bytes start at a 256-byte boundary, and they are written in one burst for each 256-byte block that they touch. Each burst starts at its block's first byte, covers every byte of the row in that block and stays inside it, and its strobes are set on exactly the row's bytes. The beat count of the last burst is free as long as it covers the row's last byte. Bytes of the block depth surface beyond ``2 · BW`` in a row are therefore never written. For example, a 2160-wide job writes 540 bytes a row, in bursts at offsets 0 and 256 with every strobe set and a burst at offset 512 whose first beat has strobe 0x0FFF_FFFF and whose later beats, if any, have strobe 0.

The windows must allow reading the whole 256-byte blocks that the tile rows touch and writing those of the block depth rows. The depth surface and the block depth surface must not overlap, and software must not change either while the job runs.

A row is released ``SEG_DONE`` once its last write response has returned and no read request of it is presented, and it is completed in the cycle after. Completions of one context are therefore in row order, and a job completes, and may signal its fence, only after the last write response of its last row. A scatter job that reads the block depth surface waits for the depth job on the context's fence.

To cover the read latency between rows, the unit may read the tiles of the next row of the same job and context before that row starts, from the cycle in which the running row has requested its last read until its release, and never while ``preempt`` is high. These reads are checked against the windows of the context's active copy when they are requested. A start of that row uses them, and any other start waits until they have all completed and drops their data. A completion with ``CPL_ERROR`` or ``CPL_DISCARD`` for such a read counts as one of the running row, or, once the running row has been released, as one of the row that it was made for, which then ends as soon as it starts.

Alone on the unit, with a read quota of 32 and memory at 200 cycles of read latency, a full eye of 2160 x 2160 pixels must take at most 360,000 cycles in D16 and 720,000 in D32F, from the first start to the last completion.

Preemption and give-up
----------------------

A depth row is a preemption point at its end, and the unit can ignore ``preempt`` within a row. A best-effort depth job that loses the unit at a row boundary goes on from its next row when it is chosen again, because rows are independent.

A stalled best-effort row is given up as the scheduling chapter states. While ``give_up`` is high the unit requests nothing more for the row, a read request already presented stays until the AXI engine takes it, and the engine completes it, and any other request of the context on read port 8 or write port 5, as ``CPL_DISCARD`` without issuing it. Reads in flight and reads made ahead for the next row drain and their data is dropped. The beats of a write already requested are sent, and the unit waits for its response, whether issued or discarded. The row is then released ``SEG_SUSPENDED`` with resume point 0, and it is not completed. Its redo is a start with ``resume`` set and the same index, which reads the whole row again and writes every code of it again with the same value. A ``CPL_DISCARD`` of a context that is not stopped comes only from a give-up and is never an error. If the row reaches its release in the cycle in which ``give_up`` rises, the release stands as ``SEG_DONE`` and nothing is redone.

Stop, faults and errors
-----------------------

When ``stop`` of the running row's context rises, at any point after the start, the unit requests nothing more for the row. A request already presented is kept until the AXI engine takes it, and the beats of a write already requested are sent. The unit waits until every read of the row, those made ahead included, and every write of it has completed, and then releases the row ``SEG_STOPPED``. A stopped row is never completed, and its job ends with an error. A start of a stopped context is taken and released ``SEG_STOPPED`` at once.

A read that completes with ``CPL_ERROR`` has faulted the context in the AXI engine, which stops it. The row then drains in the same way and is released ``SEG_ERROR``, unless the stop was seen first. A write that completes with ``CPL_ERROR`` has faulted the context as well. The row is then released ``SEG_DONE`` and completed ``SEG_ERROR``, or released ``SEG_STOPPED`` if the stop is seen before the release. Either way the job ends with an error and its signal is dropped. The codes already written stay in memory.

=======================================================  ==========================================================
Case                                                     Outcome
=======================================================  ==========================================================
a tile partly outside the frame                          the samples outside are read and ignored
a block whose samples are all the far value or NaN       code 0xFFFF
``B + s·d`` of the nearest sample zero or negative       code 0xFFFF
a depth beyond 134,152,192 mm                            code 0xFFFE
``A = 0``                                                code 0x0000 for every block that is not far
odd BW with D16                                          the last burst of a row carries one tile, 4 or 8 beats
a row's writes wait for their responses                  the row is released only after the last response
``preempt`` in the middle of a row                       the row goes on to its end
``give_up`` in the middle of a row                       the row drains, its writes complete or are discarded, it
                                                         is released ``SEG_SUSPENDED`` and redone from its start
``give_up`` in the cycle of the release                  the release stands as ``SEG_DONE``
a start other than the next row after reads ahead        it waits for the reads made ahead and drops their data
``stop`` during a row                                    the row drains and is released ``SEG_STOPPED``, the job
                                                         ends with an error
a read error                                             the context faults, the row is released ``SEG_ERROR``
a write error                                            the context faults, the row is completed ``SEG_ERROR`` or
                                                         released ``SEG_STOPPED``
a pyramid read and a depth read of one context in        both are issued on read stream 4, and each beat goes to
flight                                                   its own unit by the engine's tag queue
=======================================================  ==========================================================

Depth arithmetic
----------------

The depth unit reduces each 8x8 block of the depth surface to its nearest sample and converts that one sample to a block depth code. Every sample is first cleaned and turned into ``d``, an unsigned fraction of full scale in units of 2^-24. The block keeps the nearest ``d`` of its samples inside the frame, and only that value goes through the conversion. All intermediates below are exact unless a truncation is written.

Sample cleaning
~~~~~~~~~~~~~~~

A D16 sample ``x`` has no special values. Its fraction is ``d = (x << 8) + (x >> 8)``, so 0x0000 gives 0 and 0xFFFF gives 0xFF_FFFF.

A D32F sample is cleaned on its bit pattern before anything else, in the order of the table. The outcome depends on the direction of the job (word 9 bit 1), and the far value is +0.0 for reversed depth and 1.0 for forward depth.

=================================================  ====================  ====================
Sample                                             Reversed              Forward
=================================================  ====================  ====================
NaN of either sign (exponent 255, fraction not 0)  +0.0 (far value)      1.0 (far value)
+infinity (0x7F80_0000)                            +0.0 (far value)      1.0 (far value)
-infinity (0xFF80_0000)                            +0.0 (far value)      1.0 (far value)
-0.0 and every other value with bit 31 set         +0.0                  +0.0
+0.0 and positive denormals (exponent 0)           +0.0                  +0.0
above 1.0 (0x3F80_0001 to 0x7F7F_FFFF)             1.0 (0x3F80_0000)     1.0 (0x3F80_0000)
normal values from 2^-126 to 1.0                   unchanged             unchanged
=================================================  ====================  ====================

A cleaned sample is +0.0, 1.0 or a positive normal number, so its bit pattern orders like its value. Its fraction is ``d = 0`` for +0.0 and ``d = 2^24`` for 1.0. For a normal value with exponent field ``E`` (1 to 126) and ``M = 2^23 + fraction``, let ``h = 126 - E``. Then ``d = M`` for ``h = 0``, ``d = (M + 2^(h-1)) >> h`` for ``h`` from 1 to 24 (round half up), and ``d = 0`` for larger ``h``. For example, 0.25 (0x3E80_0000) gives 0x40_0000, and 2^-30 gives 0.

Note that D16 full scale is ``d = 0xFF_FFFF`` while D32F full scale is ``d = 2^24``. We keep the D16 expansion one short of 2^24 so that ``d`` of every D16 sample is within 2^-24 of ``x / 65535``.

Reduction
~~~~~~~~~

The nearest sample of a block is the largest ``d`` of its samples inside the frame (``x < W`` and ``y < H``) for reversed depth, and the smallest for forward depth. Samples outside the frame are read with their tile and ignored, whatever they hold. Every block of the block depth surface has at least one sample inside the frame.

A block is far when its nearest sample is the far value of its direction, which is ``d = 0`` for reversed depth and full scale (``0xFF_FFFF`` for D16, ``2^24`` for D32F) for forward depth. A far block gets code 0xFFFF without a conversion. A cleared reversed buffer (all +0.0 or 0x0000) and a cleared forward buffer (all 1.0 or 0xFFFF) are therefore far everywhere, and so is a block whose samples are all NaN.

Conversion
~~~~~~~~~~

The block depth is ``Z = A / (B + s·d)`` in millimetres, where ``A`` is word 16 in 1/256 mm, ``B`` is word 17 in units of 2^-24 and ``s·d`` is ``+d`` or ``-d`` by word 18 bit 0. In integers, ``Z = A · 2^16 / N`` mm with ``N = B + d`` or ``N = B - d``. The unit computes it as follows.

#. ``N`` is formed exactly as a signed number. A block with ``N <= 0`` gets code 0xFFFF. A job with ``A = 0`` gives code 0x0000 for every block that is not far and has ``N > 0``.
#. ``kA`` is the index of the leading one of ``A`` (0 to 31), and the 16-bit mantissa is ``MA = A >> (kA - 15)`` for ``kA >= 15`` and ``MA = A << (15 - kA)`` otherwise. The bits shifted out are dropped.
#. ``kN`` is the index of the leading one of ``N`` (0 to 32), and the 24-bit mantissa is ``MN = N >> (kN - 23)`` for ``kN >= 23`` and ``MN = N << (23 - kN)`` otherwise, again truncated.
#. ``R`` is the reciprocal of ``MN`` as under `Reciprocal`_, with ``2^23 <= R <= 2^24``. ``R = 2^24`` only for ``MN = 2^23``. Its 16-bit mantissa is ``MR = 2^15`` with ``kR = 24`` when ``R = 2^24``, and ``MR = R >> 8`` with ``kR = 23`` otherwise.
#. ``P = MA · MR`` is a 16x16 product with ``2^30 <= P < 2^32``. ``j`` is 31 when bit 31 of ``P`` is set and 30 otherwise.
#. The exponent of the code is ``e = j + kA + kR - kN - 33``.
#. For ``e >= 1`` the mantissa is rounded half up to 11 bits below the leading one, ``t = (P + 2^(j-12)) >> (j - 11)``, which lies from 2048 to 4096. When the rounding carries (``t = 4096``), ``t`` becomes 2048 and ``e`` grows by one. The code is ``e · 2048 + (t - 2048)``. A code of 0xFFFF or more (``e`` of 32 or more, or ``e = 31`` with ``t = 4095``) is held at 0xFFFE.
#. For ``e <= 0`` the value lies below 1/16 mm and the code is ``(P + 2^(g-1)) >> g`` with ``g = j - e - 10``. This gives the mantissa of exponent 0 directly, and a result of 2048 reads as exponent 1 and mantissa 0, which is the right value.

For example, a reversed job with ``A = 64,000`` (250 mm), ``B = 0`` and a nearest sample of 0.0625 (``d = 2^20``) has ``N = 2^20``, ``kA = 15``, ``MA = 0xFA00``, ``kN = 20``, ``MN = 0x80_0000``, ``R = 2^24``, ``MR = 0x8000``, ``kR = 24``, ``P = 0x7D00_0000``, ``j = 30`` and ``e = 16``. Then ``t = 4000`` and the code is 0x87A0, which is (2048 + 1952) · 2^0 = 4,000 mm. With ``A = 2,560`` (10 mm) and ``B = 0``, the D16 sample 0x2000 gives ``d = 0x20_0020`` and the code 0x5A00, 80 mm, against 79.9988 mm from ``x / 65535``.
