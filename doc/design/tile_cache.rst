==========
Tile cache
==========

The tile cache (``asw_tc``) serves the warp pipeline's texel requests. A request carries four bilinear quads, sixteen texels in all, and the cache returns their 32-bit words in request order. It holds 64 KiB as 256 lines of one 8x8 tile each and reads sixteen banks at once. A request whose texels lie inside a 16x16 window is served in one clock when its tiles are present. Misses do not stop the hits behind them: a tag stage runs ahead, requests the fills and queues its work for a data stage that reads the banks once the fills have landed.

Organisation
============

A line holds one tile of the source surface, tile (tx, ty) being the 8x8 texels from (8tx, 8ty). Its tag is the context and the tile's address, bits 39:8 of ``src_base + ty·src_pitch + tx·256``, and lines of different contexts never match each other. Texels are stored as 32-bit words whatever their format.

==============================  ===========================================================
Item                            Value
==============================  ===========================================================
lines                           256, in 16 classes of 16 ways
class of tile (tx, ty)          (tx + 6·ty) mod 16
bank of half-tile (tx, 2ty+h)   (tx + 3·(2ty+h)) mod 16, which is the class plus 3h
bank                            four ``asw_ram_1p`` of 32 x 256 bits, one per texel row
bank word of a half-tile        h·16 + way
request FIFO                    256 passes in ``asw_fifo_ram``
fills in flight                 at most 32
==============================  ===========================================================

Because the bank of a half-tile is its class plus 3h, the top half of a line of class c is always in bank c and its bottom half in bank c+3. Bank b therefore holds the top halves of class b in words 0 to 15 and the bottom halves of class b-3 in words 16 to 31. A 256-byte fill arrives as eight 32-byte beats, beat r holding texel row r of the tile. A beat is written to one row RAM of one bank, and this is why a bank is four RAMs of one texel row each: the macros have no write mask.

Why the skew works
==================

This is the block-skewed memory of EM-Cube (EM-Cube: An Architecture for Low-Cost Real-Time Volume Rendering, section 5.3): a whole block comes in one burst, and blocks rather than texels are skewed across the banks.

A 16x16 window touches at most three tile columns and five half-tile rows. With tx = t, t+1, t+2 and half-tile rows u to u+4, the banks are t + 3u plus the offsets {0, 1, 2} + {0, 3, 6, 9, 12}, which are 0 to 14, so the at most 15 half-tiles fall in 15 different banks. The at most nine tiles of the window, in tile rows v to v+2, have classes t + 6v plus {0, 1, 2} + {0, 6, 12}, which are nine different values, and their tags are compared in one cycle.

For example, four quads inside the window from (20, 13) to (35, 28) touch tiles 2 to 4 in x and 1 to 3 in y, and half-tile rows 3 to 7. The classes are 8, 9, 10, 14, 15, 0, 4, 5 and 6, and the banks run from 2 + 3·3 = 11 up to 4 + 3·7 = 25, that is 11 to 15 and 0 to 9.

A footprint six half-tile rows tall would wrap: offsets 15 and 16 land on banks already used. Such footprints, and wider ones, are served as described under what serializes.

Pipeline
========

A hit takes fourteen cycles from the request handshake to the response.

==================  ==================  ====================================================================
Stage               Module              Work
==================  ==================  ====================================================================
input               ``asw_tc_front``    ``asw_skid``, so ``o_req_ready`` is a register
decode              ``asw_tc_front``    tile coordinates and class, ty·pitch as two 9x12 partial products
row                 ``asw_tc_front``    row offsets, the sum of the two partial products
pass                ``asw_tc_front``    tile addresses (base + row offset + tx) and pairwise tile and class
                                        compares, then one tag pass a cycle
tag                 ``asw_tc_tags``     compare the 16 ways of every class used, allocate misses, mark the
                                        pass as a use of its lines
pass register       ``asw_tc_tags``     holds the tagged pass and pushes it into the request FIFO
request FIFO        ``asw_fifo_ram``    256 passes (385 bits each)
input register      ``asw_tc_data``     takes the FIFO head
issue               ``asw_tc_data``     decode the pass, wait until every line of it is filled, issue one or
                                        two bank cycles, release the lines
access              ``asw_tc_bank``     each bank registers its row reads and fill write, then runs its RAMs,
                                        and registers the row and column that each texel lane takes from it
pick                ``asw_tc_bank``     each bank picks the words of the lanes that hit it from its four row
                                        outputs, and gives zero to the others
gather              ``asw_tc_data``     OR the sixteen banks' picks of each lane and merge the passes of one
                                        request
response            ``asw_tc_data``     five-entry ``asw_fifo``, which the issue stage never overfills, then
                                        ``asw_skid``, so the response port comes from registers
==================  ==================  ====================================================================

The gather crossbar lets every texel come from any of 512 words (16 banks, 4 rows, 8 columns), and it is most of the logic of the cache. It is split at the banks: each bank picks one of its 32 words for every lane, and the gather then takes the one bank that the lane hit.

What serializes
===============

Tag passes
----------

The pass stage sends every class's first pending tile in the same pass. Each texel in one of those tiles is served, and the others wait for the next pass. A request therefore takes as many passes as the largest number of different tiles that share one class. For example, lanes at x = 0, 40, 80 and 120 of one row touch tiles 0, 5, 10 and 15 in classes 0, 5, 10 and 15, and need one pass, whereas lanes at x = 0 and 128 both touch class 0 and need two.

Bank cycles
-----------

In one pass every class has at most one line, so a bank can be asked for at most two half-tiles: the top half of its own class and the bottom half of the class three below. When a pass needs both, the issue stage reads the top halves first and the clashing bottom halves in a second cycle. For example, texels in rows 0 to 3 of tile (5, 0) (class 5, bank 5) and in rows 4 to 7 of tile (2, 0) (class 2, bottom half in bank 5) take two bank cycles.

Stalls
------

The tag stage stops only when a missing tile finds no line of its class without queued uses, when the pass would take the fills in flight past 32, or when the pass register is full because the request FIFO is. The issue stage waits for fills, for room in the response FIFO, and for a forced fill beat that needs a row it is about to read.

Misses and fills
================

Every line has a count of queued uses. The tag stage adds one for every pass that refers to the line, and the issue stage takes it off when it issues the pass's last bank cycle. A line is replaced only when its count is zero, so a queued pass always finds the tile it was given. The victim is picked by round robin (``asw_rr_arb``) over the ways with no queued uses, preferring lines that hold no tile. Both the use and the release reach the count a cycle late, through registers. A line counts as busy while its use is in that register, and a released line stays busy for one more cycle, which only delays its reuse.

An allocated line is marked not filled and flagged for a fill. The fill port picks one flagged line a cycle, round robin over the classes, and reads its tag out into the read request in the next cycle. The picked line keeps its tag in between, because it has queued uses. The request's tag is the line number (class and way). Completions of one context return in request order with the beats of a burst together, so a beat counter per context gives each beat its tile row. Beats wait in a four-entry queue and are written when their row RAM is not being read. The issue stage gives way to the queue's head once three beats are waiting or the head has waited four cycles. A line is marked filled when its last beat is written.

The write of a beat and the reads of a bank cycle are decided in the same cycle and registered together in the banks, so they reach the RAMs in the next cycle. The conflict check therefore still compares the reads and the write that meet at the RAM. A line is marked filled in the cycle after its last beat was decided, and a pass issued then reads the RAMs a cycle after the beat was written.

Invalidation, stop and failed fills
===================================

``i_invalidate_valid`` clears the valid bit of every line of the context one cycle after it is seen, and a line of that context allocated in that same cycle stays valid, because its fill is requested later. A request accepted in the cycle of the invalidate or later never hits a line whose fill was requested before it. Requests accepted earlier may see data from either side. A dropped line that still has queued uses keeps its data for them and is reused once its count is zero, always for a new tag.

``i_stop`` clears the context's lines in every cycle it is high. A pass of a stopped context touches no line and returns undefined texels, so the warp pipeline drains in order.

A fill that completes with ``CPL_ERROR`` or ``CPL_DISCARD`` on any beat is marked filled and invalid. The passes waiting for it return undefined texels, and the next request for the tile fetches it again. The line stops hitting at most 22 cycles after the fill's last beat (one register, then at most four queued beats that each wait at most five cycles).

Timing
======

The cache is pipelined for 575 MHz at the slow corner. A 32-bit sum takes most of a cycle, so every 32-bit carry chain has a stage of its own, and high fan-outs leave from registers. These stages were added for that reason:

* The tile address is spread over the decode, row and pass stages (two 9x12 partial products, their sum, then base + row offset + tx).
* The tagged pass is registered before it enters the request FIFO, because the write enable of the FIFO's register-file macros has a long setup and would otherwise follow the tag compare, the victim pick and the fill count.
* Each bank registers its own copy of the fill beat. The beat queue then drives sixteen registers rather than the write data of all 64 row RAMs.
* The data stage registers the FIFO head before the pass decode, and the response leaves through ``asw_skid``.
* The fill port registers its pick before the tag is read out, and the counts of queued uses are updated from registers.
* Each bank picks the lanes' words from its own RAM outputs and registers them, and it registers the lanes' selects a cycle earlier. The 64 RAMs spread over the whole block, and in the layout of the cache the path from a RAM output through the 512-word crossbar to the response queue missed the clock by 590 ps after the clock tree, most of it wire. With the pick stage only registers drive the wires across the block. The response queue holds one more entry for the extra stage in flight, so hits still run at one request a clock.

Assertions
==========

Each module ends with concurrent assertions. Between them they check that:

* no count of queued uses underflows or overflows;
* no line with queued uses is replaced;
* at most 32 fills are in flight and at most 32 reads are outstanding on the read port;
* the request FIFO, the response FIFO and the beat queue never overflow;
* responses leave in request order;
* a forced beat is written, and a fill completes only for a line that waits for one;
* every tag is unique in its class;
* a bank row is never read and written in the same cycle.

Testbench
=========

``dv/unit/tc/tb_asw_tc.sv`` (file list ``dv/unit/tc/tb.f``) holds a random 2 MiB memory image, repeated through the 40-bit address space, with an XOR salt for every context and frame so that two contexts at the same addresses, or a stale frame, give different words. Its read-port responder completes in order for each context, interleaves beats across contexts, takes a fill's data when it accepts the request, and has random or fixed latency, random ready, and error and discard injection. Every texel is checked against the image, except texels that the interface leaves undefined (a stopped context, or a tile whose fill failed while the request was in flight). The final line is ``TEST PASSED: <name>`` or ``TEST FAILED: <name>``, and ``+test=NAME`` runs one test.

============  ===================================================================================
Test          What it does
============  ===================================================================================
hit_rate      warms a 40x40 region, then 2,000 window requests inside it must never stall
general       two-bank-cycle passes, and arbitrary and minified footprints that need several passes
address       pitches of 4,096 tiles and more, and bases just below a carry out of the low 12 bits of
              the tile address, so that every part of the address sum is used
full_class    24 tiles of class 0 at 300 cycles of latency; a 17th line of the class is filled only
              after one of the first 16 is free
beat_queue    fills of class-0 tiles land while hits read the same bank rows, so beats must be forced
random        mixed footprints for two contexts, latency 20 to 400, ready at 70%
two_contexts  two contexts on the same addresses
invalidate    two contexts on the same addresses, one invalidated every 400 requests
stop          stop of one context in mid-stream, three times, while the other runs
errors        8% of fills fail, as one beat or partway through a burst
reset         reset in mid-traffic, and a request in the first cycle after it
walk          warp-like walk (see below) at a fixed latency of 200 cycles
============  ===================================================================================

The walk covers 64-pixel column blocks of two 32-row strips 512 pixels wide, four pixels a request. Each source position is rotated by 5 degrees and moved by a smooth vector field of up to 32 pixels. The figures below were measured by ``make verilator-test`` (test ``tc_unit``, seed 1), and the rate counts requests from the first request handshake to the last response.

===========================================  ===============================
Run                                          Requests a clock
===========================================  ===============================
hits inside a 16x16 window                   1.000 (no stall in 2,000)
walk, read port ready always                 0.891 (3.56 pixels)
walk, read port ready 80%                    0.891 (3.56 pixels)
walk, response ready 80%                     0.764 (bounded by the ready)
===========================================  ===============================

The warp's target is 3.4 pixels a clock over a full eye, which needs 0.85 requests a clock from the cache. The walk test fails below that rate with the response always ready. The walk is the cache's share of that target only, and the full-eye run belongs to the top-level tests.
