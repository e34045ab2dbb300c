The AXI engine (``asw_axi_engine``) turns the requests of the units' memory ports into AXI bursts. Every request goes through the same three steps. Arbitration grants at most one read and one write a cycle, the window check tests the granted burst against its context's windows, and the issue step places it on AR or AW and records its tag in the tracker. Responses are matched to the oldest outstanding transaction of their ID and completed to the port that made the request (see `Shared read stream`_). Reads and writes are arbitrated separately, so a read and a write can be granted in the same cycle.

Each port buffers up to two requests and serves them in order, so a request that cannot be granted holds back the requests behind it on the same port. The ports become ready in the second cycle after reset is released.

There are nine read ports and six write ports. Every port belongs to one scheduler unit, whose boost it follows, and the port rather than the stream number decides everything that concerns the unit: boost, give-up discard, pending and waiting flags, and the flow unit's byte counter. The command processor's ports belong to none and are never boosted.

==========  ====================================================  ==========================
Unit        Read ports (stream)                                   Write ports (stream)
==========  ====================================================  ==========================
warp        1 texels (1), 2 vectors (2)                           1 output (1)
scatter     3 (3)                                                 2 (2)
pyramid     4 (4)                                                 3 (3)
flow        5 I rows (5), 6 J tiles (6), 7 fields and state (7)   4 (4)
depth       8 (4)                                                 5 (5)
none        0 command processor (0)                               0 command processor (0)
==========  ====================================================  ==========================

A request is boosted when ``i_boost[u][c]`` is high for its context ``c`` and the unit ``u`` of its port. We speak of boosted and unboosted streams of a context in that sense, a stream here being the traffic of one port. The boost of one unit never changes how the context's requests on other streams are served.

Bursts
------

A request asks for ``len + 1`` beats of 32 bytes (1 to 8) at a 32-byte aligned address, and the burst must not cross a 256-byte boundary. It is issued unchanged as an INCR burst (``AxADDR`` the request address, ``AxLEN`` equal to ``len``, ``AxSIZE`` 5). A request that breaks the alignment or the boundary rule is treated as lying outside every window.

Window check
------------

Window ``w`` of a context covers the 256-byte blocks from ``WINDOW_BASE[39:8]`` to ``WINDOW_LIMIT[39:8]`` inclusive, so its byte range is ``base & ~0xFF`` to ``limit | 0xFF``. A read is issued only if its whole burst lies inside one window of its context whose read enable is set, and a write only if it lies inside one whose write enable is set. Because a burst stays inside one 256-byte block, the test is ``base[39:8] <= addr[39:8] <= limit[39:8]``. Windows may overlap. A window whose base lies above its limit covers nothing.

For example, a window with base 0x1_0000_0000 and limit 0x1_0000_3F00 covers 0x1_0000_0000 to 0x1_0000_3FFF. An 8-beat read at 0x1_0000_3F00 passes, and a 1-beat read at 0x1_0000_4000 misses.

A request that misses is never issued. It faults its context with cause ``WINDOW_RD`` or ``WINDOW_WR`` and the request address as the fault address, and it completes with status ``CPL_ERROR``. The check uses the active copy of the windows at the time of the check, one cycle or more after the grant.

Limits
------

The engine counts a transaction from its grant until its last ``R`` beat or its ``B`` response has been matched, or until the issue step drops it. On AXI this means that the transactions between the address handshake and the last ``R`` beat or the ``B`` response never exceed any of these limits.

=====================  ===============================================  ===================================
Limit                  Counts                                           Value
=====================  ===============================================  ===================================
``QUOTA[5:0]``         reads of the context                             0 to 32, above 32 acts as 32
``QUOTA[20:16]``       writes of the context                            0 to 16, above 16 acts as 16
global reads           all reads                                        32
global writes          all writes                                       16
``BE_CAP[5:0]``        reads granted as best effort, all contexts       0 to 32, above 32 acts as 32
``BE_CAP[20:16]``      writes granted as best effort, all contexts      0 to 16, above 16 acts as 16
=====================  ===============================================  ===================================

A quota of 0 blocks its context in that direction, and a cap of 0 blocks all best-effort traffic in that direction. The quota counts every transaction of the context, boosted or not. A boosted request is tested against the global limits only, so it may pass while the context's count is at or above ``QUOTA``. A boosted stream feeds a unit that deadline work waits for, so its progress must not depend on the context's own registers, and a quota of 0 or 1 cannot stretch the blocking term (see `Blocking term`_). An unboosted request of the same context is still tested against ``QUOTA``, with the boosted transactions in the count, so a boost can hold back the context's other streams but never lets them past their quota. A transaction is best effort when its context has ``CLASS[0]`` clear and its request was not boosted at its grant, and it keeps that class until it completes, so the caps keep slots free for the deadline class. Boosted transactions are not counted against the caps. A change of quota, class, cap or boost applies to later grants only. A lowered quota therefore holds new requests until enough outstanding transactions have completed. A slot freed by a response can be granted again four cycles after the response's handshake, and a grant and a release of the same counter in one cycle both count.

Token bucket
------------

Each context has one token bucket for reads and writes together. Its count ``T`` is a signed number of 1/256 bytes, and its cap is ``CAP = BUCKET_DEPTH · 256``. The bucket applies while ``CLASS[1]`` is set, and only to unboosted requests. Every cycle the engine computes

``T <= min(T + BUCKET_RATE, CAP) - 256 · B``

where ``B`` is the number of bytes granted to the context without a boost in the cycle before, ``32 · (len + 1)`` for each read and write burst. An unboosted request passes the bucket test when ``T >= 0``, and a boosted request is neither tested nor charged. Because the test sees a grant's charge two cycles later, a context can take one more read and one more write after its count has gone negative, and ``T`` never falls below ``-4 · 65536``.

====================  ===========================================================================
Case                  Behaviour
====================  ===========================================================================
bucket disabled       ``T`` is held at ``CAP`` each cycle, so an enabled bucket starts full
boost                 no test and no charge for the boosted streams, while the others are tested
                      and charged as before, and ``T`` keeps filling at the rate
zero rate             ``T`` only falls, and once it is negative the context gets no grant until
                      the rate is raised, the bucket is disabled or the context is boosted
full bucket           rate beyond ``CAP`` is lost
zero depth            ``T`` never exceeds 0, so every burst waits until ``T`` has climbed back to 0
block reset           ``T`` is 0
====================  ===========================================================================

A request that is dropped by the window check or by a stop keeps its charge. For example, with ``BUCKET_RATE`` 0x0100 (one byte a cycle) a context that keeps requesting 256-byte reads gets one every 256 cycles on average once its bucket is empty.

While the bucket is enabled, the bytes of the context's bursts that were granted without a boost and complete the ``AR`` or ``AW`` handshake in any ``N`` consecutive cycles are at most ``BUCKET_DEPTH + N · BUCKET_RATE / 256 + 4096``, whatever its boosted streams move meanwhile. The last term covers the overdraw above, the charge delay, and the bursts that were granted before the interval and are still in the issue queues. Verification can rely on this bound. For example, a best-effort context that is boosted on the flow unit while it streams through the warp unit moves no more than this on streams 1 and 2 and write stream 1.

When a commit changes ``BUCKET_DEPTH`` or ``BUCKET_RATE`` while the bucket stays enabled, the bound of an interval takes ``BUCKET_DEPTH`` as it was in the interval's first cycle and the sum of each cycle's ``BUCKET_RATE / 256`` in place of ``N · BUCKET_RATE / 256``. A lowered depth clips ``T`` to the new cap from the second cycle after the load on, so the bursts taken before the load are bounded by the deeper bucket and those after it by the new depth. For example, a context with a bucket of 64 KiB at 16 bytes a cycle may move 64 KiB above the rate in the cycles up to a commit of depth 0 and rate 0, and no more than the last term once it is loaded.

Arbitration
-----------

In each direction the engine grants one request a cycle, chosen in this order:

#. A request of a stopped context. It checks no limit and is dropped (see `Stop and drain`_).
#. A deadline-class request, which is a boosted request that passes the global limit, or an unboosted request of a context with ``CLASS[0]`` set that passes its quota, the global limit and its bucket. Such requests are served in two tiers. The warp path's ports (read ports 1 and 2, write port 1) come first, and every other port's deadline-class requests only when no warp path port holds one that passes. Within a tier ports take turns, starting after the port granted last in that tier.
#. A best-effort request (unboosted, ``CLASS[0]`` clear) that passes its quota, the best-effort cap, the global limit and its bucket, chosen by deficit round robin among contexts. Among the ports that hold such a request of the chosen context, ports take turns.

Requests that wait in the same cycle, from two ports of one context or from different contexts, are granted one after the other in this order, and the order among equals is free.

The two tiers exist because the warp needs about 18 bytes a clock of reads to hold 3.4 pixels a clock. Served in one rotation with a deadline D32F depth job, which reads about 26 bytes a clock, it got about 16 and fell below 3.4. With the tiers the other deadline-class ports share what the warp path leaves, about 13 bytes a clock while the warp runs, and the bulk units' per-job deadlines are budgeted at that rate. Note that a deadline-class request of the second tier can wait as long as the warp path keeps a passing request at every grant, so its wait is bounded by the warp path's demand, which the tile cache's 32 fills in flight and the strip writer's buffers limit, and not by the rotation.

The deficit round robin is charged in bytes across all ports of a context, so equal-weight contexts get equal bandwidth whichever units they use. Each direction keeps its own pointer ``P`` and its own deficit ``D`` for every context. The credit of context ``c`` is ``max(DRR_QUANTUM, 256) · max(WEIGHT, 1)`` bytes, so a ``DRR_QUANTUM`` below 256 acts as 256.

* The pointer stays on ``P`` while ``P`` has a best-effort request that passes its limits and ``D[P] > 0``. Each grant subtracts ``32 · (len + 1)`` from ``D[P]``.
* Otherwise the pointer moves to the next context in increasing order, wrapping around and taking ``P`` itself last, that has such a request. If the deficit of the new context is 0 or less, its credit is added. A move costs two cycles without a best-effort grant in that direction.
* The deficit test sees a grant one cycle late, so ``D`` can fall to -511. A deficit is kept while its context is idle, and it is at most one credit.
* Deadline-class, boosted and stopped-context requests are not charged. A context that is boosted on one unit takes part in the round robin with its other streams only.

A change of ``DRR_QUANTUM`` or ``WEIGHT`` reaches the credit within sixteen cycles. The arbitration order is not specified to the cycle. The requirement on it is that equal-weight best-effort contexts that keep requests waiting get within 10% of each other's bytes over 1,000,000 cycles.

Eligibility
-----------

``o_rd_eligible[c]`` is high when an unboosted read request of context ``c`` at the head of a port would pass its quota, the best-effort cap if ``c`` is best effort, the global read limit and its bucket, or when ``c`` is stopped. ``o_wr_eligible[c]`` says the same for writes. They describe the command processor's streams, which are never boosted. The engine itself takes each context's class and bucket enable from the active copy through a register, so a change of either reaches arbitration one cycle after the active copy. ``o_output_eligible[c]`` is the write flag of output stream 1. It equals ``o_wr_eligible[c]`` while ``i_boost`` of the warp unit is low for ``c``, and otherwise it is high when the global write limit would pass or ``c`` is stopped. ``o_flow_eligible[c]`` is the write flag of flow stream 4 in the same way, following ``i_boost`` of the flow unit. The four are registered and lag the engine's own state and ``i_boost`` by one or two cycles. The command processor registers ``o_rd_eligible`` and ``o_wr_eligible`` once more before its request arbiters, so its requests follow the engine's state two or three cycles late. The flags do not include other ports' competing requests. A unit that serves several contexts (the command processor, the strip writer and the flow unit's write lanes) presents a request of a context only while its flag is high, so that no ineligible context waits at the head of its port and blocks the others. A request presented this way can still wait for arbitration or for a slot that another port took in the same cycle. Note that a change of quota, cap or bucket in the cycles between the flag and the grant can still leave a request of that context waiting at the head of its port. This holds for a request presented in the one to three cycles before the change, and in the two to four cycles before it for the command processor. At the strip writer and the flow unit's write lanes the request waits until the context may issue again. At the command processor's ports it is bounced once it holds up another request (see below).

Command processor bounce
------------------------

Read stream 0 and write stream 0 carry the descriptor reads and fence writes of every context, the eyes' included. A head there that its own context may not issue would hold up every other context's fetch, so the engine bounces it. Each of the two ports counts the cycles in which its head waits without a grant, from 0 in the cycle the request reaches the head. Once the count has reached 16 and a second request waits behind the head in the port's buffer, the head is bounced in any cycle in which its context fails its quota, its bucket or, for a best-effort context, the best-effort cap, while the global limit passes. A bounced request is granted as a drain request, in the same way as a request of a stopped context. It is not issued, not window-checked and not charged, raises no fault, and completes with ``CPL_DISCARD``. The context is not stopped and its other requests are not affected. A head that waits for the global limit alone is not bounced, because every context waits for it alike. Nor is a head with nothing behind it, so a context whose own streams keep its quota full still gets its lone descriptor read through in turn.

A request of another context that is accepted behind a held head therefore reaches the head within 17 cycles of its acceptance plus one grant for each other port that holds a drain request, not counting the cycles in which the issue step stalls. A request that the command processor presents while the buffer is full waits for at most two such heads. The command processor presents a bounced request again, unchanged, once its context's flag is high (see the command chapter), so each descriptor is read and each fence value written on AXI exactly once, in ring order. The bounce relies on the command processor keeping at most one request of a context on each of its ports, from its presentation to its completion. Because of that, a bounced request never lets a later request of its own context go ahead of it.

Responses and completions
-------------------------

A read beat is delivered to the port that made its request (see `Shared read stream`_) three cycles after its ``R`` handshake, with the context and tag of the oldest outstanding read of that ID. The engine counts the beats itself and sets ``last`` on beat ``len``. A write completion is delivered three cycles after its ``B`` handshake in the same way. The status of a beat or write completion is chosen in this order:

#. ``CPL_DISCARD`` if its context is stopped in the cycle the response is matched.
#. ``CPL_ERROR`` if the response is SLVERR or DECERR. The first such response of a context that is not stopped faults it with cause ``RESP_RD`` or ``RESP_WR`` and the start address of the burst. The context then counts as stopped, so the rest of its beats and responses are discarded.
#. ``CPL_OK`` otherwise, EXOKAY included.

A request that is never issued completes without going to AXI. A read completes with a single beat, ``last`` set and data undefined. It is delivered when its port receives no ``R`` beat in that cycle, so the beats of issued reads are never delayed or lost. Units must therefore match beats by tag: beats of reads with different IDs can interleave on one port, and the single beat of a dropped read can arrive between the beats of another read. A write completes with one completion once all its ``len + 1`` beats have been taken. Its status is ``CPL_ERROR`` after a window miss and ``CPL_DISCARD`` for a stopped context.

Shared read stream
------------------

Read port 4 (pyramid) and read port 8 (depth unit) both issue on read stream 4, so their bursts of one context carry the same ID. For each context the engine keeps a queue of one-bit unit tags for stream 4. A tag is pushed when a burst of the context from either port is issued on ``AR``, 0 for the pyramid and 1 for the depth unit, and it is popped when the burst's last beat is matched. Every beat of ID {c, 4} goes to the port named by the head of context c's queue. AXI returns the bursts of one ID in issue order and never interleaves them, so the head always names the burst whose beats arrive and the routing is exact. A queue holds at most 32 tags, one for each read in flight.

A request that is never issued pushes no tag and completes to its own port as under `Responses and completions`_. A beat of ID {c, 4} while c's queue is empty is a protocol error like any beat without an outstanding transaction. Because the two ports share one ID, a context's depth reads return behind its earlier pyramid reads and the other way round. Both units accept every beat at once, so the shared order costs no more than the memory's own latency. Other contexts' reads on stream 4 have their own IDs and are not held up.

For example, when context 2 issues a pyramid read A, then a depth read B, then a pyramid read C, its queue holds 0, 1, 0. The eight beats of A go to port 4, then those of B to port 8 and those of C to port 4, whatever other IDs' beats arrive between them.

Write data
----------

Write beats go out on ``W`` in the order of the grants, one burst at a time and never interleaved. The engine takes the beats of a write that it never issues from the port in the same order and drops them. ``WSTRB`` is the beat's strobe and ``WLAST`` is set on beat ``len``. A port's beats are taken only once its write has been granted and reached the head of the write queue, and ``W`` does not wait for the ``AW`` handshake of its burst.

Stop and drain
--------------

A context is stopped while ``i_stop[c]`` is high. After a fault of its own, detected in the engine, it also counts as stopped from the next cycle until ``i_stop[c]`` has been seen high.

* A request of a stopped context is never issued. It is granted ahead of all others, is not window-checked, raises no fault, and completes with ``CPL_DISCARD``.
* A request accepted in or after the cycle in which ``i_stop[c]`` rises is never issued. One accepted earlier may have been issued already.
* Transactions already issued complete on AXI, and their completions carry ``CPL_DISCARD`` from the cycle in which the stop is seen.
* ``o_ctx_idle[c]`` is high when every request of ``c`` that the engine has accepted has completed and no fault of ``c`` waits to be reported. It is registered.
* ``o_unit_pending[u][c]`` is high when a request of ``c`` accepted on a port of unit ``u`` has not completed yet. It is registered, and the scheduler takes it as the engine's share of the unit's draining bit.

``i_stop[c]`` must stay high until ``o_ctx_idle[c]`` is high, because a completion that is delivered after the context restarts would reach the new job. The order between a dropped request's completion and the completions of earlier requests of its context is free. A request that meets a stop in the same cycle at the issue step is dropped.

Given-up segments
-----------------

The scheduler gives up a stalled best-effort segment (see the scheduling chapter) and tells the engine which context of which unit with ``i_give_up[u][c]``. While it is high, a request of ``c`` that is at the head of one of unit ``u``'s given-up ports, or reaches it, is completed with ``CPL_DISCARD`` without being issued, in the same way as a request of a stopped context, except that no other request of the context is affected and the context is not stopped. The given-up ports are every port of the unit: for the warp unit read ports 1 and 2 and write port 1, for the scatter read port 3 and write port 2, for the pyramid read port 4 and write port 3, for the depth unit read port 8 and write port 5, and for the flow unit read ports 5 to 7. A give-up of the pyramid never discards a request of read port 8, nor a give-up of the depth unit one of read port 4, although both issue on read stream 4. The depth unit releases a row only after its last write response, as the pyramid does with a strip, so the discard of write port 5 meets only writes of the given-up row. The flow unit's write stream 4 is never discarded. For the warp unit the core raises ``i_give_up`` only once the warp pipeline holds nothing of the context's earlier strips, and for the scatter only once the scatter has dropped the given-up job and every write of the context's other rows has completed (see the scheduling chapter), so the discard never meets a request of a segment that was released ``SEG_DONE``. The engine still takes the beats of a discarded write. Transactions already issued complete normally with their own status.

For the give-up rule the engine reports these flags. All are registered.

* ``o_unit_waiting[u][c]`` is high when a request of ``c`` on one of unit ``u``'s ports is presented at its port or accepted and not yet through its ``AR`` or ``AW`` handshake.
* ``o_unit_issued[u][c]`` is high for one cycle after each burst of ``c`` from one of unit ``u``'s ports completes its address handshake.
* ``o_ctx_blocked[c]`` is high while ``c``'s bucket is enabled with ``BUCKET_RATE`` 0 and its count ``T`` is below zero, or while its read or write quota is 0. It ignores boosts.

Faults and protocol errors
--------------------------

``o_fault_valid`` is high for one cycle with ``o_fault`` (context, cause, address), normally in the cycle after the fault was detected. A context reports at most one fault until ``i_stop[c]`` has been high. If one context has several faults in one cycle, only the first in the order ``WINDOW_RD``, ``WINDOW_WR``, ``RESP_RD``, ``RESP_WR`` is reported. Faults of different contexts are reported one a cycle, lowest context first.

``o_protocol_error`` is high for one cycle after each of these events, which the engine otherwise ignores (an ``R`` and a ``B`` event in the same cycle give one pulse):

* an ``R`` beat or ``B`` response whose ID has no outstanding transaction (the response is dropped),
* an ``R`` beat whose ``RLAST`` disagrees with the engine's own beat count.

Byte counters
-------------

``o_ctx_bytes[c]`` counts ``32 · (len + 1)`` bytes for every read and write burst of context ``c`` that the engine issues, whatever its class. It wraps at 2^32 and is cleared by block reset only. A burst is counted no later than the cycle after its address handshake. Dropped requests are not counted. ``o_flow_bytes[c]`` counts the same for the bursts of ``c`` on the flow unit's streams alone (read streams 5, 6 and 7 and write stream 4), in the same cycle as ``o_ctx_bytes[c]``.
