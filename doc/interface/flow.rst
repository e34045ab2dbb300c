Units 7 to 10 (scatter, gradient, flow solver and pyramid) follow the rules below. Shifts written ``>>>`` are arithmetic, every intermediate is exact unless a truncation is written, and coordinates outside a frame or field are clamped to its edge (the edge sample is replicated).

Vector scatter
--------------

The scatter reads the source field (and the block depth, when enabled) in source block rows and splats each block forward by its displacement. For source block (bx, by) with vector (vx, vy) in 1/16 pixel and the phase p (in 1/256, -256 to 256):

* the scaled vector is ``sx = min((vx · p + 128) >>> 8, 2047)``, likewise ``sy``. Only ``vx = -2048`` at ``p = -256`` reaches 2048, and it is held at 2047 so that it fits the vector format;
* the displacement ``(Dx, Dy)`` is the scaled vector, or with parallax enabled the sum of the scaled vector and the block's parallax (see `Parallax`_);
* the moved block centre in 1/16 pixel is ``mx = 128·bx + 64 + Dx``, and the destination block is ``dx = mx >>> 7``, likewise ``my`` and ``dy``;
* a splat whose destination lies outside the field is dropped.

The destination entry stores the displacement, the block's depth code and a valid bit. Every job starts from an empty grid, whatever a stopped or displaced job left behind. When a splat meets a valid entry, the entry is replaced only if the new splat is nearer (smaller depth code) with depth enabled, or if both depths are equal or depth is disabled and the new splat moves more, measured as ``|Dx| + |Dy|``. On a full tie the entry already there is kept, so among equal splats the first in source raster order wins.

A displacement stays within 128 pixels, so a splat lands within 16 block rows of its source row, and destination row ``r`` is final once source row ``r + 16`` (or the last source row) is done. A final row is filled along the row. A run of one to four empty entries takes the displacement and depth of its background neighbour: with depth, the neighbour with the larger depth code and the left one on equal codes, otherwise the neighbour with the smaller ``|Dx| + |Dy|``, the left one on a tie. A run at the start or end of the row takes its only neighbour. Fills use the row as it was before filling. Longer runs, and rows with no valid entry, stay empty after the row fill.

A field that expands (a forward step of the head, or a zooming motion field) leaves whole destination rows empty, which no row fill can close. Each row is therefore written one source row later, once source row ``r + 17`` is done (or at the end of the job), and before it is written it gets a fill between rows. An entry of row ``r`` that is still empty after its row fill takes the entry directly above it (row ``r - 1``) or directly below it (row ``r + 1``). Both neighbours are taken as they stand after their own row fill and before their own fill between rows, so a fill between rows never feeds another. When both are valid, the entry takes the farther one with depth (the larger code, the upper one on equal codes) and the slower one without depth (the smaller ``|Dx| + |Dy|``, the upper one on a tie). When only one is valid it takes that one, and when neither is, the entry stays empty. Row 0 has only its lower neighbour and the last row only its upper one. This applies to every scatter job, with or without parallax, so a release-1.0 field with holes can give a different output now.

For example, in a field of one column with depth disabled, rows 4 and 6 valid with displacements (16, 0) and (0, 8) and row 5 empty, row 5 takes (0, 8) from row 6, because it moves less.

The destination word holds the displacement with flags 0 for a splat, bit 6 set for an entry filled along its row or between rows, and a zero vector with bit 7 set for an entry that stays empty.

Parallax
--------

With parallax enabled, each block moves by the parallax of its depth in addition to its scaled motion. The scatter reads the block's depth code from the block depth surface at (bx, by), and the job gives the translation ``(tx, ty, tz)`` in 1/16 mm, the focal length ``f`` and the principal point ``(cx, cy)`` in 1/16 pixel (descriptor words 19 to 22). The block centre is ``u = 8·bx + 4`` and ``v = 8·by + 4`` pixels, in the coordinates in which pixel x covers x to x + 1. With Z the depth of the code in millimetres, the parallax is

* ``du = (f·tx - (u - cx)·tz) / (Z + tz)`` and ``dv = (f·ty - (v - cy)·tz) / (Z + tz)`` pixels,

which the scatter computes in 1/16 pixel as follows.

#. The numerators, in 1/256 pixel·mm, are ``Nx = f·tx - (16·u - cx)·tz`` and ``Ny = f·ty - (16·v - cy)·tz``, exact, with ``|N| < 2^32``. ``f·tx`` and ``f·ty`` are formed once a job. ``(16·u - cx)·tz`` starts at ``(64 - cx)·tz`` at the start of each row and grows by ``128·tz`` from block to block, and ``(16·v - cy)·tz`` grows by ``128·tz`` from row to row, which gives the products exactly.
#. A block with code 0xFFFF (far) has ``du = dv = 0`` and no near test. It is splatted with its scaled motion alone and keeps the code 0xFFFF as its depth.
#. Any other code, with exponent e and mantissa m, is decoded to ``Zf``, its depth in 1/256 mm rounded down: ``(2048 + m) << (e - 8)`` for ``e >= 8``, ``(2048 + m) >> (8 - e)`` for e from 1 to 7, and ``m >> 7`` for ``e = 0``. Then ``S = Zf + 16·tz``, exact and signed, is ``Z + tz`` in 1/256 mm.
#. A block with ``S < 25,600`` lies closer than 100 mm to the eye at the display pose, or behind it. It is not splatted, so its destination is left to the fills, it is counted once in ``PARALLAX_NEAR`` and nothing more is done for it.
#. ``kS`` is the index of the leading one of ``S`` (14 to 34), ``MS`` its 24-bit mantissa (``S >> (kS - 23)`` for ``kS >= 23``, ``S << (23 - kS)`` otherwise, truncated), and ``R`` its reciprocal as under `Reciprocal`_. ``MR`` and ``kR`` are taken from ``R`` as in the depth conversion (``MR = 2^15`` and ``kR = 24`` for ``R = 2^24``, otherwise ``MR = R >> 8`` and ``kR = 23``). One reciprocal serves both components.
#. For each component with ``N = 0``, ``du`` is 0. Otherwise ``kX`` is the index of the leading one of ``|N|`` (0 to 31), ``MX`` its 16-bit mantissa (``|N| >> (kX - 15)`` for ``kX >= 15``, ``|N| << (15 - kX)`` otherwise, truncated), ``P = MX · MR`` is a 16x16 product, and with ``h = kS + 50 - kX - kR`` (9 to 62) the magnitude is ``q = (P + 2^(h-1)) >> h``, rounded half up. ``du`` is ``q`` with the sign of ``N``, so the rounding is symmetric about zero.
#. A magnitude above 4095 is held at 4095 (``du`` of -4095 or 4095), and the block is saturated.
#. The displacement is ``Dx = clamp(sx + du, -2048, 2047)``, likewise ``Dy``, with ``sx = sy = 0`` when motion is disabled. A clamp that changes the sum saturates the block.
#. A saturated block is splatted with the clamped displacement and counted once in ``PARALLAX_SATURATED``, whichever components saturated and whether or not its destination lies inside the field.

For example, the code 0x87A0 (4,000 mm) with ``f = 1,000`` pixels (16,000), ``tx = 20`` mm (320), ``tz = -40`` mm (-640), ``cx = 1,080`` pixels (17,280) and ``bx = 200`` (``u = 1,604``) gives ``Nx = 10,485,760``, ``Zf = 1,024,000`` and ``S = 1,013,760``. Then ``kS = 19``, ``MS = 0xF7_8000``, ``R = 0x84_655D``, ``MR = 0x8465``, ``kR = 23``, ``kX = 23``, ``MX = 0xA000``, ``P = 0x52BF_2000`` and ``h = 23``, so ``du = 165``, which is 10.3125 pixels against 10.3434 from the formula.

The parallax must meet an accuracy target against a float64 evaluation of the formulas above for each block, with Z computed in float64 as ``A / (B + s·d)`` millimetres from the block's nearest sample after cleaning (``A`` as word 16 divided by 256, ``B`` as word 17 divided by 2^24, and ``d = x / 65535`` for D16 or the sample's value for D32F) and the descriptor's ``A``, ``B``, ``s``, t, f, cx and cy. Over the blocks that are neither far, near nor saturated, the error of ``(Dx - sx) / 16`` and ``(Dy - sy) / 16`` must be at most 1/16 pixel on average and at most 1/4 pixel for every component, for depths from 250 mm to 50 m, translations up to 50 mm on each axis and focal lengths from 600 to 1,200 pixels.

With motion disabled (word 9 bit 18 clear while parallax is enabled), the job reads no source field and ignores the phase, so every block starts from a zero vector. This is positional timewarp of a frame that the application delivered. With parallax disabled, bit 18 is ignored and the job runs as without parallax.

Pyramid
-------

The first pass converts colour to 8-bit luma, ``Y = (77·R + 150·G + 29·B + 128) >> 8`` for RGBA8 and ``Y = (77·R + 150·G + 29·B + 512) >> 10`` for RGB10A2. The RGB10A2 formula gives 256 for full-scale white (and for colours near it), and Y is then held at 255. Each pass then filters with the binomial kernel (1, 4, 6, 4, 1) in both directions and keeps every second sample: output (i, j) is ``(Σ k[a]·k[b]·in(2i + a - 2, 2j + b - 2) + 128) >> 8`` over a and b from 0 to 4, with the input clamped at the frame edges. Level 0 is made from the full-resolution frame, so it has half its size rounded up. A pass runs in strips of 8 output rows and re-reads the two input rows above and below each strip, so the result does not depend on the strips.

The pyramid unit may read the rows of the next strip of the same level and job before that strip starts, from the time the running strip has requested its last read until its release, and not while ``preempt`` is high. These reads are checked against the windows of the context's active copy when they are requested. A start of that strip uses them, and any other start waits until they have all completed and drops their data. A completion with ``CPL_ERROR`` or ``CPL_DISCARD`` for such a read counts as one of the running strip, or, once the running strip has been released, as one of the strip that the read was made for, which then ends as soon as it starts. A strip is released only when the unit presents no read request, so after a release the unit holds no request of that context outside the AXI engine. No read of a level is requested while a write of the tile row that it reads waits for its response.

Flow
----

Flow runs from the top level of the job down to level 0. I is the pyramid of the newest frame and J the pyramid of the frame before it. Level l of size ``W_l x H_l`` has one vector d per 4x4 pixels, in 1/32 pixel of that level, and block (i, j) has the 5x5 window centred on pixel (4i + 2, 4j + 2).

* Gradients: ``Ix(x, y) = I(x + 1, y) - I(x - 1, y)`` and ``Iy(x, y) = I(x, y + 1) - I(x, y - 1)``. The clamp applies to each sample of I and J, not to the window position.
* Structure tensor over the window: ``Gxx = Σ Ix²``, ``Gxy = Σ Ix·Iy``, ``Gyy = Σ Iy²``.
* Confidence: ``λ = (Gxx + Gyy - isqrt((Gxx - Gyy)² + 4·Gxy²)) >> 1``, where isqrt is the integer square root rounded down. The window is singular when ``det = Gxx·Gyy - Gxy²`` is zero or ``λ < 16 · FLOW_THRESHOLD``, and a singular block keeps its starting vector for the whole level.
* Temporal difference, each iteration: with ``n = d >>> 5`` and ``f = d & 31`` per axis, ``Jw(x, y)`` is the bilinear sum ``(32 - fx)(32 - fy)·J(x + nx, y + ny) + fx(32 - fy)·J(x + nx + 1, y + ny) + (32 - fx)fy·J(x + nx, y + ny + 1) + fx·fy·J(x + nx + 1, y + ny + 1)``, and ``It = ((Jw + 128) >> 8) - 4·I(x, y)``.
* Mismatch: ``bx = Σ Ix·It`` and ``by = Σ Iy·It`` over the window.
* Update: with ``Nx = Gyy·bx - Gxy·by`` and ``Ny = Gxx·by - Gxy·bx``, the step is ``Δ = -((A·R + 2^23) >>> 24)`` per axis (rounded before the negation, so a zero mismatch gives a zero step), where k is the index of det's leading one, R is the reciprocal (as under `Reciprocal`_) of the mantissa M, which is det shifted so that its leading one is bit 23, and ``A = clamp(N >>> (k - 4), -2^23, 2^23 - 1)`` (a left shift by 4 - k when k is below 4). Then ``d = clamp(d + Δ, -2048, 2047)``.
* Three iterations per level, each using the vector left by the one before.

The top level starts from zero. Level l - 1 starts from level l upsampled: fine block i takes the coarse blocks ``m = i >> 1`` and ``m - 1`` (i even) or ``m + 1`` (i odd) with weights 3/4 and 1/4, in both directions, and the result is doubled: ``d = clamp((2 · Σ w·d_coarse + 8) >>> 4, -2048, 2047)`` with the products' weights 9, 3, 3 and 1. Coarse indices are clamped to the coarse field.

Level l of a flow job is ``W_l = ceil(W_{l-1} / 2)`` by ``H_l = ceil(H_{l-1} / 2)`` pixels, with ``W_0`` and ``H_0`` from the descriptor, and has ``BW_l = ceil(W_l / 4)`` by ``BH_l = ceil(H_l / 4)`` blocks. Its pixels are read from the pyramids of I and J at the offsets given under `Memory formats`_, so a flow job reads exactly the levels that a pyramid job of the same frame size writes.

A level's field goes to the scratch area in the vector word format, in 1/32 level pixel, with the confidence ``min(λ >> 10, 255)`` in the flags byte. Levels 1 to 3 are stored back to back from the scratch base. Level l has a pitch of ``ceil(BW_l · 4 / 256) · 256`` bytes and takes its pitch times ``BH_l`` bytes, level 1 starting at the scratch base. Level 0 is not stored in the scratch area. The level-0 field is written to the output field as ``-d`` (clamped to -2048 to 2047), which is the motion in 1/16 full-resolution pixel anchored to the newest frame, with the confidence ``min(λ >> 10, 255)`` in the flags byte.

Segments and saving
-------------------

A pyramid job has one segment for each strip of 8 output rows of each level built. A flow job has one segment for each block row of each level. A scatter job has one segment for each source block row, and its last segment also finishes the remaining destination rows. The flow unit saves its state to the context's save area whenever it leaves a context with its job unfinished, and restores it when the job resumes, keyed on the job's saved state and not on its class, so a resumed field is identical to an uninterrupted one. The save area is the 256-byte block at ``SAVE_BASE``. The flow unit reads and writes nothing else there, its contents are the unit's own, and the context's windows must allow reading and writing it while the context runs flow jobs.

When the flow unit moves to another context, it waits for its own pipeline to drain but not for write responses. The next context's reads go ahead while the previous context's field writes and its save are still outstanding, so two contexts must not share a save area, a scratch area or an output field. The unit counts its outstanding writes per context, and a read waits for them only where it reads back what that context wrote:

* a restore reads the save area only after every write of its context has been acknowledged, the save among them;
* the first row of a level below the top reads the coarser field only after every write of its context has been acknowledged.

A segment completes once every burst that it wrote has been acknowledged, so a job completes, and may signal its fence, only after its last write response. Write responses of different contexts can return in any order. The unit reports the completions of one context in the order of its releases, and a completion of one context can pass an earlier completion of another.

The unit queues its writes in two lanes, each holding the writes of one context in the order they were closed, and it offers the next burst of a lane to the AXI engine only while ``o_flow_eligible`` of the lane's context is high (see the memory chapter). A context that leaves the unit while its writes cannot be granted, for example because its write quota was set to 0 in the middle of its row, therefore holds back only its own lane, and the next context's writes go ahead in the other. A context's writes take the lane it already holds, or a free one. The first row of a segment waits until its context has a lane, so with two contexts' writes held at once a third context waits until one of them may write again. A burst is requested only once all its beats are queued. When a stop ends a row while beats of an open burst are queued, the unit closes that burst with one beat of strobe 0, so the engine drops it with the rest of the stopped context's requests and no beat of it reaches another context's burst.

The unit also tells the scheduler which contexts' writes are held. ``o_ctx_held`` of a context is raised once the next burst of its lane has waited ``HOLD_CYCLES`` (512) consecutive cycles without being let out, and it stays high until the lane is empty. The count starts again whenever a burst leaves the lane, so a context that is only held back by its quota for the length of a write response never raises it. The scheduler leaves a best-effort context with the bit high out of the flow unit's choice (see the scheduling chapter), because its next row could be the first row of a level, which waits for those writes with the unit held.

The unit keeps J cache lines of several contexts, and a context that gets the unit back finds the lines that were not evicted while it was away. A new job and each new level drop only the lines of their own context, and a restore keeps them. From the start of a flow job until its completion, saved or not, software must therefore not change the job's J pyramid, and must not change its I pyramid, scratch area or save area either. A flow job that ends early, by an abort, a fault or an error release, is never resumed. The context's next flow job starts from segment 0, which drops that context's lines.

============================================================  ================================================================
Case                                                          Outcome
============================================================  ================================================================
restore while the context's save write is outstanding         the restore read waits for the write response
first row of a level while the context's writes are           the coarse field read waits for the write responses
outstanding
the next context reads while the previous context's           the reads go ahead, the order is free
writes are outstanding
stop of a context whose save write is in flight               the save completes as a discard, the saved state is dropped, and a
                                                              later start of that job with an index above 0 is released
                                                              ``SEG_ERROR``
stop of a context whose restore waits for its own writes      the segment is released ``SEG_STOPPED``, nothing is read
two contexts' flow jobs with the same J pyramid               each fills its own lines, nothing is shared
the previous context's writes cannot be granted               the next context's writes go ahead in the other lane
writes of two other contexts held in both lanes               the next segment's first row waits for a free lane
a context gets the unit back while its own writes are held    its restore or coarse field read waits for them, and the unit with it
a lane's next burst waits 512 cycles                          ``o_ctx_held`` of its context rises until the lane is empty
stop of a context with beats of an open burst queued          the burst is closed with an empty beat and completes as a
                                                              discard
``give_up`` in the middle of a row                            the row's unissued reads are dropped, its reads in flight drain,
                                                              an open output burst is closed with one beat of strobe 0, its
                                                              queued and issued writes go out as their lane allows, and
                                                              the row is released ``SEG_SUSPENDED``. The redo starts from the
                                                              state the row started from
``give_up`` while the save write or the coarse field read     the save write completes as usual, the read drains and its
is in flight                                                  data is dropped, and the row is redone from its start
best-effort restore or coarse field read that waits for its   released ``SEG_SUSPENDED`` without reading, as soon as
own context's writes while ``o_ctx_held`` of the context is   ``o_ctx_held`` is high
high
============================================================  ================================================================
