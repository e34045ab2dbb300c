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
- AXI engine: eight read and five write request ports with `{context, stream}` IDs, four base/limit windows per context checked on every burst before issue, read and write quotas, global and best-effort caps, token buckets, a boost per unit and context that lifts only that unit's streams to deadline class, the global limits and no bucket, deadline-first arbitration and per-context byte deficit round robin, eligibility export, pending transactions per unit, drain on stop, error responses and byte counters.
- Scheduler: earliest deadline first from a registered pairwise deadline order, with the tie rules and 64-bit wrap, deficit round robin among best-effort work with a quantum of its own on the flow unit (`FLOW_QUANTUM`) and a turn of at most `WEIGHT` x 4,096 cycles while other best-effort work waits, suspension of best-effort warp strips at row segments, priority inheritance per unit with bucket bypass and a boost kept while a released context's leftovers drain from that unit, a scatter lock, per-strip deadline check with a miss counter.
- Tile cache: 64 KiB of 8x8 tiles in 16 skewed banks, four bilinear quads a clock inside a 16x16 window, hit under miss with 32 fills in flight.
- Warp pipeline: homography by incremental sums, table-seeded Newton-Raphson reciprocal, decoupled vector-field cache with bilinear lookup and clamping, edge clamp, bilinear filter for RGBA8 and RGB10A2, four pixels a clock.
- Strip writer: a registered pixel port ready from a two-beat input buffer, 256-byte bursts with strobes at the right edge, per-context order, at most six of its eight segment buffers held by one context, five by best-effort contexts and four by one best-effort context, strip completion after the last write response.
- Stream output (ASW_MV): a registered pixel port ready, AXI4-Stream outputs from registers, per-channel grant counters, one in-place reorder buffer of 16 rows of 2160 pixels with the t·S mod (N - 1) addressing, strip headers, RGB10A2 to RGBA8 conversion, closing of stopped strips and the TREADY watchdog.
- Vector scatter: phase scaling, forward splat into a 34-row on-chip ring of four entries a RAM word with read-modify-write forwarding at one splat a clock, job tags in the ring entries so that a new job splats at once, depth and motion collision rule, hole fill from the background neighbour.
- Pyramid builder (ASW_FLOW): luma from RGBA8 and RGB10A2, the 5-tap binomial filter and 2:1 decimation in strips of 8 output rows that re-read their overlap rows, reads of the next strip ahead of its start within a level, 8x8 luma tiles.
- Gradient unit (ASW_FLOW): I line buffer of three tile rows, decoupled 32 KiB J tile cache with hit under miss and the context in its tags, central differences, bilinear J patch and the five 5x5 sums.
- Flow solver (ASW_FLOW): block-row segments over up to four levels, upsampled start fields read back after their last write response, three sweeps a row, split multiplies, the shared reciprocal and a pipelined square root, the level-0 field negated, save and restore on every context switch, which waits only for the context's own writes that a read would overtake, and two write lanes of one context each, offered to memory only while their context may write.

The specification is `doc/interface.rst`, and software sees the block through the register header `include/asw_regs.h`. Design notes of the larger units are in `doc/design`, the design review findings and their tests in `doc/design_review.rst`, and the test plan in `dv/tests/README.rst`. Everything that names the simulator, synthesis, layout and equivalence tools lives in `tools/` (see `tools/README.rst`).

## Test command

```
make ci
```

This runs `make lint` (Verilator `-Wall` and slang on both tops), `make test` (Python model tests, then every unit and top-level test in both simulators, the Verilator builds with coverage), `make elab` (structural check for latches, loops, undriven and multiply driven nets), `make formal` (bounded proofs in `dv/formal`), `make mutants`, `make flow-accuracy` and `make coverage`. `.ci/run` installs NumPy, SciPy and pytest and then runs it. One run on a clean clone of this release with an empty `HOME` took 27 minutes 33 seconds on an 8-core machine and passed: 208 model tests, 174 tests in each simulator, four of four proofs, every mutant killed or shown equivalent, and both accuracy and both coverage targets. `make synth`, `make gate`, `make pnr`, `make throughput` and `make long` run outside CI. Tests listed in `dv/tests/known_issues.txt` are reported and do not fail the run.

## Measured results

Each figure names the make target that measured it. Targets are the requirements' figures. The `make test`, `make coverage`, `make formal`, `make mutants`, `make flow-accuracy`, `make synth` and `make gate` figures come from the RTL of this release. `make throughput` and `make long` ran on the merge before the last two RTL changes, the held flow writes and the skid buffers of the AXI address queues. The held flow writes act only when a best-effort context's flow writes wait 512 cycles, which no throughput case and no warp-only long case does, and the skid buffers leave every port cycle the same (the top-level cases gave the same cycle counts before and after). The layout's provenance is under Layout.

| Figure | Target | Measured | Target run |
| --- | --- | --- | --- |
| Warp output over a full 2160x2160 eye, vectors to 32 pixels, 5 degrees, 200-cycle latency, 20% memory backpressure (`full_eye_throughput`) | at least 3.4 pixels a clock | 3.756 pixels a clock (1,242,010 cycles) | `make throughput` |
| Warp output to the stream over a full eye, the same with TREADY always high (`stream_full_eye_throughput`) | at least 3.4 pixels a clock | 3.681 pixels a clock (1,267,471 cycles) | `make throughput` |
| The same with 20% TREADY drops as well (`stream_full_eye_tready_drops`) | the port's ceiling of 3.2 pixels a clock (four pixels a beat) | 3.174 pixels a clock (1,469,890 cycles) | `make throughput` |
| Flow job over a full eye, 1080x1080 at level 0, four levels, three iterations (`flow_full_eye`, doorbell to fence) | one block iteration every 8 clocks (0.125) | 0.134 (290,715 block iterations in 2,172,718 cycles) | `make throughput` |
| Vector scatter job over a full eye (270x270 blocks), 200-cycle latency (`scatter_full_eye`, doorbell to fence) | at most 200,000 cycles | 157,582 cycles | `make throughput` |
| Pyramid job over a full eye, 2160x2160 RGBA8 to four levels of luma, fixed 200-cycle latency (`pyr_full_eye`, doorbell to fence) | at most 1,560,000 cycles | 1,296,124 cycles, every pyramid word equal to the model | `make throughput` |
| The same at the unit, starts 12 cycles after each release (`pyr_unit_full_eye`) | at most 1,560,000 cycles | 1,248,008 cycles, level 0 at 4.94 pixels a clock | `make throughput` |
| Pyramid first pass, 512x256 RGBA8, fixed 200-cycle latency (`pyr_perf`) | four pixels a clock | 4.98 pixels a clock | `make test` |
| Flow unit's context switch at level 0, 270-block rows, 200-cycle latency (`flow_switch_cost`) | under 5% of a best-effort flow turn (`FLOW_QUANTUM` of 8 KiB, one level-0 row of 5,576 cycles) | 250 cycles a switch, 4.5% of a turn | `make test` |
| Whole chain over a full eye (`flow_chain_full_eye`): pyramids of two 2160x2160 frames, flow, scatter and warp with fences | output equal to the model | 5,620,942 words equal, 0 mismatches | `make long` |
| Mean endpoint error of the bit-exact flow against the float64 model and against ground truth, six 256x256 and six 512x512 textures moved up to 24 pixels | at most 0.1 and 0.3 pixel | 0.076 and 0.178 pixel | `make flow-accuracy` |
| The same on four full-eye frames (earlier release, the flow arithmetic is unchanged) | at most 0.1 and 0.3 pixel | 0.060 and 0.135 pixel | `make flow-accuracy-full` |
| Eye deadlines missed with both eyes running the whole chain beside six best-effort chains, one flooding and one faulting (`iso_chain`; `iso_stream` for ASW_MV) | none | none | `make test` |
| The same over 1,000,000 cycles with every best-effort context keeping a job queued on every unit (`iso_chain_long`) | none | none up to the end of the window (the run stops at the spread check below, so the later checks were not reached) | `make long` |
| Spread of bytes among the five equal-weight best-effort chain contexts that do not fault, over 1,000,000 cycles (`iso_chain_long`), as (most - least) / most | within 10% | 41.0% (2,310,528 to 3,915,808 bytes), missed: the four mixed-chain contexts are within 9.0% and the flooding context moves the most | `make long` |
| Spread of bytes among six equal-weight best-effort flow contexts beside both eyes, over 1,000,000 cycles (`iso_flow_long`; `iso_flow_bucket_long` with one context throttled by its bucket) | within 10% | 5.2% (224,096 to 236,352 bytes) and 9.3% (221,856 to 244,480 bytes) | `make long` |
| Spread of bytes among six best-effort contexts beside both eyes with one faulting (`dr5_fairness`), and among equal-weight AXI ports (`axi_fairness`) | within 10% | 5.4% (2,667,904 to 2,820,480 bytes); reads 0.09%, writes 0.18% | `make long` |
| Spread of bytes among six equal-weight best-effort warp contexts (`sr6_warp_drr`, 134,000 cycles) | within 10% | 4.3% (473,344 to 494,848 bytes) | `make test` |
| Wait of an eye behind best-effort work at quota 0 or 1 and token rate 1/256 byte, first eye read after the doorbell (`isolation_suspend`, `dr1_quota0`, `dr1_stream_quota1`, `blocking_pyramid`, `blocking_flow`, `blocking_scatter`) | the blocking term of the specification plus fetch and start | warp 598 to 813 cycles (limit 2,924), stream strip 8,901 and 9,295 (18,964), pyramid strip 5,767 and 7,106 (27,524), flow row 4,958 and 5,997 (10,324), scatter row 704 and 934 (1,324) | `make test` |
| Bytes of a best-effort context on the warp unit while it is boosted for the pyramid unit (`boost_scope`) and while its flow leftovers drain (`boost_scope_drain`), above its bucket's rate | within the bucket bound of the specification | 256 bytes (limit 4,352) and 5,056 bytes (limit 8,192) | `make test` |
| First flow read of a best-effort context after its doorbell while another best-effort context holds the flow unit with its write quota committed to 0 (`flow_leave_quota0`) or its bucket emptied (`flow_leave_bucket0`) | one flow row and the margin, 8,700 cycles | 1,049 cycles (first write 1,440) and 4,825 cycles | `make test` |
| Synthesis at the slow corner, aimed at 88% of the period, `asw_flow_top` and `asw_mv_top` | 575 MHz with 174 ps (10%) to spare by the estimate of the layout | `asw_flow_top` 223 ps (922,463 cells, 157,916 registers, 289,795 µm²), `asw_mv_top` 198 ps (737,350 cells, 112,988 registers, 271,773 µm²). The latest paths are the AXI write data buffer to `o_wdata` and the warp's vector tag and vector data stages. The run before the AXI address queues became skid buffers kept 161 ps on `asw_flow_top` | `make synth` |
| Synthesized netlists in the simulator from X: `identity_copy` on `asw_flow_top` and `stream_channels` on `asw_mv_top`, every control output known after reset | pass | both pass on the netlists of this release (181 s and 460 s) | `make gate` |
| Line and branch coverage of the RTL from the Verilator runs of the CI tests, exclusions in `dv/coverage/exclusions.txt` | at least 90% | 99.3% of lines (6,180 of 6,224) and 98.6% of branches (1,950 of 1,978), with 47 lines and 14 branches excluded | `make coverage` |
| Cover points of the test plan (cover properties in `dv/coverage`) | every point hit | 62 of 62 points hit (63 of 63 cover properties and bins with the strip writer's own) | `make coverage` |
| Bounded proofs of the AXI tracker's order, the quotas, caps and global limits, and the warp unit's start bound with and without stops | every proof passes | all four pass (depths 14, 9, 48 and 48) | `make formal` |
| Mutants, one-line faults applied to copies of the RTL (`dv/mutants/mutants.tsv`) | every mutant killed or shown equivalent | 33 mutants: 30 killed, 2 loop-bound mutants waived as equivalent, 1 proved equivalent (`make mutant-proofs`) | `make mutants` |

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
| `asw_tc` | not run | - | - | - | - | - | - | - |
| `asw_warp` | not run | - | - | - | - | - | - | - |
| `asw_cmd` | not run | - | - | - | - | - | - | - |
| `asw_grad` | not run | - | - | - | - | - | - | - |
| `asw_sched` | not run | - | - | - | - | - | - | - |
| `asw_axi_engine` | not run | - | - | - | - | - | - | - |
| `asw_flow` | not run | - | - | - | - | - | - | - |
| `asw_pyr` | not run | - | - | - | - | - | - | - |
| `asw_scat` | not run | - | - | - | - | - | - | - |
| `asw_out_strip` | not run | - | - | - | - | - | - | - |
| `asw_out_stream` | not run | - | - | - | - | - | - | - |

The table is written by `make pnr` on the release; a block that was not run shows `not run`.

## Known issues

This release is not release 1.0. A best-effort context whose bucket runs dry in the middle of a flow row still holds the flow unit against other best-effort work, the isolation spread of `iso_chain_long` is missed, the command processor misses setup as a whole block, and the gradient unit's routed block has no equivalence verdict.

- A best-effort flow row of a context whose bucket holds no tokens at rate 0 never reaches its end, and the flow unit is preempted only at block-row boundaries, so another best-effort context's flow job waits until software gives the bucket tokens (a commit now loads within 1,024 cycles) or stops the context. Deadline work is not held up, because it boosts the running segment. The flow unit would need to give up a row in mid-row and redo it from the row's saved state. Found by reasoning; `flow_leave_bucket0` loads its empty bucket while the other context already holds the unit, so it does not show this.
- A best-effort flow context is left out of the flow unit's choice once its writes have been held for 512 cycles. If its writes stop being granted less than 512 cycles before the end of a level, its next segment can already be the first row of the next level, which waits on the unit for those writes, and another best-effort context then waits as behind an empty bucket. No case makes that timing. The flow unit would need to check its own held writes before it starts the coarse field read. Found by reasoning.
- `iso_chain_long` misses the isolation target's 10% spread (41.0%). The four best-effort contexts that run the mixed chain stay within 9.0% of each other, but the context that floods the warp unit with wide strips moves the most. Each unit keeps its own deficit and charges a context its whole traffic, and the mixed chains run on four units at once and wait on their own fences, so the flood takes the warp unit's share that the others leave. Charging each unit only its own traffic would not even out total bytes. One deficit a context shared by all units would, but that is an architecture change that needs its own design review.
- The strip writer keeps a buffer free for a second best-effort context, but its pixel port is in order, so the beats behind a throttled context's fifth segment still wait, and three or more best-effort contexts share the one buffer kept back. Found by reasoning.
- A best-effort turn that ends by time keeps its credit, so a context that cannot move its quantum within `WEIGHT` x 4,096 cycles gets about its weighted share of the unit's time rather than of the bytes. `iso_flow_bucket_long`, with one context throttled by its bucket, comes to 9.3%, close to the 10% target.
- A request of the AXI engine loaded in the one to three cycles before its context's quota, cap or bucket drops can still wait at the head of its port. The memory chapter states it.
- `make synth` meets its margin, but the estimate moves by tens of picoseconds between runs of small changes (`asw_flow_top` kept 205 ps before the held flow writes, 161 ps with them and 223 ps once the AXI address queues were skid buffers), because synthesis spends time beyond its aim on area. The latest paths end within about 25 ps of the aim, so a small change can take a top below 174 ps again.
- `make pnr` (third round of the layout, every unit whole): the command processor misses setup at WC on the paths from `i_rd_eligible` to `o_rd_req` and from `i_wr_eligible` to `o_wr_req`, by 88 ps in its first layout of this round and by 165 ps in its second. Both run through the command processor without a register (the eligible flag masks the descriptor fetch and fence write requests, a round-robin arbiter picks one and the grant selects its address), and a path from an input straight to an output of a block has only 20% of the period. The request ports of the fetch and fence logic need a register. The tile cache at the RTL before its pick stage did not route (global routing ended in congestion after 53 minutes, 592 ps short of setup after the clock tree), which the pick stage of this release addresses.
- `make pnr`: the equivalence check of the gradient unit's routed block gives no verdict. In two runs (1,530 s and 2,838 s) it found no relation between the registers of the RTL and the netlist, and 862 registers of the RTL had no partner, among them bits of `u_gather.block_r` that synthesis holds constant and registers that it merged (`u_front.row_ctx_r`). A check of a synthesis that keeps every register had no verdict either when it was stopped after 1,620 s. The block routes with no violation and meets setup and hold at both corners.
- `o_grant_ready` follows `i_grant_channel` in the same cycle, as the specification's grant handshake requires, so `syn/asw.sdc` gives that port pair a fifth of the period on each side, with the reason. The stream output's `i_watchdog` to `o_watchdog_event`, which are internal nets of `asw_mv_top` but ports of the stream block, get the same budget. The stream block meets timing with both.
- A flow write error can be reported on a later row of the same context (the job still ends with an error). The J tag stage relies on `invalidate` at every change of a context's J surface, as the specification states.
- The pyramid builder reads ahead only within a level, so the first strip of each level and a strip after another context's strip pay the read latency. Scatter job tags wrap after four jobs, so a job waits for the clear of a stopped job four starts back (at most 2,312 cycles), and the whole ring is cleared in about 2,350 cycles after a block reset.
- In cases with deadline work, the memory model checks best-effort contexts against the global limits rather than their own quotas, because it cannot see the boost. The AXI engine's unit test and `make formal` check the quotas exactly.
- The specification does not say what the scatter stores for a scaled component of +2048, or whether the hole fill breaks a depth tie by motion. The unit and the model take the left neighbour, and the cases avoid +2048.
- The flow as specified does not track a 64-pixel object that moves 32 pixels (the float64 model fails the same way), so `flow_leading_edge` checks the leading edge at 16 pixels and compares the rest word for word. One 512x512 texture alone scores 0.40 pixel against ground truth; the mean meets the target.
- The command processor decodes in ring order, so a fence wait on a later descriptor of the same context hangs that context. The specification states how software recovers it with `ABORT` and `RESET`, and `fence_hang_abort` and `fence_hang_reset` run that recovery beside the eyes.
- The AXI engine keeps one holding register a read port for completions of dropped reads, so a second dropped read on a busy port waits for a gap. The tile cache stalls a whole tag pass when one tile class has no free line.
- Homographies that shrink the image by more than about 2.6 drop the warp to one or two pixels a clock.
- Verilator does not count an `if` arm that ends in `return` inside a function, and gives no branch points to case items, so some function arms show as missed and case items count as lines only.
- `make elab` warns that reads of the gradient unit's three-entry slot arrays and of the RAM wrappers' non-power-of-two arrays could pass their ends. The indices are bounded by design and asserted in simulation.
- `rtl/cmd/asw_regs.sv` (628 lines) is above the 600-line guide with its declarations and assertions.
