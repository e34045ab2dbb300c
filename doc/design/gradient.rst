=============
Gradient unit
=============

The gradient unit (``asw_grad``) computes, for one block iteration of the flow solver, the structure tensor sums ``Gxx``, ``Gxy`` and ``Gyy`` and the mismatch sums ``bx`` and ``by`` over the block's 5x5 window, exactly as the Flow section of the interface specification writes them. It takes I from a line buffer that holds the tile rows around the current block row, and J from a 32 KiB cache of luma tiles, because the J patch moves with the block's vector. Results leave in command order, one for every block command.

The unit is a chain of the parts below, and only the line buffer loader and the J tag stage talk to memory.

==================  ====================  ==================================================================
Part                Module                Work
==================  ====================  ==================================================================
command FIFO        ``asw_fifo``          four commands
front               ``asw_grad_front``    row set-up, block geometry with every coordinate clamped
line buffer loader  ``asw_grad_iload``    I slot tags and use counts, tile row reads on stream 5
J tag stage         ``asw_grad_jtag``     J lookup, allocation and fills on stream 6
block FIFO          ``asw_skid``,         64 blocks behind a skid register, covers the J read latency
                    ``asw_fifo_ram``
data stage          ``asw_grad_gather``   I and J RAMs, reads the window of one block
sum pipeline        ``asw_grad_sums``     differences, bilinear J, products and sums, result FIFO
==================  ====================  ==================================================================

Row commands
============

A block row j reads I rows 4j-1 to 4j+5, clamped to the level, and these lie in at most two neighbouring tile rows (rows 8t to 8t+7 form tile row t). Block row 6 of a 64-pixel-high level, for example, needs rows 23 to 29, which are tile rows 2 and 3, and block row 7 needs rows 27 to 33, tile rows 3 and 4. The buffer has three slots, and tile row t always goes to slot t mod 3, so the two tile rows of a block row never share a slot and the third slot can be loaded while the previous row's blocks still read theirs.

The front takes a row command in a few cycles. It works out the row geometry, asks the loader for the low and then the high tile row, and, when the J surface changed, sends a surface mark down the J path. A slot that already holds its tile row of the current I surface is kept, so sweeping the rows of a level in order loads every tile row exactly once. Otherwise the slot is loaded once no queued block uses it and its previous load has completed. The I surface is the context, base, pitch and width of the row command, and a change of any of them, or ``invalidate``, drops every slot tag.

The loader reads a tile row as 256-byte bursts, ``ceil(W / 32)`` of them for a level W pixels wide, with the slot and the burst number in the tag. Every beat is one half tile (four rows of eight pixels). Beats are registered on arrival and written into the line buffer a cycle later. A slot counts its missing beats, and a burst that ends early with a single error or discard beat removes the beats it will never send.

Block commands
==============

The front turns a block command into a block record over two stages, the clamped coordinates first and the RAM words and pixel picks second. Every pixel of the 7x7 I window and of the 6x6 J patch is clamped to the level on its own, and the record names, for each of up to three half-tile rows, the RAM words to read and, for each window row and column, where its pixel sits in what those reads return. The J patch starts at the window origin plus ``n = d >>> 5`` on each axis, and the bilinear weights use ``f = d & 31``, one set for the block. Each record also counts as a use of its two I slots until the data stage has read them.

J cache
=======

A J line holds a pair of horizontally adjacent tiles (tiles 2p and 2p+1 of a tile row), 128 bytes that come in one burst. The line is named by the pair p and the tile row t. A clamped 6x6 patch always lies in at most two tile columns and two tile rows, which means at most two pairs by two tile rows, and these four lines have different parities of p and t.

=====================  ============================================================
Item                   Value
=====================  ============================================================
lines                  256 of 128 bytes, 32 KiB
classes                four, class ``2·(t mod 2) + (p mod 2)``
sets                   8 a class, set ``(p >> 1) mod 8``
ways                   8, victim a free unused way, else the next free way after a
                       per-class pointer
tag                    context, p and t, within the context's current J surface
fill                   one 4-beat read of ``j_base + t·pitch + 128·p``, tag = line
=====================  ============================================================

The four lookups of a block therefore fall in four classes and are made in one cycle, from keys formed as the block enters the stage. A miss chooses a free way, and the choice is registered and takes effect the next cycle, so a block's misses are allocated one every two cycles. The allocation requests the pair, and the block moves on to the block FIFO without waiting for the data, which is how hits pass misses. A line counts the queued blocks that will read it and is marked busy until its fill has ended, and only a line that is neither pending nor busy can be replaced. When every way of a set is pending, the tag stage waits for the data stage to release one. The product ``t·pitch`` is 8 by 8 bits, because pitches are multiples of 256, and the address is formed in three stages behind the allocation, which reserves room in a four-entry request FIFO.

Each line also holds the context that filled it, and a lookup hits only a line of the current surface's context. The tag has no base. Instead the front sends a surface mark, in order with the blocks, whenever the context, J base or pitch changes and on ``invalidate``. The mark makes its context and surface current, and a mark with ``invalidate`` drops every line of its own context. Lines of other contexts stay valid, so a context that gets the unit back after another context's rows still finds the lines that were not evicted in between. The flow unit sets ``invalidate`` on the first row of every level, which is where the J surface of a context changes, and only there. A restore in the middle of a level therefore keeps the context's lines. An assertion in the front checks the rule, because a row of a context that opens a J base or pitch other than its last one without ``invalidate`` would hit that context's old lines.

For example, context 2 runs rows 5 and 6 of level 0 and fills about 30 lines a row, then context 5 runs one row of its level 1. Context 5's mark drops none of context 2's lines, and its fills take unused ways first and then rotate through the free ways. When context 2 resumes at row 7, its mark without ``invalidate`` makes context 2 current again, and the lines of row 6 that context 5 did not evict hit. Lines that are still pending or busy are kept from reuse as before, so blocks of the old surface already in the FIFO still read their data. A fill that ends with an error or a discard drops its line and writes nothing.

Because lines survive between segments, the J pyramid of a context must not change while a flow job of that context is unfinished. This is part of the specification (see the Flow section, Segments and saving).

Data stage
==========

The line buffer and the J data are each two ``asw_ram_1p`` banks of 256-bit words, one bank for even and one for odd tile columns, one word for a half tile. Any two neighbouring tiles are in different banks, so one cycle reads the same half-tile row of both, which is 4 rows by 16 pixels. A 7-row I window and a 6-row J patch each span at most three half-tile rows, so a block needs at most three read cycles in each store, and the two stores are read side by side.

================  ====================  =======  =====================================
Store             RAM                   Words    Word address
================  ====================  =======  =====================================
line buffer       2 x ``asw_ram_1p``    408      ``136·slot + 2·(tile >> 1) + half``
J data            2 x ``asw_ram_1p``    512      ``2·line + half``
block FIFO        ``asw_ram_1r1w``      64       246-bit block record
================  ====================  =======  =====================================

With macros enabled, each bank maps to two ``fakeram7_256x256`` and the block FIFO to four ``fakeregfile_64x64``, which is eight one-port macros and four register files in all. The J tags, use counts and fill state are about 6,600 flops, and the two window registers about 1,400.

A block starts when its J lines are no longer busy, its I slots are loaded and the window register is free. Fill beats are never held back, because completions cannot be, and a read of a store waits while a beat is written into it. Each returned read fills the window rows that come from it, picking pixels out of the 16 columns by the clamped coordinate's low four bits. Once the last read is in, the window goes to the sum pipeline and the block releases its J lines and I slots.

A window starts in the sum pipeline only when the four-entry result FIFO has room for its result. The result port is driven from an output register behind that FIFO.

Sum pipeline
============

The window is walked one window row a cycle through five lanes, so a block takes five cycles.

=====  ==================================================================================
Stage  Work
=====  ==================================================================================
1      select the I taps left, right, up, down and centre, and the 2x2 J taps, of each lane
2      ``Ix``, ``Iy``, horizontal J taps ``(32 - fx)·J0 + fx·J1`` (8 by 6 bits)
3      vertical J taps ``(32 - fy)·H0 + fy·H1``, which gives ``Jw``
4      ``It = ((Jw + 128) >> 8) - 4·I``
5      the five products of each lane (at most 9 by 12 bits)
6      lanes added in pairs
7      the five lane sums
8      accumulate over the five rows
=====  ==================================================================================

Taking the horizontal taps first gives the same integer as the four-term sum of the specification, because every step is exact.

Stop, idle and reset
====================

While ``i_stop`` of a context is high, the front drops its row commands and the blocks of a row it opened, and a row whose context has been stopped stays dropped until the next row command. Blocks of the context that are already inside run through the pipeline with the data they get, because in-flight reads of a stopped context complete with ``CPL_DISCARD`` and are not written. Their results are dropped without a handshake, at the head of the result FIFO or in the output register, whichever holds them when the stop is seen. ``o_idle`` is high when every FIFO and stage is empty, no line is busy and no I beat is missing. It is registered, so it rises a cycle after the unit has drained, and it is low in the cycle after a command is taken. While ``i_rst_n`` is low, ``o_cmd_ready``, ``o_result_valid`` and both request valids are low.

Throughput
==========

The sum pipeline takes a block every five cycles, but the data stage needs six: a start cycle, three read cycles, the cycle that captures the last read and the hand-over of the window. In steady state a block iteration is therefore done every six cycles, or every five when a block needs fewer reads. The ``grad_perf`` test of ``make test`` sweeps a 1080x40 level row by row, twice per row, with a fixed read latency of 200 cycles and no backpressure, and measured 0.164 block iterations a clock against the required 0.125 (one every 8 clocks). Row changes and fill writes, which hold up the reads of their store for a cycle, cost little at this size.

Known limits
============

* The unit sits in the flow path of ``asw_flow_top`` (``asw_core_flow_path``), so ``make synth`` times it with that top. A synthesis of the unit alone with the project's synthesis script, outside the make targets, left the least margin on ``o_idle`` (an AND of every stage's busy flag), the lane products and the vertical J taps, the line buffer's use counts, and the row state of the front.
* The I line buffer still holds one context. Two contexts that alternate rows reload the one or two tile rows of each row after every switch (about 63 bursts at 1080 pixels).
* A block command that arrives before any row command, or for a row whose context was stopped, is dropped without a result.
* Results of a context whose fill ends with ``CPL_ERROR`` are computed from stale data and delivered unless ``i_stop`` of that context has risen by the time they reach the output.
