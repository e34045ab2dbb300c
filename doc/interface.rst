=========================
Anandpur-ASW interface
=========================

Anandpur-ASW builds the display frames that an application did not deliver. For each eye it takes the newest rendered frame, a motion field with one vector per 8x8 block and the newest head pose, and writes the reprojected frame at four pixels a clock. Eight contexts share the engine, each with its own descriptor ring, memory windows and bandwidth limits. This document states everything that can be seen at the block's ports and registers. Numbers that verification needs are given here once.

The block comes in two variants built from one core (``asw_core``, parameter ``VARIANT``).

============  ==========================  ===========================================
Variant       Top module                  Units
============  ==========================  ===========================================
ASW_FLOW      ``asw_flow_top``            all eleven, warp output to memory
ASW_MV        ``asw_mv_top``              all but gradient, flow solver and pyramid,
                                          so the depth unit is in both; warp output
                                          to memory or to the stream
============  ==========================  ===========================================

Clock and reset
===============

There is one clock, ``i_clk``, and one synchronous active-low reset, ``i_rst_n``. APB, AXI, the time base and the stream are all in this clock domain.

While ``i_rst_n`` is low every valid and ready output of the block is low, ``o_pready`` is low and ``o_irq`` is low, so no port accepts or offers a transfer. The ready outputs ``o_pready``, ``o_rready`` and ``o_bready`` are registered, so they rise in the second cycle after reset is released and stay high from then on. The first APB access can have its setup phase in the first cycle after reset is released and completes in the next cycle with zero wait states. A reset clears every register to its reset value and drops every job, and nothing outstanding on AXI survives it. The memory side must therefore be reset or quiesced together with the block, because a response to a transaction issued before reset has nowhere to go. The display controller's stream input must be reset with the block, which then holds no grant and owes no header or beat. A response that arrives for an ID with no outstanding transaction is counted as a protocol error (``IRQ_STATUS.AXI_PROTOCOL``) and otherwise ignored.

Ports
=====

Common ports
------------

===================  =====  =====  ====================================================
Port                 Dir    Width  Function
===================  =====  =====  ====================================================
``i_clk``            in     1      clock
``i_rst_n``          in     1      synchronous reset, active low
``i_psel``           in     1      APB4 select
``i_penable``        in     1      APB4 enable
``i_pwrite``         in     1      APB4 write
``i_paddr``          in     16     APB4 byte address, bits 1:0 ignored
``i_pwdata``         in     32     APB4 write data
``i_pstrb``          in     4      APB4 byte strobes
``i_pprot``          in     3      APB4 protection, ignored
``o_prdata``         out    32     APB4 read data
``o_pready``         out    1      APB4 ready, high from the second cycle after reset
``o_pslverr``        out    1      APB4 error, registered, see Registers
``o_awvalid``        out    1      AXI4 write address valid
``i_awready``        in     1
``o_awid``           out    6      {context, write stream}
``o_awaddr``         out    40
``o_awlen``          out    8      0 to 7
``o_awsize``         out    3      always 5 (32 bytes)
``o_awburst``        out    2      always INCR
``o_awcache``        out    4      always 4'b0011
``o_awprot``         out    3      always 3'b000
``o_wvalid``         out    1
``i_wready``         in     1
``o_wdata``          out    256
``o_wstrb``          out    32
``o_wlast``          out    1
``i_bvalid``         in     1
``o_bready``         out    1      high from the second cycle after reset
``i_bid``            in     6
``i_bresp``          in     2
``o_arvalid``        out    1
``i_arready``        in     1
``o_arid``           out    6      {context, read stream}
``o_araddr``         out    40
``o_arlen``          out    8      0 to 7
``o_arsize``         out    3      always 5
``o_arburst``        out    2      always INCR
``o_arcache``        out    4      always 4'b0011
``o_arprot``         out    3      always 3'b000
``i_rvalid``         in     1
``o_rready``         out    1      high from the second cycle after reset
``i_rid``            in     6
``i_rdata``          in     256
``i_rresp``          in     2
``i_rlast``          in     1
``i_time``           in     64     time base, compared with deadlines
``o_irq``            out    1      level interrupt
===================  =====  =====  ====================================================

Stream ports (ASW_MV only)
--------------------------

===================  =====  =====  ====================================================
Port                 Dir    Width  Function
===================  =====  =====  ====================================================
``o_tvalid``         out    1      AXI4-Stream valid
``i_tready``         in     1
``o_tdata``          out    128    four RGBA8 pixels, leftmost in bits 31:0
``o_tuser``          out    1      first beat of a strip
``o_tlast``          out    1      last beat of a line
``o_tdest``          out    2      output channel
``i_grant_valid``    in     1      room for one whole strip on a channel
``o_grant_ready``    out    1
``i_grant_channel``  in     2
``o_hdr_valid``      out    1      strip header
``i_hdr_ready``      in     1
``o_hdr_channel``    out    2
``o_hdr_strip``      out    16     strip index within its job
``o_hdr_lines``      out    5      lines in the strip (the strip rows, fewer in a job's last strip)
``o_hdr_width``      out    12     pixels a line
``o_hdr_error``      out    1      strip closed after an abort or fault
===================  =====  =====  ====================================================

The stream path is specified under `Stream output`_.

AXI rules
---------

Every burst is INCR with 32-byte beats, starts 32-byte aligned and never crosses a 256-byte boundary. Write data follows the order of the write addresses and is never interleaved. ``o_rready`` and ``o_bready`` are high from the second cycle after reset onwards. Read data of different IDs may be interleaved and may return in any order across IDs. A read or write response with RESP of SLVERR or DECERR faults the context that owns its ID (``RESP_RD`` or ``RESP_WR``).

Registers
=========

All registers are 32 bits and word aligned. The global block is at 0x000 and context ``c`` (0 to 7) has its block at ``0x100 * (c + 1)``. Fields not listed read as zero and ignore writes. PSTRB is honoured on every writable byte, so a write with some strobes low leaves those bytes unchanged. A W1C bit is cleared by writing one, a W1S bit performs its action when written one and reads as zero.

PSLVERR is asserted, and the access has no effect, for:

* an address that is not in the tables below (including 0x900 and above);
* a write to a read-only register;
* a write to ``RING_BASE_LO``, ``RING_BASE_HI`` or ``RING_SIZE`` while the context's ``ENABLE`` is set;
* a ``RESET`` written while the context is ``RUN`` or ``STOPPING``.

Global registers
----------------

=======  ===================  ======  ============  ============================================================
Offset   Name                 Access  Reset         Fields
=======  ===================  ======  ============  ============================================================
0x000    ``ID``               RO      0x4153_0100   identification
0x004    ``CONFIG``           RO      variant       [0] variant (0 ASW_FLOW, 1 ASW_MV), [11:8] number of contexts (8)
0x008    ``CONTROL``          RW      0             [0] ``ENABLE``: descriptor fetch for all contexts
0x00C    ``STATUS``           RO      1             [0] ``IDLE``: no job queued or running and nothing outstanding on AXI. Descriptors not yet requested do not count, so software also checks ``RING_HEAD`` against ``RING_TAIL``. It does not cover beats still leaving on the stream.
0x010    ``IRQ_STATUS``       mixed   0             [7:0] per-context summary (RO), [8] ``STREAM_WATCHDOG`` (W1C), [9] ``AXI_PROTOCOL`` (W1C)
0x014    ``IRQ_ENABLE``       RW      0             [9:0] enables for ``IRQ_STATUS``
0x018    ``BE_CAP``           RW      0x000C_0018   [5:0] best-effort read cap (0 to 32), [20:16] best-effort write cap (0 to 16)
0x01C    ``DRR_QUANTUM``      RW      0x0000_1000   [23:0] bytes credited per weight unit each round, at least 256
0x020    ``STREAM_WATCHDOG``  RW      0             [31:0] cycles without TREADY inside an accepted strip before the interrupt, 0 off
0x024    ``FLOW_QUANTUM``     RW      0x0000_2000   [23:0] least bytes of a best-effort flow turn per weight unit
=======  ===================  ======  ============  ============================================================

``o_irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero. Summary bit ``c`` is set while ``CTX_EVENT & CTX_EVENT_ENABLE`` of context ``c`` is non-zero.

Context registers
-----------------

Offsets are within the context block. Registers from 0x40 to 0xC0 are shadowed: software writes the shadow copy, and the active copy that the hardware uses is loaded from it as described under `Shadow and commit`_. Reads of a shadowed register return the shadow copy.

========  =======================  ======  ===========  ============================================================
Offset    Name                     Access  Reset        Fields
========  =======================  ======  ===========  ============================================================
0x00      ``RING_BASE_LO``         RW      0            [31:8] ring base address bits 31:8 (256-byte aligned)
0x04      ``RING_BASE_HI``         RW      0            [7:0] ring base address bits 39:32
0x08      ``RING_SIZE``            RW      1            [3:0] log2 of the number of descriptors, 1 to 12 (other values read back clamped)
0x0C      ``RING_HEAD``            RO      0            [11:0] index of the next descriptor to fetch
0x10      ``RING_TAIL``            RW      0            [11:0] doorbell: index one past the last valid descriptor, taken modulo the ring size, and read back modulo the current ring size
0x14      ``CONTROL``              mixed   0            [0] ``ENABLE`` (RW), [1] ``ABORT`` (W1S), [2] ``RESET`` (W1S), [3] ``COMMIT`` (W1S)
0x18      ``STATUS``               RO      0            [1:0] state (0 ``IDLE``, 1 ``RUN``, 2 ``STOPPING``, 3 ``STOPPED``), [4] commit pending, [8] jobs queued or running
0x1C      ``EVENT``                W1C     0            [0] ``FENCE``, [1] ``FAULT``, [2] ``STOPPED``, [3] ``MISS``
0x20      ``EVENT_ENABLE``         RW      0            [3:0]
0x24      ``FENCE``                RO      0            fence counter
0x28      ``FENCE_ADDR_LO``        RW      0            [31:2] fence write-back address bits 31:2
0x2C      ``FENCE_ADDR_HI``        RW      0            [7:0] fence write-back address bits 39:32
0x30      ``FAULT_CAUSE``          RO      0            [3:0] cause of the first fault since the last context reset
0x34      ``FAULT_ADDR_LO``        RO      0            faulting address bits 31:0
0x38      ``FAULT_ADDR_HI``        RO      0            [7:0] faulting address bits 39:32
0x3C      ``MISS_COUNT``           RO      0            segments completed after their deadline
0x40      ``CLASS``                RW      0            [0] deadline class, [1] token bucket enable
0x44      ``WEIGHT``               RW      1            [7:0] DRR weight (0 counts as 1)
0x48      ``QUOTA``                RW      0x0008_0010  [5:0] read quota (0 to 32), [20:16] write quota (0 to 16)
0x4C      ``BUCKET_RATE``          RW      0            [15:0] tokens added each cycle, in 1/256 byte
0x50      ``BUCKET_DEPTH``         RW      0            [23:0] bucket size in bytes
0x54      ``SAVE_BASE_LO``         RW      0            [31:8] save area address bits 31:8
0x58      ``SAVE_BASE_HI``         RW      0            [7:0]
0x5C      ``FLOW_THRESHOLD``       RW      0            [15:0] minimum eigenvalue below which a flow window is singular
0x60+16w  ``WINDOW_BASE_LO``       RW      0            [31:8] base of window w (0 to 3) bits 31:8
0x64+16w  ``WINDOW_BASE_HI``       RW      0            [7:0] base bits 39:32, [16] read enable, [17] write enable
0x68+16w  ``WINDOW_LIMIT_LO``      RW      0x0000_00FF  [31:8] last 256-byte block of the window, bits 31:8 (bits 7:0 read as 0xFF)
0x6C+16w  ``WINDOW_LIMIT_HI``      RW      0            [7:0] limit bits 39:32
0xA0+4i   ``HOMOGRAPHY``           RW      see below    coefficient i (0 to 8) in the order h00 h01 h02 h10 h11 h12 h20 h21 h22
0xC4      ``PARALLAX_SATURATED``   RO      0            blocks whose displacement saturated (see `Parallax`_)
0xC8      ``PARALLAX_NEAR``        RO      0            blocks not splatted because they lay nearer than 100 mm
========  =======================  ======  ===========  ============================================================

The homography resets to the identity (h00, h11 and h22 equal to 0x1000_0000, all others zero).

``PARALLAX_SATURATED`` and ``PARALLAX_NEAR`` are not shadowed. They count the blocks of the context's scatter jobs with parallax enabled. Each job adds its counts in one step when its last segment completes with ``SEG_DONE``, and a job whose context is stopping or stopped by then adds nothing. A job that is displaced or given up and restarted counts each block once, because its counts start again with the job. Both counters wrap at 2^32 and are cleared by a context ``RESET`` and by block reset.

The fault causes are 1 ``WINDOW_RD``, 2 ``WINDOW_WR``, 3 ``RESP_RD``, 4 ``RESP_WR``, 5 ``DESC_TYPE``, 6 ``DESC_ALIGN`` and 7 ``DESC_SIZE``.

Shadow and commit
-----------------

A context is set up by writing its shadow registers and then ``RESET``, which loads the active copy at once, so the descriptor fetch that follows ``ENABLE`` already uses the new windows, quotas and bucket. Later changes go through ``COMMIT``.

Writing ``COMMIT`` sets the context's commit pending flag. The scheduler asks the register block to load a context's active copy in the cycle before it starts any segment of that context on any unit (``cfg_load``). If commit is pending at that moment, every shadowed register of the context is copied to its active copy and the flag is cleared.

A context that cannot reach a segment start would never take its commit that way. An example is a best-effort flow row that waits for tokens from a bucket of rate 0, where only the commit of a new rate could let the row finish. The register block therefore also loads a pending commit 1,024 cycles after the access phase of the ``COMMIT`` write that set the flag, if no ``cfg_load`` has taken it by then. This load behaves exactly like one through ``cfg_load``, and it happens in every state of the context. A ``COMMIT`` written while the flag is already set does not restart the wait, so the flag never reads as set for more than 1,024 cycles after the ``COMMIT`` that set it.

Writes to the shadow copy after ``COMMIT`` and before the load are taken with it. Every shadowed register is copied in the same cycle, so a commit is taken whole. A unit takes its own copy of the fields it uses (the warp unit its homography, the flow unit its threshold and save area base) when its segment starts and keeps that copy until the segment ends, including across a suspension. A load through another unit's segment start or at the end of the wait therefore never changes a strip in progress. The AXI engine and the scheduler always use the active copy, so a load reaches their windows, quotas, bucket, class and weight while segments of the context run. In the example above, the stalled row goes on with the new rate at most 1,024 cycles after the ``COMMIT``. A context reset loads the active copy from the shadow copy at once.

Contexts, rings and jobs
========================

A context runs when its ``ENABLE`` bit and the global ``CONTROL.ENABLE`` are set. The command processor fetches descriptors while ``RING_HEAD`` differs from ``RING_TAIL``, one 128-byte descriptor a read of four beats, and advances ``RING_HEAD`` by one (modulo the ring size) for each descriptor that it has decoded. A ring holds at most its size minus one descriptors; software must not write a tail that passes the head. Jobs of one context start in ring order on each unit, and a job waits for its unit's slot of that context to be free. Jobs of one context on different units run at the same time unless a fence orders them.

The fence counter counts completed signalling jobs. A job with ``WAIT`` set starts only once ``FENCE - WAIT_VALUE``, taken as a signed 32-bit number, is zero or more. A job with ``SIGNAL`` set increments the counter when it completes, then the new value is written as one 32-bit word to the fence address, and ``EVENT.FENCE`` is set when that write is acknowledged if ``IRQ`` is also set in the descriptor. Signals retire in ring order: a signalling job that completes before an earlier signalling job of its context waits for it. A job completes only when all of its writes have been acknowledged.

Setting ``ABORT`` stops the context: jobs not yet started are dropped, running segments are stopped at their next cycle, reads and writes not yet issued are completed at once without being issued, and transactions already issued complete on AXI and are discarded. A request of the context that was already queued for AXI is first valid on ``AR`` or ``AW`` at most one cycle after the access phase of the ``ABORT`` write, not counting cycles in which that channel is held with ``VALID`` high and ``READY`` low, so at most two reads and two writes of the context are issued after it. State is ``STOPPING`` until the context has nothing outstanding on AXI and no unit holds it, then ``STOPPED``, and ``EVENT.STOPPED`` is set. A fault does the same, records ``FAULT_CAUSE`` and ``FAULT_ADDR`` (the first fault only) and sets ``EVENT.FAULT``. Writing ``RESET`` in ``IDLE`` or ``STOPPED`` clears ``RING_HEAD``, ``RING_TAIL``, ``FENCE``, ``FAULT_CAUSE``, ``FAULT_ADDR``, ``MISS_COUNT``, ``PARALLAX_SATURATED``, ``PARALLAX_NEAR``, ``EVENT``, ``ENABLE`` and the commit flag, and the state becomes ``IDLE``. No other context is held up by an abort, a fault or a reset, except for sharing the memory bandwidth of the drained transactions.

.. include:: interface/commands.rst

Descriptors
-----------

A descriptor is 32 little-endian words. Words 0 to 7 are common to every job type.

=====  ========================================================================================
Word   Fields
=====  ========================================================================================
0      [3:0] type (1 pyramid, 2 flow, 3 scatter, 4 warp, 5 depth), [4] ``WAIT``, [5] ``SIGNAL``, [6] ``IRQ``
1      ``WAIT_VALUE``
2, 3   deadline (64-bit time), low word first
4      strip interval (time units between the deadlines of successive warp strips)
5-7    reserved, ignored
=====  ========================================================================================

Warp job (type 4):

=====  ========================================================================================
Word   Fields
=====  ========================================================================================
8      [11:0] width, [27:16] height, in pixels (8 to 2160 each)
9      [0] format (0 RGBA8, 1 RGB10A2), [1] zero field, [2] stream target (ASW_MV), [5:4] stream channel, [14:8] strip rows
10,11  source base (tiled colour), bits 39:0 across word 10 and word 11 [7:0]
12     source pitch in bytes between tile rows
13,14  vector field base
15     vector field pitch in bytes between block rows
16,17  output base (linear)
18     output pitch in bytes between rows
=====  ========================================================================================

Scatter job (type 3):

=====  ========================================================================================
Word   Fields
=====  ========================================================================================
8      [8:0] field width in blocks, [24:16] field height in blocks (1 to 270 each)
9      [9:0] phase, signed, in 1/256 (-256 to 256), [16] depth enable, [17] parallax enable,
       [18] motion enable (used only with parallax enabled)
10,11  source field base; 12 source field pitch
13,14  block depth base; 15 block depth pitch
16,17  destination field base; 18 destination field pitch
19     [15:0] tx, [31:16] ty, signed, 1/16 mm (parallax only)
20     [15:0] tz, signed, 1/16 mm (parallax only)
21     [15:0] focal length f, unsigned, 1/16 pixel (parallax only)
22     [15:0] cx, [31:16] cy, principal point, unsigned, 1/16 pixel (parallax only)
=====  ========================================================================================

The translation t is the displacement of scene points from the newest frame's eye pose to the display pose, in the newest frame's camera axes (x right, y down, z forward). A step of the head forward therefore has a negative tz, and a step to the right a negative tx. Words 19 to 22 are ignored while parallax is disabled.

Depth job (type 5, both variants):

=====  ========================================================================================
Word   Fields
=====  ========================================================================================
8      [11:0] width, [27:16] height of the depth surface, in pixels (8 to 2160 each)
9      [0] format (0 D16, 1 D32F), [1] reversed (1: the largest value is nearest, 0: the
       smallest value is nearest)
10,11  depth surface base (tiled); 12 depth surface pitch in bytes between tile rows
13,14  block depth base; 15 block depth pitch in bytes between block rows
16     ``A``, unsigned, 1/256 mm
17     ``B``, unsigned, units of 2^-24 of full scale
18     [0] ``s`` (0: ``Z = A / (B + d)``, 1: ``Z = A / (B - d)``)
=====  ========================================================================================

``A``, ``B`` and ``s`` match the application's projection, with ``d`` the nearest sample as a fraction of full scale (see `Depth arithmetic`_). For near plane n and far plane f in millimetres, reversed depth has ``A = 256 · f·n / (f - n)``, ``B = 2^24 · n / (f - n)`` and ``s = 0``, and forward depth has ``A = 256 · f·n / (f - n)``, ``B = 2^24 · f / (f - n)`` and ``s = 1``. An infinite far plane gives ``A = 256 · n`` with ``B = 0`` (reversed) or ``B = 2^24`` (forward). For example, a reversed buffer with a near plane of 10 mm and no far plane has ``A = 2,560``, ``B = 0`` and ``s = 0``.

Pyramid job (type 1, ASW_FLOW):

=====  ========================================================================================
Word   Fields
=====  ========================================================================================
8      [11:0] width, [27:16] height of the full-resolution frame (16 to 2160 each)
9      [0] format, [5:4] last level built (0 to 3)
10,11  source base (tiled colour); 12 source pitch
13,14  pyramid base (layout under `Memory formats`_)
=====  ========================================================================================

Flow job (type 2, ASW_FLOW):

=====  ========================================================================================
Word   Fields
=====  ========================================================================================
8      [11:0] width, [27:16] height of pyramid level 0 (8 to 1080 each)
9      [5:4] top level (0 to 3)
10,11  pyramid of the newest frame (I); 12, 13 pyramid of the frame before it (J)
14,15  scratch base for the coarser fields
16,17  output field base; 18 output field pitch
=====  ========================================================================================

All base addresses and pitches must be multiples of 256; a pitch must also cover one row of its surface. A descriptor is malformed, and faults its context with the cause given, when:

========================================================================  ==============
Condition                                                                 Cause
========================================================================  ==============
type outside 1 to 5, a flow or pyramid job in ASW_MV, a stream target     ``DESC_TYPE``
in ASW_FLOW
a base or pitch with any of bits 7:0 set                                  ``DESC_ALIGN``
a size outside its range, a pitch smaller than a row, strip rows not a    ``DESC_SIZE``
multiple of 8 in 8 to 64, a stream strip other than 8 or 16 rows, a
phase outside -256 to 256, a scatter job with parallax enabled and
depth disabled
========================================================================  ==============

Memory formats
==============

==============  ====================================================================================================
Surface         Layout
==============  ====================================================================================================
colour          8x8 tiles of 256 bytes; texel (x, y) at base + (y/8)·pitch + (x/8)·256 + ((y mod 8)·8 + x mod 8)·4
luma level      8x8 tiles of 64 bytes of 8-bit luma; pixel (x, y) at base + (y/8)·pitch + (x/8)·64 + (y mod 8)·8 + x mod 8
vector field    one word per 8x8 block at base + by·pitch + bx·4: [11:0] vx, [23:12] vy (signed, 1/16 pixel), [31:24] flags. Bytes of a row past its last block's word are never written.
block depth     one 16-bit code per 8x8 block at base + by·pitch + bx·2, smaller is nearer
D16 depth       8x8 tiles of 128 bytes; sample (x, y) at base + (y/8)·pitch + (x/8)·128 + ((y mod 8)·8 + x mod 8)·2
D32F depth      8x8 tiles of 256 bytes; sample (x, y) at base + (y/8)·pitch + (x/8)·256 + ((y mod 8)·8 + x mod 8)·4
warp output     linear, pixel (x, y) at base + y·pitch + x·4, in the source format
descriptor      ring of 2^RING_SIZE descriptors of 128 bytes at the ring base
==============  ====================================================================================================

RGBA8 keeps R in bits 7:0, G in 15:8, B in 23:16 and A in 31:24. RGB10A2 keeps R in 9:0, G in 19:10, B in 29:20 and A in 31:30.

Vectors are anchored to the newest frame: the vector stored for block b says that the content at b in the newest frame was at b minus the vector in the frame before it. Application-supplied fields follow the same rule. The flags byte carries the flow confidence in the flow output, and in the scatter output bit 7 marks a block that no splat reached and no fill covered (its vector is zero).

A D16 sample is a 16-bit unsigned fraction of full scale and a D32F sample is an IEEE 754 single, both little-endian. One 256-byte block of a D16 surface holds two neighbouring tiles, 2i and 2i + 1 of a tile row, and one of a D32F surface holds one tile.

The block depth code is an unsigned float of millimetres with the exponent e in bits 15:11 and the mantissa m in bits 10:0. For e from 1 to 31 it stands for ``(2048 + m) · 2^(e - 16)`` mm, and for e = 0 for ``m · 2^-15`` mm. 0xFFFF is the far value, a block at infinity that gets no parallax, and 0xFFFE is the largest finite code, 134,152,192 mm. Codes order like the depths they stand for, so a smaller code is always nearer. For example, 0x87A0 (e = 16, m = 1952) is 4,000 mm, 0x5A00 (e = 11, m = 512) is 80 mm and 0x0800 is 1/16 mm. Near the eye the steps are fine: between 128 mm and 256 mm (e = 12) they are 1/16 mm.

A pyramid surface holds levels 0 to 3 back to back. Level l has width ``W_l = ceil(W_{l-1} / 2)`` (level 0 being half the full-resolution width, rounded up), the same for height, a pitch of ``ceil(ceil(W_l / 8) · 64 / 256) · 256`` bytes, and starts at the pyramid base plus the sizes of the levels below it, each size being its pitch times ``ceil(H_l / 8)``. The pad pixels of a partial tile hold free values, and the bytes of a tile row past its last tile are never written.

Memory interface
================

AXI IDs are {context, stream}: bits 5:3 hold the context and bits 2:0 the stream. Read and write IDs are separate. Every unit's port has a stream of its own, except that the depth unit's read port issues on the pyramid's read stream 4, because the eight read stream numbers are all taken.

=========  =======  ======================  =======  ======================
Read port  Stream   Unit                    Write    Unit
=========  =======  ======================  =======  ======================
0          0        command processor       0        command processor
1          1        tile cache (texels)     1        strip writer
2          2        warp vector cache       2        scatter
3          3        scatter                 3        pyramid
4          4        pyramid                 4        flow solver
5          5        flow I rows             5        depth unit
6          6        flow J tiles
7          7        flow fields and state
8          4        depth unit
=========  =======  ======================  =======  ======================

Write ports and write streams are the same numbers.

Because AXI keeps the order of one ID only, a unit waits for every write response of a surface before it reads that surface back, and a job completes only after all its write responses have returned. The AXI engine gives no order between a write and a later read.

.. include:: interface/memory.rst

Scheduling
==========

.. include:: interface/scheduling.rst

Warp arithmetic
===============

This section defines the warp datapath bit for bit. All shifts written ``>>>`` are arithmetic (floor), ``clamp(v, lo, hi)`` saturates, and every intermediate is wide enough to be exact unless a truncation is written.

Output pixel (x, y) of a warp job, with ``0 <= x < W`` and ``0 <= y < H``, is computed as follows. Let ``U = 2x + 1`` and ``V = 2y + 1``, the doubled pixel centre. With the coefficients of the job's homography snapshot read as signed 32-bit integers,

* ``X = h00·U + h01·V + h02·2^13``, the source x numerator in units of 2^-29 pixel,
* ``Y = h10·U + h11·V + h12·2^13``, likewise,
* ``D = h20·U + h21·V + h22·2^13``, the denominator in units of 2^-41.

h00, h01, h10, h11 and h22 carry 28 fraction bits, h02 and h12 carry 16, and h20 and h21 carry 40. The identity matrix therefore gives ``X = U·2^28``, ``D = 2^41`` and a source position equal to the output pixel centre. All three sums are exact in 48 bits.

Reciprocal
----------

``D`` is clamped below to ``2^37`` (a plane at or behind the eye lands on the frame edge) and above to ``2^47 - 1``. With 32-bit coefficients and 13-bit coordinates ``|D|`` stays below 2^45, so the upper clamp only bounds the hardware. Let ``k`` be the index of its leading one (37 to 46), and ``M = D >> (k - 23)`` its 24-bit mantissa (``2^23 <= M < 2^24``). The reciprocal unit computes ``R``, with ``R / 2^24`` close to ``2^23 / M``:

#. Seed ``S = T[M[22:15]]`` from a 256-entry table, ``T[i] = floor((2^26 / (513 + 2i) + 1) / 2)`` (round half up of ``2^25 / (513 + 2i)``), 16 bits.
#. ``E1 = (2^40 - M·S) >> 16`` (24 bits), ``R1 = (S·E1) >> 15`` (25 bits).
#. ``E2 = (2^48 - M·R1) >> 23`` (25 bits), ``R = (R1·E2 + 2^23) >> 24`` (25 bits).

The relative error of ``R`` is at most 1.00001·2^-23 over the whole mantissa range (the largest mantissas come closest), and ``M = 2^23`` gives ``R = 2^24`` exactly.

The same unit serves the flow solver, the depth unit and the scatter's parallax, which feed it a normalized 24-bit mantissa directly.

Source position
---------------

``A = clamp(X >>> (k - 20), -2^23, 2^23 - 1)`` and ``B = clamp(Y >>> (k - 20), -2^23, 2^23 - 1)``. The projected position in 1/256 pixel is ``Px = (A·R + 2^23) >>> 24`` and ``Py = (B·R + 2^23) >>> 24``. For the identity, ``Px = 128·U``, the pixel centre, so an identity warp with a zero field copies the source exactly.

Vector lookup
-------------

Unless the job has a zero field, the vector field is sampled bilinearly at (Px, Py). Block centres sit at pixel 8·b + 4, so with ``Fx = Px - 1024``, the block column is ``bx = Fx >>> 11`` and the weight fraction ``fx = (Fx >>> 7) & 15`` (sixteenths of a block); likewise ``by`` and ``fy``. The four blocks read are columns ``clamp(bx, 0, BW-1)`` and ``clamp(bx + 1, 0, BW-1)`` and rows ``clamp(by, 0, BH-1)`` and ``clamp(by + 1, 0, BH-1)``, with ``BW = ceil(W / 8)`` and ``BH = ceil(H / 8)``, so no read leaves the field. Here v00 is the vector of block (clamped bx, clamped by), v10 that of the next column, v01 that of the next row and v11 the diagonal one. The weights come from a constant table indexed by (fx, fy):

* ``w00 = (16 - fx)(16 - fy)``, ``w10 = fx(16 - fy)``, ``w01 = (16 - fx)fy``, ``w11 = fx·fy``, which sum to 256.

Each component is ``V = (w00·v00 + w10·v10 + w01·v01 + w11·v11 + 8) >>> 4`` in 1/256 pixel, where the v are the 12-bit signed components in 1/16 pixel. The flags byte is ignored. For a zero field, V is zero and the job reads no vectors, so its field base needs no window.

Source sample and edge clamp
----------------------------

The sample position, relative to texel centres, is ``Sx = clamp(Px - Vx - 128, 0, 256·(W - 1))`` and ``Sy = clamp(Py - Vy - 128, 0, 256·(H - 1))``. The texels read are ``x0 = Sx >> 8``, ``x1 = min(x0 + 1, W - 1)``, ``y0 = Sy >> 8`` and ``y1 = min(y0 + 1, H - 1)``, with fractions ``ax = Sx & 255`` and ``ay = Sy & 255``.

Texel filter
------------

Each channel c (8-bit R, G, B, A for RGBA8; 10-bit R, G, B and 2-bit A for RGB10A2) is filtered as

* ``top = c(x0,y0)·(256 - ax) + c(x1,y0)·ax``,
* ``bottom = c(x0,y1)·(256 - ax) + c(x1,y1)·ax``,
* ``out = (top·(256 - ay) + bottom·ay + 2^15) >> 16``.

The output pixel keeps the source format. Only the bytes of pixels inside the frame are written, so the padding of a row beyond ``4·W`` bytes is never touched. The stream carries RGBA8, converting RGB10A2 channels by ``min((c + 2) >> 2, 255)`` and alpha by ``a · 85``.

Walk order
----------

A strip of a warp job covers output rows ``s·R`` to ``min((s+1)·R, H) - 1`` for strip rows R. Inside a strip the warp walks column blocks of 64 pixels from left to right, and inside a column block it walks rows from top to bottom, four pixels a clock. A row of one column block is a row segment; the last column block is ``W - 64·floor((W - 1)/64)`` pixels wide. Row segment ``t`` of a strip is column block ``t / rows`` and row ``t mod rows`` of it, where rows is the strip's row count. The output memory holds the strip's pixels only once they are all written, and the order of writes within a strip is free.

.. include:: interface/stream.rst

Scatter, pyramid and flow
=========================

.. include:: interface/flow.rst

Depth unit
==========

.. include:: interface/depth.rst

Internal interfaces
===================

.. include:: interface/internal.rst
