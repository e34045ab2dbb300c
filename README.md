# Anandpur-ASW

Anandpur-ASW is an asynchronous-spacewarp engine for a standalone mixed-reality headset SoC. It builds the display frames that an application did not deliver: for each eye it reprojects the newest rendered frame with the newest head pose and a per-block motion field, at four output pixels a clock, for eight isolated contexts under deadline scheduling. Positional timewarp adds the parallax of the head's translation from the application's depth buffer. It is written in SystemVerilog for ASAP7 at 575 MHz.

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
      +------+------+   +-----------+  +----+----+  | solver  |  | parallax |
             |          | depth     |       ^       +----+----+  +----+-----+
             |          +-----+-----+       +------------+            |
             |                |                                       |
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

Both variants carry every unit the specification names for them. ASW_FLOW has all eleven and writes the warp output to memory. ASW_MV has all but the gradient unit, flow solver and pyramid builder, and sends each warp job to memory or to the display stream.

- APB4 register block with per-context shadow registers, a commit loaded at the context's next segment start or at most 1,024 cycles after `COMMIT`, W1C events, one level interrupt, and the parallax counters of each context's scatter jobs (`PARALLAX_SATURATED`, `PARALLAX_NEAR`).
- Command processor: eight descriptor rings with doorbells, fetch limited to eligible contexts, descriptor checks that fault only their context, five job types, one job slot per context and unit (40 in all), fence wait, in-order fence signals with write-back, abort, fault, drain and context reset.
- AXI engine: nine read and six write request ports with `{context, stream}` IDs, the depth unit's reads on the pyramid's stream with a queue of unit tags per context that routes each response, four base/limit windows per context checked on every burst before issue, read and write quotas, global and best-effort caps, token buckets, a boost per unit and context that lifts only that unit's streams to deadline class, the global limits and no bucket, deadline-first arbitration in two tiers (the warp path's ports ahead of the other units') and per-context byte deficit round robin, eligibility export, pending transactions per unit, drain on stop, the discard of a given-up segment's requests on its unit's ports behind the units' discard gates, the bounce of a command processor head that its own context's limits hold while another request waits behind it, waiting, issue and blocked flags for the give-up rule, error responses and byte counters for each context and for the flow unit's streams.
- Scheduler: earliest deadline first from a pairwise deadline order formed in 16-bit parts over two registered stages, with the tie rules and 64-bit wrap, deficit round robin among best-effort work on one byte deficit a context shared by all five units (charged from the engine's byte counters, refilled in rounds that a unit's choice asks for, held within 16 quanta either way), the turn passed to the candidate with credit nearest its upper bound in quanta from a registered order of every pair, a holder whose turn ran out of time sitting out until every other context with credit has had a turn, a least flow turn in flow bytes (`FLOW_QUANTUM`) and a turn of at most `WEIGHT` x 4,096 cycles while other best-effort work waits, suspension of best-effort warp strips at row segments, the give-up of a best-effort segment that has stalled for 1,024 cycles after its turn ended, priority inheritance per unit with bucket bypass, a boost of a released best-effort context's leftovers while deadline work waits or, for a blocked context, while another context runs or waits after a stop on that unit or a start waits for the unit, a scatter lock, per-strip deadline check with a miss counter.
- Tile cache: 64 KiB of 8x8 tiles in 16 skewed banks, four bilinear quads a clock inside a 16x16 window, hit under miss with 32 fills in flight.
- Warp pipeline: homography by incremental sums, table-seeded Newton-Raphson reciprocal, decoupled vector-field cache with bilinear lookup and clamping, edge clamp, bilinear filter for RGBA8 and RGB10A2, four pixels a clock, and the give-up of a stalled best-effort strip once no earlier strip of its context is left in the pipeline.
- Strip writer: a registered pixel port ready from a two-beat input buffer, 256-byte bursts with strobes at the right edge, per-context order, at most six of its eight segment buffers held by one context, five by best-effort contexts and four by one best-effort context, the drop of a given-up strip's beats and unrequested segments with its restart row segment reported to the warp unit, the writes of the context's earlier strips let out during a give-up while it may write, strip completion after the last write response.
- Stream output (ASW_MV): a registered pixel port ready, AXI4-Stream outputs from registers, per-channel grant counters, one in-place reorder buffer of 16 rows of 2160 pixels with the t·S mod (N - 1) addressing, strip headers, RGB10A2 to RGBA8 conversion, closing of stopped strips and the TREADY watchdog.
- Vector scatter: phase scaling, parallax per block from the block depth code and the job's translation, focal length and principal point (one reciprocal and split multiplies a block, near blocks left to the fills and counted, saturated sums counted), jobs with parallax alone, forward splat into a 34-row on-chip ring of four entries a RAM word with read-modify-write forwarding at one splat a clock, a fill between rows for expanding fields from a row buffer that holds the two rows before the one written, job tags in the ring entries so that a new job splats at once, depth and motion collision rule, hole fill from the background neighbour, a scaled component of 2048 held at 2047, and the restart of a given-up job from its first row, with a discard gate that opens only once no other row of the context that stands has a write left.
- Pyramid builder (ASW_FLOW): luma from RGBA8 and RGB10A2, the 5-tap binomial filter and 2:1 decimation in strips of 8 output rows that re-read their overlap rows, reads of the next strip ahead of its start within a level, 8x8 luma tiles, the release of a strip once its writes are acknowledged, and the redo of a given-up strip from its first row.
- Depth unit: D16 and D32F depth tiles read two tiles or one a burst with the next block row read ahead, D32F special values cleaned, the nearest sample of each 8x8 block by the job's direction converted to the 16-bit block depth code by a normalized reciprocal and a split multiply at one block a clock, block rows written with strobes at the right edge, preemption at block rows, and the give-up and redo of a stalled best-effort row.
- Gradient unit (ASW_FLOW): I line buffer of three tile rows, decoupled 32 KiB J tile cache with hit under miss and the context in its tags, central differences, bilinear J patch and the five 5x5 sums.
- Flow solver (ASW_FLOW): block-row segments over up to four levels, upsampled start fields read back after their last write response, three sweeps a row, split multiplies, the shared reciprocal and a pipelined square root, the level-0 field negated, save and restore on every context switch, which waits only for the context's own writes that a read would overtake, two write lanes of one context each, offered to memory only while their context may write, and the give-up of a stalled best-effort row, redone from the state it started from.

The specification is `doc/interface.rst`, and software sees the block through the register header `include/asw_regs.h`. Design notes of the larger units are in `doc/design`, the design review findings and their tests in `doc/design_review.rst`, and the test plan in `dv/tests/README.rst`. Everything that names the simulator, synthesis, layout and equivalence tools lives in `tools/` (see `tools/README.rst`).

## Test command

```
make ci
```

This runs `make lint` (Verilator `-Wall` and slang on both tops), `make test` (Python model tests, then every unit and top-level test in both simulators, the Verilator builds with coverage), `make elab` (structural check for latches, loops, undriven and multiply driven nets), `make formal` (proofs in `dv/formal`), `make mutants`, `make flow-accuracy`, `make parallax-accuracy` and `make coverage`. `.ci/run` installs NumPy, SciPy and pytest and then runs it. One run of `.ci/run` on a clean clone of commit d2f5dcb with an empty `HOME`, on an 8-core machine beside `make pnr`, passed in about 35 minutes: 422 model tests, 304 tests in each simulator with the four CI known issues among them (`flow_switch_cost`, `flow_switch_cost_top`, `soak_mix_s1`, `dr1_stream_quota1`), the eight proofs, 60 mutants (57 killed, 2 waived, 1 proved equivalent), both flow accuracy targets, the parallax accuracy target and both coverage targets. The commits after d2f5dcb change documents. `make synth`, `make gate`, `make pnr`, `make throughput` and `make long` run outside CI. A test listed in `dv/tests/known_issues.txt` does not fail the run only when its log shows the listed check's failure and no other error.

## Measured results

Each figure names the make target that measured it, and targets are the requirements' figures. The main line is not a release, so the figures come from several commits, each named. The `make test`, `make formal`, `make mutants`, `make coverage` and seed-1 `make flow-accuracy` and `make parallax-accuracy` figures come from the CI run on d2f5dcb described above. Their figures over other seeds and `make flow-accuracy-full` were measured on 26b3188, whose accuracy models are those of d2f5dcb. The `make throughput` figures were measured on commit 4390df0, which carries the depth unit, the scatter's parallax, the engine's two tiers and the reciprocal's split products, and every figure of release 1.0 among them came out the same except the scatter's. The RTL changed after 4390df0 only in the scheduler's boost of a blocked context while a start waits (GU-22), the scatter's signal names, the parallax stage's centre offsets and the command processor's parallax counters, and later, up to 8488982, in the adds of the scheduler's deficit and the parallax counters and the command processor's registered ring-pending flag, which the `make throughput` cases did not run on. The `make synth` figures come from two runs on the RTL of 8488982, the `make pnr` figures from one run on d796f45, and the `make gate` figures from the netlists of the second of those synthesis runs, all on the RTL of this landing. The `make long` figure of `iso_chain_flood_long` was measured on 13254a5, before the changes of 8488982. Those of `iso_chain_long` and `iso_weights_long` were measured with the testbench of 536e892 and 15d668d on the RTL before positional timewarp was merged. The other `make long` figures are release 1.0's (commit 74115d3) and were not run again. The layout's provenance is under Layout.

| Figure | Target | Measured | Target run |
| --- | --- | --- | --- |
| Warp output over a full 2160x2160 eye, a smooth field of vectors to 32 pixels (neighbouring blocks differ by at most 42/16 pixel in a component), 5 degrees, 200-cycle latency, 20% memory backpressure (AWREADY, WREADY and ARREADY low on a random 20% of the cycles, R and B without gaps) (`full_eye_throughput`) | at least 3.4 pixels a clock | 3.756 pixels a clock (1,242,012 cycles) | `make throughput` |
| The same beside a deadline D32F depth job of the same size and another eye's pyramid job (`full_eye_throughput_depth`) | at least 3.4 pixels a clock | 3.621 pixels a clock (1,288,338 cycles); the depth job took 1,687,374 cycles | `make throughput` |
| A 2160x256 band of the same field beside a deadline D32F depth job of the same size, with RVALID also low on 20% of the cycles (`throughput_depth_rvalid_gaps`, seeds 1 to 3) | none given for these conditions | 2.964 to 3.008 pixels a clock (Verilator, 3dfc9ff) | `make throughput` |
| A 2160x128 warp alone whose block vectors are drawn uniformly within 32 pixels, neighbouring blocks differing by up to 63 pixels (`throughput_random_field`, seeds 1 to 3) | none given for these conditions | 3.148 to 3.185 pixels a clock (Verilator, 3dfc9ff) | `make throughput` |
| Warp output to the stream over a full eye, the same with TREADY always high (`stream_full_eye_throughput`) | at least 3.4 pixels a clock | 3.681 pixels a clock (1,267,472 cycles) | `make throughput` |
| The same with 20% TREADY drops as well (`stream_full_eye_tready_drops`) | the port's ceiling of 3.2 pixels a clock (four pixels a beat) | 3.174 pixels a clock (1,469,890 cycles) | `make throughput` |
| Flow job over a full eye, 1080x1080 at level 0, four levels, three iterations (`flow_full_eye`, doorbell to fence) | one block iteration every 8 clocks (0.125) | 0.134 (290,715 block iterations in 2,172,534 cycles) | `make throughput` |
| Vector scatter job over a full eye (270x270 blocks), 200-cycle latency (`scatter_full_eye`, doorbell to fence), and the same with parallax and motion (`parallax_full_eye`) | at most 200,000 cycles | 165,156 cycles (157,582 on release 1.0, before the fill between rows) and 162,910 cycles, fields equal to the model | `make throughput` |
| Depth job over a full eye, 2160x2160, read quota 32, 200-cycle latency, D16 (`depth_full_eye_d16`) and D32F (`depth_full_eye_d32f`, ASW_MV), doorbell to fence | at most 360,000 and 720,000 cycles | 293,120 and 584,720 cycles, block depths equal to the model; at the unit (`dep_unit_full_eye`) 292,062 and 583,665 | `make throughput` |
| Error of the parallax (block depth code and scatter arithmetic) against a float64 evaluation from each block's nearest full-resolution sample, over the blocks that do not saturate, depths 250 mm to 50 m, translations to 50 mm an axis, focal lengths 600 to 1,200 pixels, D16 and D32F, both directions, corners and random points | mean at most 1/16 pixel, worst at most 1/4 pixel | mean 0.0157 pixel, worst 0.0614 pixel (1,282,524 components) with seed 1, which CI runs. The seed draws the random points and depth samples: seeds 1 to 50 give means of 0.0157 to 0.0158 and worsts of 0.0533 to 0.0662 pixel | `make parallax-accuracy` (`ACCURACY_SEED`) |
| Pyramid job over a full eye, 2160x2160 RGBA8 to four levels of luma, fixed 200-cycle latency (`pyr_full_eye`, doorbell to fence) | at most 1,560,000 cycles | 1,331,748 cycles, every pyramid word equal to the model | `make throughput` |
| The same at the unit, starts 12 cycles after each release (`pyr_unit_full_eye`) | at most 1,560,000 cycles | 1,283,846 cycles, level 0 at 4.82 pixels a clock | `make throughput` |
| Pyramid first pass, 512x256 RGBA8, fixed 200-cycle latency (`pyr_perf`) | four pixels a clock | 4.59 pixels a clock | `make test` |
| Flow unit's context switch at level 0, 270-block rows, 200-cycle latency, each resumed row after a full-width row of another context (`flow_switch_cost`) | under 5% of a best-effort flow turn (`FLOW_QUANTUM` of 8 KiB, one level-0 row of 5,573 to 5,582 cycles) | 436 cycles a switch, 7.8% of a turn (missed, known issue) | `make test` |
| The same at the top level, level-0 jobs of 1080x32 of two best-effort contexts one after the other and at once, reset quanta, read quota 32, write quota 16, fixed 200-cycle latency (`flow_switch_cost_top`) | under 5% of a turn | 741 cycles a switch, 13.9% of a 5,314-cycle row, for the case's textures moved by (5.3, -2.6) and (-3.7, 1.9) full-resolution pixels, missed and listed as a known issue. Other frames give other figures (`doc/design/flow.rst`, Switch cost) | `make test` |
| Whole chain over a full eye (`flow_chain_full_eye`): pyramids of two 2160x2160 frames, flow, scatter and warp with fences | output equal to the model | 5,620,942 words equal, 0 mismatches | `make long` |
| Mean endpoint error of the bit-exact flow against a float64 flow on a float64 pyramid of the same frames, and against the translation. Six 256x256 and six 512x512 textures of 32 waves in random directions (wavelengths 8 to 256 pixels, amplitude growing with the square root of the wavelength) are each moved by a subpixel translation drawn uniformly within 24 pixels in each axis, so up to 34 pixels in length. The figure is one mean over the level-0 blocks of all twelve whose centre lies at least 32 pixels from each edge, four levels at `FLOW_THRESHOLD` 0 (`dv/model/README.rst`, Flow accuracy) | at most 0.1 and 0.3 pixel | 0.076 and 0.178 pixel over 22,272 blocks with seed 1, which CI runs. The seed draws the textures and translations: seeds 1 to 200 give 0.072 and 0.233 over all their blocks and 0.055 to 0.137 and 0.110 to 0.807 a draw, and 32 of the 200 draws miss a target (9 the 0.1, 31 the 0.3 pixel) | `make flow-accuracy` (`ACCURACY_SEED`) |
| The same on four full-eye textures | at most 0.1 and 0.3 pixel | 0.060 and 0.135 pixel with seed 1. Seeds 1 to 50 give 0.061 and 0.150 over all their blocks and 0.051 to 0.140 and 0.092 to 0.563 a draw, and one draw of the 50 (seed 29) misses both targets | `make flow-accuracy-full` (`ACCURACY_SEED`) |
| Eye deadlines missed with both eyes running the whole chain beside six best-effort chains, one flooding and one faulting (`iso_chain`; `iso_stream` for ASW_MV) | none | none | `make test` |
| The same over 1,000,000 cycles with every best-effort context keeping a job queued on every unit (`iso_chain_long`) | none | none over and after the window, and every later check passes (every job complete, the faulting context stopped, 169,169 words equal), run again with the testbench of 536e892 | `make long` |
| Spread of bytes among the five equal-weight best-effort chain contexts that do not fault, over 1,000,000 cycles (`iso_chain_long`), as (most - least) / most | within 10% | 54.1% (2,102,528 to 4,580,000 bytes), missed after the second attempt with the shared deficit (best 41.0%, with a deficit per unit): the four mixed-chain contexts are within 10.0% and the flooding context moves the most | `make long` |
| Spread of bytes among five equal-weight best-effort chain contexts that each keep a candidate waiting on every unit they use, beside both eyes and a faulting context, over 1,000,000 cycles (`iso_chain_flood_long`) | within 10% | 20.2% (1,865,024 to 2,336,160 bytes), missed after the first attempt and listed as a known issue; every later check passes. Each context decodes its ring in order into one slot per unit, so a descriptor that waits for a busy slot holds back its context's work on the other units, and each context's bytes follow the chains it finishes | `make long` (13254a5) |
| Spread of bytes among six equal-weight best-effort flow contexts beside both eyes, over 1,000,000 cycles (`iso_flow_long`; `iso_flow_bucket_long` with one context throttled by its bucket) | within 10% | 4.8% (217,120 to 228,096 bytes) and 4.3% (215,840 to 225,536 bytes) | `make long` |
| Bytes of each best-effort context against its weighted share over 1,000,000 cycles beside both eyes, two contexts at each of weights 1, 2 and 4 on mixed units (`iso_weights_long`) and all on the mixed chain (`iso_weights_mix_long`) | within 10% of the share | worst 168.3% (a warp flooder at weight 2 above its share, flow-only contexts far below theirs), missed after the second attempt (best 64.3%), and 9.7% | `make long` |
| The same run of `iso_weights_long` against the weighted max-min share of the scheduling chapter, with the flow-only contexts held to what they move beside the eyes alone (`iso_weights_flow_long`: 191,808 and 537,664 bytes) | within 10% of the share | 87.6% off (the warp flooder above its share, the flow-only contexts 61.2% and 53.7% below their limits), missed; computed with the model's function from the run's bytes, because the rerun's case predates the in-case check | `make long` (testbench of 15d668d) |
| Spread of bytes among six best-effort contexts beside both eyes with one faulting (`dr5_fairness`), and among equal-weight AXI ports (`axi_fairness`) | within 10% | 0.24% (2,282,208 to 2,287,584 bytes); reads 0.08%, writes 0.08% | `make long` |
| Spread of bytes among six equal-weight best-effort warp contexts (`sr6_warp_drr`, 134,000 cycles), and among five contexts that share the warp, pyramid and flow units in different combinations (`sched_drr_shared`, scheduler unit) | within 10% | 2.5% (413,440 to 424,192 bytes); `sched_drr_shared` passes its 10% check in both simulators | `make test` |
| First access of a waiting best-effort context behind a best-effort segment stalled by a bucket of rate 0 or a write quota of 0, on each unit (`flow_giveup_bucket0`, `warp_giveup_bucket0`, `warp_giveup_wquota0`, `warp_giveup_two`, `pyr_giveup_bucket0`, `scatter_giveup_bucket0`), and of a deadline job that arrives at a give-up (`warp_giveup_deadline`) | the wait of the scheduling chapter (turn, 1,024 cycles, drain, choice) plus fetch and start | flow 4,350 (limit 8,500), warp 901, 876 and 2,960 (6,300 and 11,900) and 3,251 for the first write of `warp_giveup_two` (11,900), whose longest give-up lasts 779 cycles, pyramid 240 (6,300), scatter 533 (2,204), deadline warp 705 (3,124) | `make test` |
| Wait of an eye behind best-effort work at quota 0 or 1 and token rate 1/256 byte, first eye read after the doorbell (`isolation_suspend`, `dr1_quota0`, `dr1_stream_quota1`, `blocking_pyramid`, `blocking_flow`, `blocking_scatter`) | the blocking term of the specification plus fetch and start | warp 598 to 813 cycles (limit 2,924), stream strip 8,901 and 9,295 (18,964), pyramid strip 5,897 and 7,264 (27,524), flow row 4,958 and 5,997 (10,324), scatter row 704 and 934 (1,324) | `make test` |
| Bytes of a best-effort context on the warp unit while it is boosted for the pyramid unit (`boost_scope`) and while its flow leftovers drain (`boost_scope_drain`), above its bucket's rate | within the bucket bound of the specification | 256 bytes (limit 4,352) and 5,056 bytes (limit 8,192) | `make test` |
| First flow read of a best-effort context after its doorbell while another best-effort context holds the flow unit with its write quota committed to 0 (`flow_leave_quota0`) or its bucket emptied (`flow_leave_bucket0`) | one flow row and the margin, 8,700 cycles | 1,047 cycles (first write 1,477) and 4,896 cycles | `make test` |
| Random soak of give-ups on every unit, buckets and quotas to 0 and back, aborts, resets and commits beside both eyes (`soak_mix_s1` to `s3` in `make test`, `s4` to `s40` in `make long`), and aborts of a stalled context around its give-up on every unit (`abort_giveup_*`) | every check passes, every surface equal to the model | 40 of 40 seeds and 16 of 16 abort cases passed on release 1.0. With the stop and boost checks added since, the 16 abort cases pass, and `soak_mix_s1` and `s3` fail only the boost check (GU-21, known issues), with every surface equal to the model. Seeds 4 to 40 were not run again. The longest warp give-up of seeds 1 to 3 on release 1.0 is 907, 750 and 1,119 cycles | `make test`, `make long` |
| First read of a best-effort warp job behind a best-effort stream strip whose context is blocked in mid-strip (`boost_stream_stuck`, ASW_MV) | the turn, the give-up count and the stream-strip blocking term, 24,084 cycles | 1,155 cycles | `make test` |
| Synthesis at the slow corner, aimed at 88% of the period, `asw_flow_top` and `asw_mv_top` | 575 MHz with 174 ps (10%) to spare by the estimate of the layout | On the RTL of 8488982, two runs each: `asw_flow_top` 225 and 225 ps (1,009,391 cells, 189,722 registers, 307,808 µm²) and `asw_mv_top` 218 and 218 ps (826,273 cells, 144,704 registers, 290,299 µm²), both met. The latest path of `asw_flow_top` is the warp filter's product of its vertical texel weights, and that of `asw_mv_top` a product of the warp unit's reciprocal. The ports count from a virtual clock of the same period, which the estimate gives no clock tree, as the layout counts them from a register's clock pin. `doc/design/layout.rst` lists every multiply whose wider operand has 16 bits or more with its stage | `make synth` |
| Synthesized netlists in the simulator from X: `identity_copy` on `asw_flow_top` and `stream_channels` on `asw_mv_top`, every control output known after reset | pass | both pass on the netlists of the second `make synth` run above (52 s and 294 s) | `make gate` |
| Line and branch coverage of the RTL from the Verilator runs of the CI tests, exclusions in `dv/coverage/exclusions.txt` | at least 90% | 98.9% of lines (7,705 of 7,789) and 97.9% of branches (2,465 of 2,518), with 48 lines and 14 branches excluded; the depth unit 98.3% and 94.4% (CI run on d2f5dcb) | `make coverage` |
| Cover points of the test plan (cover properties in `dv/coverage`) | every point hit | 96 of 96 points hit (CI run on d2f5dcb; the report counted 97 on 842aa2f with the same cover files, and the difference was not traced) | `make coverage` |
| Proofs of the AXI tracker's order, the quotas, caps and global limits, the command processor bounce's bound, the warp unit's start bound with and without stops, the depth unit's start bound (depth 48), an inductive proof of the miss counter's saturation, and an unbounded proof that the shared read stream's tag queue loses, duplicates and misroutes no response (four contexts of eight entries) | every proof passes | all eight pass (CI run on d2f5dcb) | `make formal` |
| Mutants, one-line faults applied to copies of the RTL (`dv/mutants/mutants.tsv`, deliberate test bugs) | every mutant killed or shown equivalent | 60 mutants: 57 killed (M57 to M61 new in the depth unit and M62 to M64 in the parallax stage), 2 loop-bound mutants waived as equivalent, 1 proved equivalent (CI run on d2f5dcb). M20 and M39 moved with their lines in 8488982 and keep their faults (`dv/tests/README.rst`) | `make mutants` |

### Layout

`make pnr` lays out every unit whole, as a block of its own, from one `syn/config.mk` and one `syn/asw.sdc` and from the RTL of the checkout, and then fills the table below from the run's reports (`tools/README.rst` names the tools and the report files). The command processor block holds the register block. No unit is split, because the largest, the tile cache at 549,394 cells, was synthesized, laid out and proved equal in 49 minutes and 8.8 GiB on four cores of an 8-core machine with 24 GiB beside the other blocks (`make pnr`). Blocks run side by side, as many as the cores and memory allow, largest first, and each row gives the minutes of the block's synthesis, layout and equivalence check and the peak memory of its largest step. `doc/design/layout.rst` describes the recipe.

The clock is 575 MHz, a period of 1,739 ps. Each port of a block takes a share of the period for its own side, and its delay is the rest, so the two sides of every unit boundary and any logic of `asw_core` between them add up to at most one period: outputs take 40% and inputs 60%, and the ports of paths that run from an input straight to an output or through logic of `asw_core` take the shares of a chain that still adds up to one period (the warp start, strip restart, stop, gradient result and idle, busy and drain flags, give-up, pixel port, completions, memory requests, write beats, stream watchdog and stream grant). `doc/design/layout.rst` lists the chains with their shares and reasons, and `make lint` checks that every listed net and the defaults add up to at most the period and that the period is that of 575 MHz. The logic of `asw_core` itself lies in no block and is timed in `make synth` of the whole tops.

The layout also leaves the reset untimed from the floorplan until the clock tree is built, because it has no buffers until placement repairs it. That is a step of the flow, not a timing exception: every figure below times the reset like any input.

Each routed block is proved equal to its RTL from reset, with the RAM macros compared at their pins and no allowance for an unknown value of the RTL: the RAM wrappers' spare row slots and the gradient unit's slot, step and window-row reads are padded so that every index value reads defined data. A block is `equal` in the table only when the equivalence check ends with exit status 0 and its verdict of equivalence (`tools/README.rst` names the tool and the line it reads).

| Block | Cells | Setup / hold at WC (ps) | Setup / hold at BC (ps) | Router DRC | Unrouted nets | Equivalence | Minutes | Peak memory (GiB) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `asw_tc` | 549,394 and 78 macros, 163,989 µm² | 25.5 / 37.6 | 230.8 / 1.3 | 0 | 0 | equal | 49 | 8.8 |
| `asw_warp` | 323,892 and 26 macros, 44,858 µm² | 35.0 / 77.6 | 177.1 / 24.3 | 0 | 0 | equal | 40 | 4.1 |
| `asw_cmd` | 230,805 and 6 macros, 26,561 µm² | 32.2 / 37.1 | 170.3 / 22.4 | 0 | 0 | equal | 8 | 3.1 |
| `asw_cmd_mv` | 229,675 and 6 macros, 26,394 µm² | 21.7 / 35.4 | 160.8 / 23.7 | 0 | 0 | equal | 5 | 2.7 |
| `asw_grad` | 150,409 and 12 macros, 40,048 µm² | 4.6 / 51.6 | 111.8 / 18.9 | 0 | 0 | equal | 4 | 2.0 |
| `asw_sched` | 134,849, 15,453 µm² | 26.9 / 101.2 | 172.8 / 30.4 | 0 | 0 | equal | 4 | 1.7 |
| `asw_sched_mv` | 133,885, 15,329 µm² | 6.1 / 44.6 | 165.4 / 3.4 | 0 | 0 | equal | 4 | 1.7 |
| `asw_axi_engine` | 125,309, 13,676 µm² | 8.8 / 103.9 | 286.1 / 30.0 | 0 | 0 | equal | 3 | 1.9 |
| `asw_flow` | 133,299 and 15 macros, 17,904 µm² | 26.5 / 71.9 | 169.6 / 27.0 | 0 | 0 | equal | 3 | 1.7 |
| `asw_pyr` | 69,644 and 8 macros, 9,919 µm² | 4.1 / 110.3 | 278.6 / 31.9 | 0 | 0 | equal | 2 | 0.9 |
| `asw_dep` | 45,114 and 4 macros, 5,913 µm² | 42.5 / 106.5 | 294.8 / 33.7 | 0 | 0 | equal | 1 | 0.7 |
| `asw_scat` | 125,567 and 95 macros, 37,922 µm² | 59.2 / 67.1 | 289.2 / 24.1 | 0 | 0 | equal | 4 | 2.2 |
| `asw_out_strip` | 45,335 and 5 macros, 6,214 µm² | 6.7 / 37.0 | 63.8 / 10.2 | 0 | 0 | equal | 2 | 0.7 |
| `asw_out_stream` | 71,856 and 136 macros, 42,524 µm² | 23.8 / 70.6 | 189.4 / 32.6 | 0 | 0 | equal | 3 | 2.1 |

Every row comes from one run of a plain `make pnr` on a clean checkout of d796f45, on an 8-core machine beside `.ci/run`, which ran two blocks at a time on four cores each. The RTL, `syn/` and `tools/pnr_block.sh` of that commit are those of this landing, and the table checks their digest at every step. An earlier run on 8488982, with the same RTL and `syn/`, gave the same figures in every column but the minutes. The scheduler and the command processor are laid out in their ASW_MV configurations as well (`asw_sched_mv` and `asw_cmd_mv`). All fourteen blocks route with no DRC violation and no unrouted net, meet setup and hold at both corners and are proved equal. The tile cache keeps its RAMs 10 um apart and, like both command processor blocks, 20 um inside its core (`doc/design/layout.rst`).

The least margins are setup at the slow corner in the gradient unit (4.6 ps), the pyramid builder (4.1 ps), the ASW_MV scheduler (6.1 ps) and the strip writer (6.7 ps), and hold at the fast corner in the tile cache (1.3 ps) and the ASW_MV scheduler (3.4 ps).

## Known issues

Release 1.0 is the RTL of commit 74115d3. The main line since then adds positional timewarp (the depth unit and the scatter's parallax) and the answers to the findings on release 1.0, and it is not a release: its synthesis, layout and closure come with release 1.1. Figures in this README name the make target and, where it is not release 1.0's, the commit they were measured on. The hang that the new boost checks found on release 1.0 (GU-22, a blocked context's own start offered and not taken) is fixed, and no other data corruption, hang or unbounded wait is known: every case that completes ends with every surface equal to the model, and every best-effort wait listed here ends, the longest at the rate of a slow context that holds a unit (a redo or a stream strip at its own rate). A deadline context that software blocks with a quota of 0 holds its unit until software frees it, because deadline segments are neither preempted nor given up. The scheduling chapter states this, and the stall belongs to that software setting, not to the design. Deadline work is boosted past every best-effort wait listed here. Four fairness targets are missed and listed below with their figures: `iso_chain_long` and `iso_weights_long` after their second attempt, and the new `iso_chain_flood_long` and the max-min share of `iso_weights_long` after their first. The boost bound that the scheduling chapter now states for the warp unit and the stream strip is exceeded in two CI cases (GU-21), which are listed as known issues. The flow unit's switch cost misses its 5% in `flow_switch_cost` and `flow_switch_cost_top`, also listed, and some draws of the flow accuracy case miss its targets.

- `iso_chain_long` misses the isolation target's 10% spread: 54.1% on release 1.0 and the one before, after the second attempt with the shared deficit (the choice by room and the owed turns). The best figure over all attempts is 41.0%, with a deficit per unit two releases back. The four mixed-chain contexts stay within 10.0% of each other. They wait on their own fences and leave the units without candidates, and a unit never idles to let them catch up, so the flooding context takes what they leave. The shared deficit evens out contexts that keep candidates waiting (`dr5_fairness` 0.24%, `iso_flow_long` 4.8%, `iso_flow_bucket_long` 4.3%).
- `iso_weights_long` misses the target for unequal weights after its second attempt: 168.3% off the weighted share on release 1.0 and the one before, best 64.3% with the choice by room alone, before a slow context was made to wait its turn, which cost the warp flooder most of its bandwidth. Contexts that keep only flow jobs queued are limited by the flow unit's rate, far below the bytes a cycle of the warp unit, so they cannot take a byte share beside warp work. `iso_weights_mix_long`, where every context runs the mixed chain, now meets it (9.7%).
- A context whose turn ends by time owes every other context a turn, so a context that moves few bytes a turn gets the round-robin share of turns. When the others' turns end by credit after a few hundred cycles, that can still be most of a unit's time (80% in `sched_drr_slow`), which the scheduling chapter states. Debts outlast stops and class changes until they are paid or the block is reset, so a stale debt can hold a returning context back once.
- A blocked best-effort context's leftovers on a unit are boosted while another context runs there (GU-16), is stopped and still holds the unit (GU-17) or gives up the blocked context's own segment there (GU-18), so after each suspension it can move up to what it left in the unit beyond its bucket and quotas. The scheduling chapter bounds one boost at 33,792 bytes on the warp unit, 8,192 on the pyramid, 54,016 on the flow unit, 23,808 on the scatter and 69,888 on the depth unit, and at 199,680 for a stream strip, and the quota checker fails any boost past it. Measured in the team's simulator (`make sim-test TESTS="boost_excess_warp boost_excess_flow boost_excess_flow_wquota0 boost_excess_stream abort_giveup_warp_during soak_mix_s1 soak_mix_s2 soak_mix_s3"`, on the RTL before the depth unit): 13,568 bytes on the warp unit in the `abort_giveup_warp_*` cases and 4,864 in `soak_mix_s2`, none past the bucket in `boost_excess_warp` (three bursts at a boost edge, which the checker leaves out) and none on the flow unit in `boost_excess_flow` and `boost_excess_flow_wquota0`, 166,144 bytes for the stream strip of `boost_excess_stream`, and up to 9,728 bytes of a running pyramid strip boosted for a deadline candidate in the three soak seeds, against 286,720. One fault is open (GU-21). In `soak_mix_s1` and `soak_mix_s3` one boost of a running warp strip for a deadline candidate moved 50,688 and 61,440 bytes past its quota, above the warp unit's 33,792, and in `dr1_stream_quota1` the boost of a 2160-wide stream strip at quota 1 moved 781 bursts against the stream-strip row's 780. With the fix of GU-22 the timing of `soak_mix_s3` changed and it passes in both simulators, with 33,536 bytes, while `soak_mix_s1` still moves 41,728. `soak_mix_s1` and `dr1_stream_quota1` fail on that check and are listed as known issues. Either the warp row of the chapter counts the fills of the row segments queued in the warp pipeline but not their writes, and a wide stream strip can need three tile rows, or the boost stays up too long. That was not traced to the end. In `boost_excess_warp_narrow` a context with 64-pixel-wide strips blocked by its bucket had its next strip offered and not taken while its earlier strip's fills waited for tokens, so nothing was given up or boosted and a second best-effort context waited for as long as the first stayed blocked (GU-22). The scheduler now boosts a blocked context's leftovers while a start waits for the unit, and the case passes. The boost probe passes all five units, and a read on stream 4 counts as boosted when the pyramid's or the depth unit's boost was up, because the ports do not show which of the two asked. `depth_preempt_rows` moved 1,536 boosted bytes past the quota on the depth unit, against 69,888. The bytes are charged to the deficit. A blocked best-effort stream strip is boosted while it still runs (GU-19), as the bullet on stream strips says. A deadline context's leftovers are not boosted, so a deadline context that cannot write holds up the strip writer's pixel port until it can, as its next segment would.
- The scheduling chapter bounds the time from `ABORT` or a fault to `STOPPED` by the unit's row of the blocking term, the work of other contexts ahead in the warp path and the drain of the context's transactions at its quotas: 5,436 cycles on the warp unit (21,476 in ASW_MV), 27,612 on the pyramid, 10,412 on the flow unit, 6,912 on the scatter and 6,412 on the depth unit at 200 cycles of latency. The cases `abort_giveup_*` and the soak's poll take it, and a stop checker in the testbench holds every stop and fault of every top-level case to it. Measured in the team's simulator with `make sim-test TESTS="abort_giveup_warp_before ... abort_giveup_scatter_redo soak_mix_s1 soak_mix_s2 soak_mix_s3"` on the RTL before the depth unit: the longest abort of the `abort_giveup_*` cases took 596 cycles against its bound of 5,244, and the longest stop of the three soak seeds 720 cycles against 6,194 (the least margin was 253 cycles, in `soak_mix_s1`). The bound does not cover the leftovers of a best-effort context that is only slow, not blocked, ahead of the stopped context on the warp unit, which are not boosted and drain at their own rate, nor a deadline context with a quota below 16, nor a stopped stream strip, which waits for a grant of its channel. These were found by reasoning and no case drives them. The soak's chains reach their bound only past the reset's slot, so the soak still polls them for 4,000 cycles there, tighter than the bound. The `during` timings of `abort_giveup_*` rest on one measured cycle of this design, so a timing change can move the abort out of the give-up with the case still passing.
- The memory model's own quota check sees no boosts, so in cases with more than one context it checks best-effort contexts against the global limits. The quota checker at the AXI port (`dv/tb/asw_quota_check.sv`) takes the scheduler's boost and checks every context's quotas and bucket bound exactly in every case.
- A give-up on the warp unit waits until no beat, tile request, vector read or burst of the context's own earlier strips is left in the warp path. While the context may write, the strip writer lets the earlier strips' listed segments out during the give-up (GU-15). A given-up context's burst queued behind a deadline context's burst that may not write waits for that context.
- In `soak_mix_s1` and `soak_mix_s3` (`make test`) the longest warp give-up lasted 53,121 and 29,760 cycles before a blocked context was boosted during its own give-up (GU-18), and lasted 907 and 1,119 cycles on release 1.0. A probe traced the long give-ups on the RTL before GU-17 to a context whose strip was given up while its earlier strip's reads waited for tokens of a bucket at rate 0, which held the warp unit's discard gate closed. The boost of GU-18 acts on every unit, but only the warp unit's give-ups were measured with it.
- The pyramid releases a strip only once its writes are acknowledged, so that a give-up of the next strip cannot discard them in the engine (GR-1). This costs the first pass 4.59 pixels a clock against 4.98 before (`pyr_perf`, target 4). `pyr_giveup_queued` passed before that fix as well, because its timing does not reach the loss, and `soak_pyr_abort_quota` no longer reaches the timing of the check it was written for. The pyramid unit tests `pyr_give_up_queued` and `pyr_stop_after_join` do. The top-level sweep `pyr_giveup_queued_16` to `_64` moves the give-up across the end of a strip with every write held past the give-up count, but cannot show from the ports that it reached a strip's last write.
- Five faults planted in copies of the deadline compare's parts while it was split were caught by `sched_edf_parts` and missed by `sched_edf` and `sched_edf_wrap`, whose deadlines lie within a few thousand cycles of each other, so that the upper parts change together. Only one of them is in the mutant table (M50).
- The flow unit's context switch costs 436 cycles at level 0 with a full-width row of another context between the resumed rows, 7.8% of a 5,573-cycle turn (`flow_switch_cost`), and 741 cycles, 13.9% of a 5,314-cycle row, between two full-width best-effort contexts at the top level (`flow_switch_cost_top`, with that case's frames), against under 5%. The resumed context reloads its I rows and its J lines, which the other context's row has evicted. One attempt, a least flow turn of several rows (`FLOW_QUANTUM` of 64 KiB and a flow turn by time of 20,480 cycles), was tried and left out, because the top-level switch still cost 6.0% and `iso_flow_long` spread by 10.3%.
- `make elab` warns that reads of the gradient unit's three-entry slot arrays (`asw_grad_iload.sv`) and of the behavioural RAM arrays, which become macros in layout, could pass their ends. The indices are bounded by design and asserted in simulation.
- A redo of a given-up segment is given up again only while its context is blocked (bucket at rate 0, quota 0, or held flow writes), so a best-effort candidate can wait behind the redo of a slow context for as long as the redo takes at that context's rate. Without the rule a slow context would redo its first row forever.
- A stream strip is never given up, because the reorder buffer holds part of it. A best-effort stream strip whose context is blocked is boosted instead once it has stalled for the give-up count after its turn ended (GU-19), so it can move the rest of one strip past its bucket and quotas, and the best-effort work behind it waits for the rest of the strip at the global limits. A stream strip whose context is only slow still holds the warp unit until it ends at its own rate. Deadline work is not held up, because it boosts the running segment.
- A scatter give-up waits while the context still has writes of another job or of a row released as the give-up rose, because the engine sees the give-up only through the scatter's discard gate, and meanwhile the given-up job's read holds the scatter's read port. A blocked context is boosted during its own give-up (GU-18), so those writes drain at the global limits, but no scatter case measures it. A given-up scatter job's dropped bursts keep its `ctx_pending` high until they reach the head of the burst queue. A pyramid give-up during a strip's set-up waits for the previous strip's write responses.
- The strip writer keeps a buffer free for a second best-effort context, but its pixel port is in order, so three or more best-effort contexts share the one buffer kept back. Found by reasoning.
- The reset of an idle context (`RESET` in `IDLE`) leaves its deficit as it is, which the scheduling chapter states. The deficit is bounded, so this only moves which context goes first for a while.
- A request of the AXI engine loaded in the one to three cycles before its context's quota, cap or bucket drops can still wait at the head of its port. The memory chapter states it, and the give-up discards such a request on a given-up unit. At the command processor's ports, which serve every context, the engine bounces such a head once it has waited 16 cycles with another request behind it, and the command processor requests it again (GU-9 in `doc/design_review.rst`). The strip writer's port and the flow unit's write lanes still hold such a request until its context may issue, so a deadline context's request behind it waits as long. Found by reasoning, not by a test.
- `o_grant_ready` follows `i_grant_channel` in the same cycle, as the specification's grant handshake requires, so the pair takes 80% of the period on each side in `syn/asw.sdc` and the display controller is taken to drive and take it from registers.
- A flow write error can be reported on a later row of the same context (the job still ends with an error). The J tag stage relies on `invalidate` at every change of a context's J surface, as the specification states. After a flow give-up, blocks already past the gradient unit's front still request a few J fills, which the engine discards.
- The pyramid builder reads ahead only within a level, so the first strip of each level and a strip after another context's strip pay the read latency. Scatter job tags wrap after four jobs, so a job waits for the clear of a stopped job four starts back (at most 2,312 cycles), and the whole ring is cleared in about 2,350 cycles after a block reset.
- `MISS_COUNT` reaches saturation in simulation only through a testbench preset of the counter (`miss_count_saturate`); the count from 0 to 2^32 - 3 is covered by the proof `formal-miss_count` alone.
- The flow as specified does not track a 64-pixel object that moves 32 pixels (the float64 model fails the same way), so `flow_leading_edge` checks the leading edge at 16 pixels and compares the rest word for word. The same algorithm, with or without rounding, loses part of a large motion on some textures of the flow accuracy case, so some draws of `make flow-accuracy` miss its targets, as its row under Measured results gives.
- The command processor decodes in ring order, so a fence wait on a later descriptor of the same context hangs that context. The specification states how software recovers it with `ABORT` and `RESET`, and `fence_hang_abort` and `fence_hang_reset` run that recovery beside the eyes.
- The AXI engine keeps one holding register a read port for completions of dropped reads, so a second dropped read on a busy port waits for a gap. The tile cache stalls a whole tag pass when one tile class has no free line.
- Homographies that shrink the image by more than about 2.6 drop the warp to one or two pixels a clock. The warp target holds for a smooth field. A rough field, whose block vectors are drawn uniformly within 32 pixels, gives 3.15 to 3.19 pixels a clock (`throughput_random_field`), and RVALID gaps on 20% of the cycles beside a D32F depth job give 2.96 to 3.01 (`throughput_depth_rvalid_gaps`), both below 3.4. Both are bands (128 and 256 rows), which clamp more of their samples at their edges than a full eye does, so a full eye under these conditions is likely slower still. No full-eye case of either is kept.
- Verilator does not count an `if` arm that ends in `return` inside a function, and gives no branch points to case items, so some function arms show as missed and case items count as lines only.
- `warp_giveup_bucket0` and `warp_giveup_wquota0` hung in both simulators on the RTL before the tile cache's pick stage and the warp path's give-up fixes (the second context read 8,832 bytes and then stopped), and pass since. The give-up fixes removed a jam at the strip writer's output port that fits what was seen (GU-2 in `doc/design_review.rst`), but the hang was not traced, so a timing-dependent cause may remain.
- Positional timewarp on the main line: the depth unit, the scatter's parallax and the fill between rows pass every depth and parallax case of `make test` in both simulators, and the `make throughput` and `make parallax-accuracy` targets are met (see Measured results). The scatter keeps its ring at 34 block rows and holds the two rows before the one it writes in a separate 270-word row buffer, which gives the fill between rows the 35th row that the plan asked for. The eyes' deadlines in `iso_chain_depth` share the flow job's due time and budget nothing for the depth job, which is enough at 64x64 but is not a derived figure.
- The tag queue of the shared read stream is proved unbounded (`make formal`, `tag_queue`) at four contexts of eight entries, not at the design's eight contexts of 32, whose proof had not finished after about three minutes. The same properties run as assertions in every simulation at full size.
- `sched_dep_drr` (scheduler unit test, 300,000 cycles) keeps each context within 10% of its share, but two of its contexts differed by 12.7% of the more in the team's simulator (8.3% in Verilator), so the pairwise 10% of the isolation target is not met in that run.
