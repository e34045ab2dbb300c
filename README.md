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

- APB4 register block with per-context shadow registers, commit and load at segment start, W1C events and one level interrupt.
- Command processor: eight descriptor rings with doorbells, fetch limited to eligible contexts, descriptor checks that fault only their context, one job slot per context and unit, fence wait, in-order fence signals with write-back, abort, fault, drain and context reset.
- AXI engine: eight read and five write request ports with `{context, stream}` IDs, four base/limit windows per context checked on every burst before issue, read and write quotas, global and best-effort caps, token buckets, a boost per unit and context that lifts only that unit's streams to deadline class, the global limits and no bucket, deadline-first arbitration and per-context byte deficit round robin, eligibility export, pending transactions per unit, drain on stop, error responses and byte counters.
- Scheduler: earliest deadline first from a registered pairwise deadline order, with the tie rules and 64-bit wrap, deficit round robin among best-effort work with a quantum of its own on the flow unit (`FLOW_QUANTUM`), suspension of best-effort warp strips at row segments, priority inheritance per unit with bucket bypass and a boost kept while a released context's leftovers drain from that unit, a scatter lock, per-strip deadline check with a miss counter.
- Tile cache: 64 KiB of 8x8 tiles in 16 skewed banks, four bilinear quads a clock inside a 16x16 window, hit under miss with 32 fills in flight.
- Warp pipeline: homography by incremental sums, table-seeded Newton-Raphson reciprocal, decoupled vector-field cache with bilinear lookup and clamping, edge clamp, bilinear filter for RGBA8 and RGB10A2, four pixels a clock.
- Strip writer: 256-byte bursts with strobes at the right edge, per-context order, at most six of its eight segment buffers held by one context, five by best-effort contexts and four by one best-effort context, strip completion after the last write response.
- Stream output (ASW_MV): per-channel grant counters, one in-place reorder buffer of 16 rows of 2160 pixels with the t·S mod (N - 1) addressing, strip headers, RGB10A2 to RGBA8 conversion, closing of stopped strips and the TREADY watchdog.
- Vector scatter: phase scaling, forward splat into a 34-row on-chip ring of four entries a RAM word with read-modify-write forwarding at one splat a clock, job tags in the ring entries so that a new job splats at once, depth and motion collision rule, hole fill from the background neighbour.
- Pyramid builder (ASW_FLOW): luma from RGBA8 and RGB10A2, the 5-tap binomial filter and 2:1 decimation in strips of 8 output rows that re-read their overlap rows, reads of the next strip ahead of its start within a level, 8x8 luma tiles.
- Gradient unit (ASW_FLOW): I line buffer of three tile rows, decoupled 32 KiB J tile cache with hit under miss and the context in its tags, central differences, bilinear J patch and the five 5x5 sums.
- Flow solver (ASW_FLOW): block-row segments over up to four levels, upsampled start fields read back after their last write response, three sweeps a row, split multiplies, the shared reciprocal and a pipelined square root, the level-0 field negated, and save and restore on every context switch, which waits only for the context's own writes that a read would overtake.

The specification is `doc/interface.rst`, and software sees the block through the register header `include/asw_regs.h`. Design notes of the larger units are in `doc/design`, the design review findings and their tests in `doc/design_review.rst`, and the test plan in `dv/tests/README.rst`. Everything that names the simulator, synthesis, layout and equivalence tools lives in `tools/` (see `tools/README.rst`).

## Test command

```
make ci
```

This runs `make lint` (Verilator `-Wall` and slang on both tops), `make test` (Python model tests, then every unit and top-level test in both simulators, the Verilator builds with coverage), `make elab` (structural check for latches, loops, undriven and multiply driven nets), `make formal` (bounded proofs in `dv/formal`), `make mutants`, `make flow-accuracy` and `make coverage`. `.ci/run` installs NumPy, SciPy and pytest and then runs it. One run on a clean clone with an empty `HOME` took 28 minutes 42 seconds on an 8-core machine that was running other simulations at the same time. `make synth`, `make gate`, `make pnr`, `make throughput` and `make long` run outside CI. Tests listed in `dv/tests/known_issues.txt` are reported and do not fail the run.

## Measured results

Each figure names the make target that measured it. Targets are the requirements' figures. The `make test`, `make coverage`, `make formal`, `make mutants`, `make flow-accuracy` and `make pnr` figures and the isolation cases of `make long` come from the RTL of this release. The other `make throughput` and `make long` cases ran on an earlier merge of it, before the scheduler's deficit sums were split into two halves for timing and before `FLOW_QUANTUM` took its 8 KiB reset value. The split builds the same sums and moves no cycle (`sr6_warp_drr` gave the same bytes before and after), and the quantum only changes how best-effort flow contexts take turns, which those warp-only and single-context cases do not exercise.

| Figure | Target | Measured | Target run |
| --- | --- | --- | --- |
| Warp output over a full 2160x2160 eye, vectors to 32 pixels, 5 degrees, 200-cycle latency, 20% memory backpressure (`full_eye_throughput`) | at least 3.4 pixels a clock | 3.757 pixels a clock (1,241,986 cycles) | `make throughput` |
| Warp output to the stream over a full eye, the same with TREADY always high (`stream_full_eye_throughput`) | at least 3.4 pixels a clock | 3.681 pixels a clock (1,267,469 cycles) | `make throughput` |
| The same with 20% TREADY drops as well (`stream_full_eye_tready_drops`) | the port's ceiling of 3.2 pixels a clock (four pixels a beat) | 3.174 pixels a clock (1,469,912 cycles) | `make throughput` |
| Flow job over a full eye, 1080x1080 at level 0, four levels, three iterations (`flow_full_eye`, doorbell to fence) | one block iteration every 8 clocks (0.125) | 0.134 (290,715 block iterations in 2,172,660 cycles) | `make throughput` |
| Vector scatter job over a full eye (270x270 blocks), 200-cycle latency (`scatter_full_eye`, doorbell to fence) | at most 200,000 cycles | 157,582 cycles | `make throughput` |
| Pyramid job over a full eye, 2160x2160 RGBA8 to four levels of luma, fixed 200-cycle latency (`pyr_full_eye`, doorbell to fence) | at most 1,560,000 cycles | 1,296,124 cycles, every pyramid word equal to the model | `make throughput` |
| The same at the unit, starts 12 cycles after each release (`pyr_unit_full_eye`) | at most 1,560,000 cycles | 1,247,989 cycles, level 0 at 4.94 pixels a clock | `make throughput` |
| Pyramid first pass, 512x256 RGBA8, fixed 200-cycle latency (`pyr_perf`) | four pixels a clock | 4.98 pixels a clock | `make test` |
| Flow unit's context switch at level 0, 270-block rows, 200-cycle latency (`flow_switch_cost`) | under 5% of a best-effort flow turn (`FLOW_QUANTUM` of 8 KiB, one level-0 row of 5,582 cycles) | 237 cycles a switch, 4.2% of a turn | `make test` |
| Whole chain over a full eye (`flow_chain_full_eye`): pyramids of two 2160x2160 frames, flow, scatter and warp with fences | output equal to the model | 5,620,942 words equal, 0 mismatches, in about 5.9 million cycles (the simulator's time at 10 ps a cycle), on an earlier merge of this release before the scheduler's timing change and the 8 KiB flow quantum | `make long` |
| Mean endpoint error of the bit-exact flow against the float64 model and against ground truth, six 256x256 and six 512x512 textures moved up to 24 pixels | at most 0.1 and 0.3 pixel | 0.076 and 0.178 pixel | `make flow-accuracy` |
| The same on four full-eye frames (earlier release, the flow arithmetic is unchanged) | at most 0.1 and 0.3 pixel | 0.060 and 0.135 pixel | `make flow-accuracy-full` |
| Eye deadlines missed with both eyes running the whole chain beside six best-effort chains, one flooding and one faulting (`iso_chain`; `iso_stream` for ASW_MV) | none | none | `make test` |
| The same over 1,000,000 cycles with every best-effort context keeping a job queued on every unit (`iso_chain_long`) | none | none up to the end of the window (the run stops at the spread check below, so the later checks were not reached) | `make long` |
| Spread of bytes among the five equal-weight best-effort chain contexts that do not fault, over 1,000,000 cycles (`iso_chain_long`) | within 10% | 40.6% (2,267,392 to 3,814,016 bytes), missed after two attempts: the four mixed-chain contexts are within 9.0% and the flooding context moves the most | `make long` |
| Spread of bytes among six equal-weight best-effort flow contexts beside both eyes, over 1,000,000 cycles (`iso_flow_long`; `iso_flow_bucket_long` with one context throttled by its bucket) | within 10% | 9.0% (192,896 to 212,064 bytes) and 6.6% (196,800 to 210,624 bytes) | `make long` |
| Spread of bytes among six best-effort contexts beside both eyes with one faulting (`dr5_fairness`), and among equal-weight AXI ports (`axi_fairness`) | within 10% | 3.4% (2,510,976 to 2,599,040 bytes); reads 0.09%, writes 0.18% | `make long` |
| Spread of bytes among six equal-weight best-effort warp contexts (`sr6_warp_drr`, 134,000 cycles) | within 10% | 3.9% (450,048 to 468,480 bytes) | `make test` |
| Wait of an eye behind best-effort work at quota 0 or 1 and token rate 1/256 byte, first eye read after the doorbell (`isolation_suspend`, `dr1_quota0`, `dr1_stream_quota1`, `blocking_pyramid`, `blocking_flow`, `blocking_scatter`) | the blocking term of the specification plus fetch and start | warp 582 to 815 cycles (limit 2,924), stream strip 8,901 and 9,295 (18,964), pyramid strip 5,767 and 7,106 (27,524), flow row 4,958 and 5,997 (10,324), scatter row 704 and 934 (1,324) | `make test` |
| Bytes of a best-effort context on the warp unit while it is boosted for the pyramid unit (`boost_scope`) and while its flow leftovers drain (`boost_scope_drain`), above its bucket's rate | within the bucket bound of the specification | 256 bytes (limit 4,352) and 5,056 bytes (limit 8,192) | `make test` |
| Synthesis at the slow corner, aimed at 90% of the period, `asw_flow_top` and `asw_mv_top` | 575 MHz with 174 ps (10%) to spare by the estimate of the layout | `asw_flow_top` 150 ps (908,399 cells, 154,716 registers, 287,726 µm²), `asw_mv_top` 102 ps (725,084 cells, 109,706 registers, 270,415 µm²), both missed after two attempts; the best runs kept 176 ps and 109 ps | `make synth` |
| Synthesized netlists in the simulator from X: `identity_copy` on `asw_flow_top` and `stream_channels` on `asw_mv_top`, every control output known after reset | pass | both pass, on the netlists of an earlier merge of this release; not repeated on the final RTL | `make gate` |
| Line and branch coverage of the RTL from the Verilator runs of the CI tests, exclusions in `dv/coverage/exclusions.txt` | at least 90% | 99.3% of lines (5,958 of 5,999) and 98.4% of branches (1,882 of 1,912), with 47 lines and 14 branches excluded | `make coverage` |
| Cover points of the test plan (cover properties in `dv/coverage`) | every point hit | 60 of 63 points hit; the three missed are known issues | `make coverage` |
| Bounded proofs of the AXI tracker's order, the quotas, caps and global limits, and the warp unit's start bound with and without stops | every proof passes | all four pass (depths 14, 9, 48 and 48) | `make formal` |
| Mutants, one-line faults applied to copies of the RTL (`dv/mutants/mutants.tsv`) | every mutant killed or shown equivalent | 33 mutants: 30 killed, 2 loop-bound mutants waived as equivalent, 1 proved equivalent (`make mutant-proofs`) | `make mutants` |

### Layout

The block is far past the 40,000 cells of a whole-block layout, so `make pnr` lays out units as blocks of their own, from one `syn/config.mk` and one `syn/asw.sdc`. It runs the four units under 40,000 cells: the stream output, the strip writer, the vector scatter and the pyramid builder. The seven larger units (command processor, AXI engine, scheduler, tile cache, warp pipeline, gradient unit and flow solver, 55,000 to 310,000 cells each) have no reduced-size parameter yet and were not laid out. No block closes. The table gives `make pnr` on the RTL of this release, run with three cores a block beside other work. Blocks that stopped in detailed routing have no final timing.

| Block | Cells | Setup / hold at WC (ps) | Setup / hold at BC (ps) | Router DRC | Unrouted nets | Equivalence | Minutes |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `asw_out_strip` | 22,239 and 5 macros, 3,673 µm² | -111.0 / 36.5 | 91.3 / 7.8 | 0 | 0 | equal | 6 |
| `asw_out_stream` | not reported | not reached | not reached | 17,096 | not reported | not run | 21 |
| `asw_scat` | not reported | not reached | not reached | 12,682 | not reported | not run | 11 |
| `asw_pyr` | not reported | not reached | not reached | 1,015 | not reported | not run | 10 |

An earlier run of the same flow on the units as they stood before this release's strip writer, scatter and pyramid changes gave -19.7 ps at WC for the strip writer, and 14,426, 7,964 and 627 router violations for the other three.

## Known issues

This release is not release 1.0. The layout does not close, synthesis keeps less than the 10% margin, and two best-effort cases below can stop another best-effort context's flow work without bound.

- `flow_leave_quota0`: a best-effort context whose write quota is committed to 0 in mid-row leaves its unacknowledged flow writes at the head of the flow unit's shared write queue, and the next context's flow writes wait behind them until the quota comes back. The leaving context's writes would need a queue of their own, presented only while the context is eligible.
- `flow_leave_bucket0`: a best-effort context whose bucket is empty in mid-row holds the flow unit until a deadline candidate boosts it, so another best-effort context's flow job waits without bound. More generally, a quantum is counted in bytes, so a best-effort context throttled by its bucket holds a flow turn or a warp strip for longer in cycles (`strip_writer_share` shows a full-rate best-effort warp context finishing no strip until the throttled one's bucket is raised). Found by these cases and by reasoning.
- `iso_chain_long` misses the isolation target's 10% spread. The four best-effort contexts that run the mixed chain stay within 9.0% of each other, but the context that floods the warp unit with wide strips moves 40.6% more than the least. The mixed chains spread their work over four units and wait on their own fences, and each unit's round robin charges a context its whole traffic, so the flood takes the warp unit's share that the others leave. Not analysed further.
- The strip writer keeps a buffer free for a second best-effort context, but its pixel port is in order, so the beats behind a throttled context's fifth segment still wait, and three or more best-effort contexts share the one buffer kept back. Found by reasoning.
- `make synth` keeps 150 ps (`asw_flow_top`) and 102 ps (`asw_mv_top`) of the period against 174 ps. The latest paths are the scheduler's deficit charge from `delta_r`, the warp homography's coefficient sums and, in `asw_mv_top`, the stream's output queue to `o_tdata`. The estimate moves by tens of picoseconds between runs of the same text.
- `make pnr` closes no block. The router leaves shorts and spacing faults at the pin edges of dense register-file macro arrays (scatter, stream output, pyramid), and `o_pixel_ready` of the strip writer and of the stream output follows the pixel input through logic, so the strip writer misses setup by 111 ps at WC as a block (19.7 ps before it was split into three modules and given its best-effort limit). A skid buffer on the pixel input would take ready from a register. The seven units over 40,000 cells need a reduced-size parameter before they can be laid out.
- `o_grant_ready` follows `i_grant_channel` in the same cycle, as the specification's grant handshake requires, so `syn/asw.sdc` gives that port pair a fifth of the period on each side, with the reason.
- Test-plan cover points not hit (`cover_flow_save_level_3`, `cover_flow_restore_level_3`, `cover_sched_time_wrap`): no case preempts a flow job inside level 3, and no test runs the time base itself across 2^64.
- Only the gradient unit's testbench uses the shared unit memory model (`dv/unit/common/asw_unit_mem.sv`). The scatter, pyramid and flow testbenches still carry their own, because their memory parts changed in this release at the same time.
- A committed register change loads only at a segment start of its context, so a context that cannot move data (an empty bucket in mid-segment, a blocked descriptor fetch) may never load the commit that would free it. Only an abort recovers it.
- The flow unit completes rows in release order across contexts, so a deadline row's completion can wait behind a boosted best-effort context's writes, and a write error can be reported on a later row of the same context (the job still ends with an error). The J tag stage relies on `invalidate` at every change of a context's J surface, as the specification states.
- The pyramid builder reads ahead only within a level, so the first strip of each level and a strip after another context's strip pay the read latency. Scatter job tags wrap after four jobs, so a job waits for the clear of a stopped job four starts back (at most 2,312 cycles), and the whole ring is cleared in about 2,350 cycles after a block reset.
- In cases with deadline work, the memory model checks best-effort contexts against the global limits rather than their own quotas, because it cannot see the boost. The AXI engine's unit test and `make formal` check the quotas exactly.
- The specification does not say what the scatter stores for a scaled component of +2048, or whether the hole fill breaks a depth tie by motion. The unit and the model take the left neighbour, and the cases avoid +2048.
- The flow as specified does not track a 64-pixel object that moves 32 pixels (the float64 model fails the same way), so `flow_leading_edge` checks the leading edge at 16 pixels and compares the rest word for word. One 512x512 texture alone scores 0.40 pixel against ground truth; the mean meets the target.
- The command processor decodes in ring order, so a fence wait on a later descriptor of the same context hangs that context. The specification states how software recovers it with `ABORT` and `RESET`, and `fence_hang_abort` and `fence_hang_reset` run that recovery beside the eyes.
- The AXI engine keeps one holding register a read port for completions of dropped reads, so a second dropped read on a busy port waits for a gap. The tile cache stalls a whole tag pass when one tile class has no free line.
- Homographies that shrink the image by more than about 2.6 drop the warp to one or two pixels a clock.
- Verilator does not count an `if` arm that ends in `return` inside a function, and gives no branch points to case items, so some function arms show as missed and case items count as lines only.
- `make elab` warns that reads of the gradient unit's three-entry slot arrays and of the RAM wrappers' non-power-of-two arrays could pass their ends. The indices are bounded by design and asserted in simulation.
- `rtl/axi/asw_axi_engine.sv` (710 lines), `rtl/core/asw_core.sv` (689), `rtl/out/asw_out_strip_issue.sv` (675, about 400 of logic) and `rtl/sched/asw_sched_unit.sv` (664) are above the 600-line guide with their declarations, port maps and assertions.
