# Anandpur-ASW

Anandpur-ASW is an asynchronous-spacewarp engine for a standalone mixed-reality headset SoC. It builds the display frames that an application did not deliver: for each eye it reprojects the newest rendered frame with the newest head pose and a per-block motion field, at four output pixels a clock, for eight isolated contexts under deadline scheduling. It is written in SystemVerilog for ASAP7 at 575 MHz.

```
            APB                                   i_time   o_irq
             |                                       |        ^
      +------v------+    job slots    +-----------+  |        |
      | registers   |---------------->| scheduler |<-+--------+
      +------+------+                 +-----+-----+
             |  rings, doorbells            | segment start / release / complete
      +------v------+                       v
      | command     |   +-----------+  +---------+  +---------+  +----------+
      | processor   |   | pyramid   |  | gradient|->| flow    |  | scatter  |
      +------+------+   +-----+-----+  +----+----+  | solver  |  +----+-----+
             |                |             ^       +----+----+       |
             |                |             +------------+            |
             |          +-----+---------------------------------------+--+
             +--------->|   AXI engine (windows, quotas, buckets,       |<--> AXI4
                        |   deadline-first and per-context DRR)        |
             +--------->|                                               |
             |          +---------+--------------------------+----------+
      +------+------+   +---------v--+   +-----------+   +----v--------+
      | strip writer|<--| warp       |<--| tile      |   | stream out  |--> AXI4-Stream
      |             |   | pipeline   |   | cache     |   | (ASW_MV)    |
      +-------------+   +------------+   +-----------+   +-------------+
```

## Features

Both variants carry every unit the specification names for them. ASW_FLOW has all ten and writes the warp output to memory. ASW_MV has all but the gradient unit, flow solver and pyramid builder, and sends each warp job to memory or to the display stream.

- APB4 register block with per-context shadow registers, a commit loaded at the context's next segment start or at most 1,024 cycles after `COMMIT`, W1C events and one level interrupt.
- Command processor: eight descriptor rings with doorbells, fetch limited to eligible contexts, descriptor checks that fault only their context, one job slot per context and unit, fence wait, in-order fence signals with write-back, abort, fault, drain and context reset.
- AXI engine: eight read and five write request ports with `{context, stream}` IDs, four base/limit windows per context checked on every burst before issue, read and write quotas, global and best-effort caps, token buckets, a boost per unit and context that lifts only that unit's streams to deadline class, the global limits and no bucket, deadline-first arbitration and per-context byte deficit round robin, eligibility export, pending transactions per unit, drain on stop, the discard of a given-up segment's requests on its unit's ports behind the units' discard gates, the bounce of a command processor head that its own context's limits hold while another request waits behind it, waiting, issue and blocked flags for the give-up rule, error responses and byte counters for each context and for the flow unit's streams.
- Scheduler: earliest deadline first from a pairwise deadline order formed in 16-bit parts over two registered stages, with the tie rules and 64-bit wrap, deficit round robin among best-effort work on one byte deficit a context shared by all four units (charged from the engine's byte counters, refilled in rounds that a unit's choice asks for, held within 16 quanta either way), the turn passed to the candidate with credit nearest its upper bound in quanta from a registered order of every pair, a holder whose turn ran out of time sitting out until every other context with credit has had a turn, a least flow turn in flow bytes (`FLOW_QUANTUM`) and a turn of at most `WEIGHT` x 4,096 cycles while other best-effort work waits, suspension of best-effort warp strips at row segments, the give-up of a best-effort segment that has stalled for 1,024 cycles after its turn ended, priority inheritance per unit with bucket bypass, a boost of a released best-effort context's leftovers while deadline work waits or another context runs on that unit, a scatter lock, per-strip deadline check with a miss counter.
- Tile cache: 64 KiB of 8x8 tiles in 16 skewed banks, four bilinear quads a clock inside a 16x16 window, hit under miss with 32 fills in flight.
- Warp pipeline: homography by incremental sums, table-seeded Newton-Raphson reciprocal, decoupled vector-field cache with bilinear lookup and clamping, edge clamp, bilinear filter for RGBA8 and RGB10A2, four pixels a clock, and the give-up of a stalled best-effort strip once no earlier strip of its context is left in the pipeline.
- Strip writer: a registered pixel port ready from a two-beat input buffer, 256-byte bursts with strobes at the right edge, per-context order, at most six of its eight segment buffers held by one context, five by best-effort contexts and four by one best-effort context, the drop of a given-up strip's beats and unrequested segments with its restart row segment reported to the warp unit, the writes of the context's earlier strips let out during a give-up while it may write, strip completion after the last write response.
- Stream output (ASW_MV): a registered pixel port ready, AXI4-Stream outputs from registers, per-channel grant counters, one in-place reorder buffer of 16 rows of 2160 pixels with the t·S mod (N - 1) addressing, strip headers, RGB10A2 to RGBA8 conversion, closing of stopped strips and the TREADY watchdog.
- Vector scatter: phase scaling, forward splat into a 34-row on-chip ring of four entries a RAM word with read-modify-write forwarding at one splat a clock, job tags in the ring entries so that a new job splats at once, depth and motion collision rule, hole fill from the background neighbour, a scaled component of 2048 held at 2047, and the restart of a given-up job from its first row, with a discard gate that opens only once no other row of the context that stands has a write left.
- Pyramid builder (ASW_FLOW): luma from RGBA8 and RGB10A2, the 5-tap binomial filter and 2:1 decimation in strips of 8 output rows that re-read their overlap rows, reads of the next strip ahead of its start within a level, 8x8 luma tiles, the release of a strip once its writes are acknowledged, and the redo of a given-up strip from its first row.
- Gradient unit (ASW_FLOW): I line buffer of three tile rows, decoupled 32 KiB J tile cache with hit under miss and the context in its tags, central differences, bilinear J patch and the five 5x5 sums.
- Flow solver (ASW_FLOW): block-row segments over up to four levels, upsampled start fields read back after their last write response, three sweeps a row, split multiplies, the shared reciprocal and a pipelined square root, the level-0 field negated, save and restore on every context switch, which waits only for the context's own writes that a read would overtake, two write lanes of one context each, offered to memory only while their context may write, and the give-up of a stalled best-effort row, redone from the state it started from.

The specification is `doc/interface.rst`, and software sees the block through the register header `include/asw_regs.h`. Design notes of the larger units are in `doc/design`, the design review findings and their tests in `doc/design_review.rst`, and the test plan in `dv/tests/README.rst`. Everything that names the simulator, synthesis, layout and equivalence tools lives in `tools/` (see `tools/README.rst`).

## Test command

```
make ci
```

This runs `make lint` (Verilator `-Wall` and slang on both tops), `make test` (Python model tests, then every unit and top-level test in both simulators, the Verilator builds with coverage), `make elab` (structural check for latches, loops, undriven and multiply driven nets), `make formal` (bounded proofs in `dv/formal`), `make mutants`, `make flow-accuracy` and `make coverage`. `.ci/run` installs NumPy, SciPy and pytest and then runs it. One run on a clean clone of this release's RTL with an empty `HOME` took about 25 minutes on an 8-core machine that was also running layouts: 236 model tests and 215 tests in each simulator passed (one known issue in each), the five proofs passed, every mutant was killed or shown equivalent and both accuracy targets were met. Its coverage step stopped on an exclusion whose line had moved, and `make coverage` on the same coverage files, with that line corrected, met both coverage targets. `make synth`, `make gate`, `make pnr`, `make throughput` and `make long` run outside CI. Tests listed in `dv/tests/known_issues.txt` are reported and do not fail the run.

## Measured results

Each figure names the make target that measured it. Targets are the requirements' figures. Every figure comes from the RTL of this release (commit d827764; the commits after it change documents, test lists and `tools/` only), except `flow_chain_full_eye` and `axi_fairness` of `make long` and the full-eye run of `make flow-accuracy-full`, which were not run again and name the release they come from. The layout's provenance is under Layout.

| Figure | Target | Measured | Target run |
| --- | --- | --- | --- |
| Warp output over a full 2160x2160 eye, vectors to 32 pixels, 5 degrees, 200-cycle latency, 20% memory backpressure (`full_eye_throughput`) | at least 3.4 pixels a clock | 3.756 pixels a clock (1,242,010 cycles) | `make throughput` |
| Warp output to the stream over a full eye, the same with TREADY always high (`stream_full_eye_throughput`) | at least 3.4 pixels a clock | 3.681 pixels a clock (1,267,471 cycles) | `make throughput` |
| The same with 20% TREADY drops as well (`stream_full_eye_tready_drops`) | the port's ceiling of 3.2 pixels a clock (four pixels a beat) | 3.174 pixels a clock (1,469,890 cycles) | `make throughput` |
| Flow job over a full eye, 1080x1080 at level 0, four levels, three iterations (`flow_full_eye`, doorbell to fence) | one block iteration every 8 clocks (0.125) | 0.134 (290,715 block iterations in 2,172,534 cycles) | `make throughput` |
| Vector scatter job over a full eye (270x270 blocks), 200-cycle latency (`scatter_full_eye`, doorbell to fence) | at most 200,000 cycles | 157,582 cycles | `make throughput` |
| Pyramid job over a full eye, 2160x2160 RGBA8 to four levels of luma, fixed 200-cycle latency (`pyr_full_eye`, doorbell to fence) | at most 1,560,000 cycles | 1,331,748 cycles, every pyramid word equal to the model | `make throughput` |
| The same at the unit, starts 12 cycles after each release (`pyr_unit_full_eye`) | at most 1,560,000 cycles | 1,283,846 cycles, level 0 at 4.82 pixels a clock | `make throughput` |
| Pyramid first pass, 512x256 RGBA8, fixed 200-cycle latency (`pyr_perf`) | four pixels a clock | 4.59 pixels a clock | `make test` |
| Flow unit's context switch at level 0, 270-block rows, 200-cycle latency (`flow_switch_cost`) | under 5% of a best-effort flow turn (`FLOW_QUANTUM` of 8 KiB, one level-0 row of 5,576 cycles) | 253 cycles a switch, 4.5% of a turn | `make test` |
| Whole chain over a full eye (`flow_chain_full_eye`): pyramids of two 2160x2160 frames, flow, scatter and warp with fences | output equal to the model | 5,620,942 words equal, 0 mismatches (earlier release, not run again) | `make long` |
| Mean endpoint error of the bit-exact flow against the float64 model and against ground truth, six 256x256 and six 512x512 textures moved up to 24 pixels | at most 0.1 and 0.3 pixel | 0.076 and 0.178 pixel | `make flow-accuracy` |
| The same on four full-eye frames (earlier release, the flow arithmetic is unchanged) | at most 0.1 and 0.3 pixel | 0.060 and 0.135 pixel | `make flow-accuracy-full` |
| Eye deadlines missed with both eyes running the whole chain beside six best-effort chains, one flooding and one faulting (`iso_chain`; `iso_stream` for ASW_MV) | none | none | `make test` |
| The same over 1,000,000 cycles with every best-effort context keeping a job queued on every unit (`iso_chain_long`) | none | none up to the end of the window (the run stops at the spread check below, so the later checks were not reached) | `make long` |
| Spread of bytes among the five equal-weight best-effort chain contexts that do not fault, over 1,000,000 cycles (`iso_chain_long`), as (most - least) / most | within 10% | 51.7% (2,112,992 to 4,370,272 bytes), missed after two attempts (41.0% with a deficit per unit): the four mixed-chain contexts are within 10.1% and the flooding context moves the most | `make long` |
| Spread of bytes among six equal-weight best-effort flow contexts beside both eyes, over 1,000,000 cycles (`iso_flow_long`; `iso_flow_bucket_long` with one context throttled by its bucket) | within 10% | 5.4% (210,432 to 222,432 bytes) and 2.9% (214,272 to 220,672 bytes) | `make long` |
| Bytes of each best-effort context against its weighted share over 1,000,000 cycles beside both eyes, two contexts at each of weights 1, 2 and 4 on mixed units (`iso_weights_long`) and all on the mixed chain (`iso_weights_mix_long`) | within 10% of the share | worst 177.0% (a warp flooder at weight 2 above its share, flow-only contexts far below theirs) and 29.2%, missed | `make long` |
| Spread of bytes among six best-effort contexts beside both eyes with one faulting (`dr5_fairness`), and among equal-weight AXI ports (`axi_fairness`) | within 10% | 0.5% (2,317,536 to 2,328,800 bytes); reads 0.09%, writes 0.18% (earlier release, the engine's arbitration is unchanged) | `make long` |
| Spread of bytes among six equal-weight best-effort warp contexts (`sr6_warp_drr`, 134,000 cycles) | within 10% | 2.6% (415,488 to 426,752 bytes) | `make test` |
| First access of a waiting best-effort context behind a best-effort segment stalled by a bucket of rate 0 or a write quota of 0, on each unit (`flow_giveup_bucket0`, `warp_giveup_bucket0`, `warp_giveup_wquota0`, `warp_giveup_two`, `pyr_giveup_bucket0`, `scatter_giveup_bucket0`), and of a deadline job that arrives at a give-up (`warp_giveup_deadline`) | the wait of the scheduling chapter (turn, 1,024 cycles, drain, choice) plus fetch and start | flow 4,350 (limit 8,500), warp 901, 876 and 3,823 (6,300 and 11,900), pyramid 240 (6,300), scatter 381 (2,204), deadline warp 658 (3,124) | `make test` |
| Wait of an eye behind best-effort work at quota 0 or 1 and token rate 1/256 byte, first eye read after the doorbell (`isolation_suspend`, `dr1_quota0`, `dr1_stream_quota1`, `blocking_pyramid`, `blocking_flow`, `blocking_scatter`) | the blocking term of the specification plus fetch and start | warp 598 to 813 cycles (limit 2,924), stream strip 8,901 and 9,295 (18,964), pyramid strip 5,897 and 7,264 (27,524), flow row 4,958 and 5,997 (10,324), scatter row 704 and 934 (1,324) | `make test` |
| Bytes of a best-effort context on the warp unit while it is boosted for the pyramid unit (`boost_scope`) and while its flow leftovers drain (`boost_scope_drain`), above its bucket's rate | within the bucket bound of the specification | 256 bytes (limit 4,352) and 5,056 bytes (limit 8,192) | `make test` |
| First flow read of a best-effort context after its doorbell while another best-effort context holds the flow unit with its write quota committed to 0 (`flow_leave_quota0`) or its bucket emptied (`flow_leave_bucket0`) | one flow row and the margin, 8,700 cycles | 1,047 cycles (first write 1,438) and 4,789 cycles | `make test` |
| Synthesis at the slow corner, aimed at 88% of the period, `asw_flow_top` and `asw_mv_top` | 575 MHz with 174 ps (10%) to spare by the estimate of the layout | `asw_flow_top` 126 ps (930,935 cells, 172,087 registers, 294,591 µm²), `asw_mv_top` 157 ps (741,218 cells, 127,017 registers, 276,106 µm²), missed by 48 and 17 ps. The latest path of both is the scheduler's pairwise deadline compare (a deadline register to the sign of a 32-bit difference). The run before the W beats left from a register gave 77 ps on `asw_flow_top`, with the AXI write data buffer's read pointer to `o_wdata` as its latest path | `make synth` |
| Synthesized netlists in the simulator from X: `identity_copy` on `asw_flow_top` and `stream_channels` on `asw_mv_top`, every control output known after reset | pass | both pass on the netlists of this release (45 s and 150 s) | `make gate` |
| Line and branch coverage of the RTL from the Verilator runs of the CI tests, exclusions in `dv/coverage/exclusions.txt` | at least 90% | 99.2% of lines (6,699 of 6,752) and 98.3% of branches (2,145 of 2,182), with 47 lines and 14 branches excluded | `make coverage` |
| Cover points of the test plan (cover properties in `dv/coverage`) | every point hit | 62 of 62 points hit (63 of 63 cover properties and bins with the strip writer's own) | `make coverage` |
| Bounded proofs of the AXI tracker's order, the quotas, caps and global limits, and the warp unit's start bound with and without stops, and an inductive proof of the miss counter's saturation | every proof passes | all five pass (depths 14, 9, 48 and 48, and the induction at depth 2) | `make formal` |
| Mutants, one-line faults applied to copies of the RTL (`dv/mutants/mutants.tsv`) | every mutant killed or shown equivalent | 42 mutants: 39 killed (nine new ones in the shared deficit, the turns and the give-up), 2 loop-bound mutants waived as equivalent, 1 proved equivalent (`make mutant-proofs`) | `make mutants` |

### Layout

`make pnr` lays out every unit whole, as a block of its own, from one `syn/config.mk` and one `syn/asw.sdc` and from the RTL of the checkout, and then fills the table below from the run's reports (`tools/README.rst` names the tools and the report files). The command processor block holds the register block. No unit is split, because the largest, the tile cache at about 300,000 cells, is laid out in about half an hour and 8.5 GiB on an 8-core machine with 24 GiB. Blocks run side by side, as many as the cores and memory allow, largest first, and each row gives the minutes of the block's synthesis, layout and equivalence check and the peak memory of its largest step. `doc/design/layout.rst` describes the recipe.

A port of a block has 40% of the period on the far side, which assumes that the neighbouring unit spends no more than that between its registers and the port, and a path from an input straight to an output gets 20% of the period. `syn/asw.sdc` keeps only these exceptions, each with its reason from the specification:

| Ports | Budget | Reason |
| --- | --- | --- |
| `i_grant_channel` to `o_grant_ready` (stream output, ASW_MV) | a fifth of the period on each side | the grant handshake answers its channel in the same cycle, and the display controller drives and takes the pair from registers |
| `i_watchdog` to `o_watchdog_event` (stream output block) | a fifth of the period on each side | the stream chapter sets `IRQ_STATUS.STREAM_WATCHDOG` in the cycle after the stall count is reached, so the event goes straight into the flag register, and the limit comes straight from its configuration register |

The layout also leaves the reset untimed from the floorplan until the clock tree is built, because it has no buffers until placement repairs it. That is a step of the flow, not a timing exception: every figure below times the reset like any input.

Each routed block is proved equal to its RTL from reset, with the RAM macros compared at their pins. The RAM wrapper reads past the end of its row array where a block's macro rows are not a power of two, and that unknown value of the RTL is allowed to match any value of the netlist. This is why the scatter unit and the stream output reached no verdict in the earlier rounds, and the table marks such results as `equal, RTL x open`.

| Block | Cells | Setup / hold at WC (ps) | Setup / hold at BC (ps) | Router DRC | Unrouted nets | Equivalence | Minutes | Peak memory (GiB) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `asw_tc` | 485,568 and 78 macros, 159,777 µm² | 79.4 / 30.3 | 513.9 / 4.0 | 0 | 0 | equal, RTL x open | 39 | 8.5 |
| `asw_warp` | 275,122 and 26 macros, 40,301 µm² | 30.0 / 61.7 | 164.0 / 16.1 | 0 | 0 | equal, RTL x open | 24 | 5.6 |
| `asw_cmd` | 182,878 and 6 macros, 21,560 µm² | 47.5 / 21.6 | 486.4 / 16.6 | 0 | 0 | equal, RTL x open | 7 | 3.0 |
| `asw_grad` | 132,747 and 12 macros, 38,817 µm² | 24.5 / 48.8 | 175.7 / 8.9 | 0 | 0 | no verdict (exit 2), missed | 52 | 4.7 |
| `asw_sched` | 116,863, 13,758 µm² | 18.3 / 86.5 | 497.2 / 19.1 | 0 | 0 | equal, RTL x open | 5 | 2.0 |
| `asw_axi_engine` | 106,409, 11,874 µm² | 12.9 / 75.8 | 498.4 / 19.2 | 0 | 0 | equal, RTL x open | 5 | 2.0 |
| `asw_flow` | 111,630 and 15 macros, 16,099 µm² | 46.8 / 53.6 | 178.4 / 13.1 | 0 | 0 | equal, RTL x open | 3 | 2.2 |
| `asw_pyr` | 60,425 and 8 macros, 9,176 µm² | 19.3 / 81.1 | 527.2 / 9.0 | 0 | 0 | equal, RTL x open | 7 | 1.1 |
| `asw_scat` | 75,594 and 89 macros, 30,876 µm² | 96.9 / 70.5 | 558.0 / 13.2 | 0 | 0 | equal, RTL x open | 9 | 1.5 |
| `asw_out_strip` | 40,938 and 5 macros, 5,897 µm² | -29.8 / 75.7, missed | 194.1 / 21.1 | 0 | 0 | equal, RTL x open | 3 | 0.8 |
| `asw_out_stream` | 73,476 and 136 macros, 42,649 µm² | 50.3 / 53.2 | 177.2 / 16.7 | 0 | 0 | equal, RTL x open | 11 | 2.1 |

Every row comes from the RTL of commit d827764, the RTL of this release: the blocks were run with `tools/pnr_block.sh`, the recipe of `make pnr`, from checkouts whose files under the block's folders, `rtl/common` and `rtl/pkg` are identical to that commit, several blocks side by side on a machine that was running simulations at the same time, so the minutes are long. The tile cache ran with the equivalence settings of this release's `tools/` for packed stage netlists, and the other blocks with the settings before it, which differ only for packed netlists. Two blocks miss after two attempts each in this round. The strip writer misses setup at the slow corner on the path from the warp unit's give-up context to the tracker's segment counts, a block port-to-port path (-82.1 ps at first, -29.8 ps after the restart report and the tail compare were registered). Registering the give-up at the writer's input removes the path, but it moves the writer's drop by a cycle and failed `out_strip_give_up`, so it was left out. The gradient unit's equivalence check gives no verdict (see Known issues).

## Known issues

This release is not release 1.0, because the isolation spread of `iso_chain_long` and the weighted shares of the two new long cases are missed. No known data corruption or hang stands in the tests, and the unbounded waits of earlier releases behind a best-effort segment that cannot move data are replaced by the give-up.

- `iso_chain_long` misses the isolation target's 10% spread: 51.7% with one deficit a context shared by all units (41.0% with a deficit per unit in the last release). This was the second attempt at that target. The four contexts that run the mixed chain stay within 10.1% of each other, but the context that floods the warp unit with wide strips moves about twice as much. The chain contexts wait on their own fences and leave the units without candidates, and a unit never idles to let them catch up, so the flooder takes what they leave. The shared deficit evens out contexts that keep candidates waiting (`dr5_fairness` 0.5%, `iso_flow_long` 5.4%, `iso_flow_bucket_long` 2.9%), not contexts whose own work is limited by their fences. The later checks of the case (every job complete) are not reached because the run stops at the byte check, and no eye strip was late before it.
- `iso_weights_long` (177.0% off the weighted share) and `iso_weights_mix_long` (29.2%) miss the target for unequal weights. Contexts that keep only flow jobs queued are limited by the flow unit's rate, far below the bytes a cycle of the warp unit, and the mixed chains wait on their fences as in `iso_chain_long`. A weight raises a context's share only while it keeps candidates waiting.
- `sched_drr_shared` (scheduler unit) spreads by 12.7% in Poppy and 16.1% in Verilator against 10%. A context that runs only on the warp unit is held at `D_MAX` while the rounds that other units ask for pass it by, and the choice among contexts with credit is a round robin that does not favour the one owed most. A choice by the largest deficit would need a comparison of eight deficits in the choice pipeline.
- A redo of a given-up segment is given up again only while its context is blocked (bucket at rate 0, quota 0, or held flow writes), so a best-effort candidate can wait behind the redo of a slow context for as long as the redo takes at that context's rate. Without the rule a slow context would redo its first row forever.
- A give-up on the warp unit waits until no beat, tile request, vector read or burst of the context's earlier strips is left in the warp path, so a context whose previous strip still waits for its tokens holds the warp unit as before. Tails of strips released `SEG_DONE`, and of deadline contexts, still hold up the strip writer's pixel port while their context cannot write. A given-up context's burst queued behind another blocked context's burst at the output port waits for that context.
- `warp_giveup_bucket0` and `warp_giveup_wquota0` hung in both simulators on the RTL before the tile cache's pick stage and the warp path's give-up fixes (the second context read 8,832 bytes and then stopped), and pass since. The give-up fixes removed a jam at the strip writer's output port that fits what was seen (GU-2 in `doc/design_review.rst`), but the hang was not traced, so a timing-dependent cause may remain.
- A stream strip is never given up, because the reorder buffer holds part of it, so a best-effort stream strip whose context cannot move data holds the warp unit against other best-effort work until it can. Deadline work is not held up, because it boosts the running segment.
- A scatter give-up waits while the context still has writes of another job or of a row released as the give-up rose waiting for tokens, because the engine sees the give-up only through the scatter's discard gate, and meanwhile the given-up job's read holds the scatter's read port. A given-up scatter job's dropped bursts keep its `ctx_pending` high until they reach the head of the burst queue. A pyramid give-up during a strip's set-up waits for the previous strip's write responses.
- The strip writer keeps a buffer free for a second best-effort context, but its pixel port is in order, so three or more best-effort contexts share the one buffer kept back. Found by reasoning.
- The reset of an idle context (`RESET` in `IDLE`) leaves its deficit as it is, which the scheduling chapter states. The deficit is bounded, so this only moves which context goes first for a while.
- A request of the AXI engine loaded in the one to three cycles before its context's quota, cap or bucket drops can still wait at the head of its port. The memory chapter states it, and the give-up discards such a request on a given-up unit. At the command processor's ports, which serve every context, the engine bounces such a head once it has waited 16 cycles with another request behind it, and the command processor requests it again (GU-9 in `doc/design_review.rst`). The strip writer's port and the flow unit's write lanes still hold such a request until its context may issue, so a deadline context's request behind it waits as long. Found by reasoning, not by a test.
- `make synth` misses its margin: `asw_flow_top` keeps 126 ps and `asw_mv_top` 157 ps against 174. The latest path of both is the scheduler's pairwise deadline compare, where each deadline register feeds fourteen 32-bit differences of upper halves and the sign of each is registered. Splitting the compare into 16-bit quarters with a stage of its own would shorten it, but it moves the deadline order a cycle later, which the start bound of 24 cycles and its proof would have to absorb. The give-up and the shared deficit of this release added about 14,000 registers, and the estimate also moves by tens of picoseconds between runs of small changes.
- `make pnr`: the strip writer misses setup at the slow corner by 29.8 ps, and the gradient unit's routed block has no equivalence verdict. See Layout above.
- `make pnr`: the equivalence check of the gradient unit's routed block gives no verdict. In two runs of the layout round (1,530 s and 2,838 s), and again on the RTL of this release within its budget of an hour, it found no relation between the registers of the RTL and the netlist, and 862 registers of the RTL had no partner, among them bits of `u_gather.block_r` that synthesis holds constant and registers that it merged (`u_front.row_ctx_r`). A check of a synthesis that keeps every register had no verdict either when it was stopped after 1,620 s. The block routes with no violation and meets setup and hold at both corners.
- `o_grant_ready` follows `i_grant_channel` in the same cycle, as the specification's grant handshake requires, so `syn/asw.sdc` gives that port pair a fifth of the period on each side, with the reason. The stream output's `i_watchdog` to `o_watchdog_event`, which are internal nets of `asw_mv_top` but ports of the stream block, get the same budget.
- A flow write error can be reported on a later row of the same context (the job still ends with an error). The J tag stage relies on `invalidate` at every change of a context's J surface, as the specification states. After a flow give-up, blocks already past the gradient unit's front still request a few J fills, which the engine discards.
- The pyramid builder reads ahead only within a level, so the first strip of each level and a strip after another context's strip pay the read latency. Scatter job tags wrap after four jobs, so a job waits for the clear of a stopped job four starts back (at most 2,312 cycles), and the whole ring is cleared in about 2,350 cycles after a block reset.
- `MISS_COUNT` reaches saturation in simulation only through a testbench preset of the counter (`miss_count_saturate`); the count from 0 to 2^32 - 3 is covered by the proof `formal-miss_count` alone.
- The flow as specified does not track a 64-pixel object that moves 32 pixels (the float64 model fails the same way), so `flow_leading_edge` checks the leading edge at 16 pixels and compares the rest word for word. One 512x512 texture alone scores 0.40 pixel against ground truth; the mean meets the target.
- The command processor decodes in ring order, so a fence wait on a later descriptor of the same context hangs that context. The specification states how software recovers it with `ABORT` and `RESET`, and `fence_hang_abort` and `fence_hang_reset` run that recovery beside the eyes.
- The AXI engine keeps one holding register a read port for completions of dropped reads, so a second dropped read on a busy port waits for a gap. The tile cache stalls a whole tag pass when one tile class has no free line.
- Homographies that shrink the image by more than about 2.6 drop the warp to one or two pixels a clock.
- Verilator does not count an `if` arm that ends in `return` inside a function, and gives no branch points to case items, so some function arms show as missed and case items count as lines only.
- `make elab` warns that reads of the gradient unit's three-entry slot arrays and of the RAM wrappers' non-power-of-two arrays could pass their ends. The indices are bounded by design and asserted in simulation.
