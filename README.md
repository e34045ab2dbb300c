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

Built and tested in this release:

- APB4 register block with per-context shadow registers, commit and load at segment start, W1C events and one level interrupt.
- Command processor: eight descriptor rings with doorbells, fetch on read stream 0 limited to eligible contexts, descriptor checks that fault only their context, one job slot per context and unit, fence wait, in-order fence signals with write-back, abort, fault, drain and context reset.
- AXI engine: eight read and five write request ports with `{context, stream}` IDs, four base/limit windows per context checked on every burst before issue, read and write quotas, global and best-effort caps, token buckets, deadline-first arbitration and per-context byte deficit round robin, eligibility export, drain on stop, error responses, protocol errors and byte counters.
- Scheduler: earliest deadline first with the tie rules and 64-bit wrap, deficit round robin among best-effort work, suspension of best-effort warp strips at row segments, priority inheritance with bucket bypass, per-strip deadline check with a miss counter.
- Tile cache: 64 KiB of 8x8 tiles in 16 skewed banks, four bilinear quads a clock inside a 16x16 window, hit under miss with 32 fills in flight.
- Warp pipeline: exact homography by incremental sums, table-seeded Newton-Raphson reciprocal, decoupled vector-field cache with bilinear lookup and clamping, edge clamp, bilinear filter for RGBA8 and RGB10A2, four pixels a clock.
- Strip writer: 256-byte bursts with strobes at the right edge, per-context order without head-of-line blocking, strip completion after the last write response.
- Flow solver (ASW_FLOW): block-row segments over up to four levels, upsampled start fields read back after their last write response, three sweeps a row with the solver's result back before the next fetch of the block, a 34-stage solver with split multiplies, the shared Newton-Raphson reciprocal and a pipelined square root, save and restore of the unit's position on every context switch.
- Pyramid builder (ASW_FLOW): strips of 8 output rows read tile column by tile column with the two overlap rows above and below, luma from RGBA8 and RGB10A2, the 5-tap binomial filter in both directions and 2:1 decimation, 8x8 luma tiles with strobes at the level edges, release after the last write beat and completion after the last write response.
- Vector scatter: phase scaling, forward splat into a 34-row on-chip ring with read-modify-write forwarding at one splat a clock, depth and motion collision rule, hole fill from the background neighbour, segment completion after the last write response. Both variants carry it.

Specified but not built yet: the ASW_MV stream path, whose outputs `asw_mv_top` drives idle (`o_tvalid`, `o_grant_ready` and `o_hdr_valid` low).
- Strip writer: 256-byte bursts with strobes at the right edge, per-context order without head-of-line blocking, strip completion after the last write response, at most six of its eight segment buffers held by one context and five by best-effort contexts.
- Stream output (ASW_MV): per-channel grant counters, an in-place reorder buffer of 16 rows of 2160 pixels with the t·S mod (N - 1) addressing, strip headers, RGB10A2 to RGBA8 conversion, closing of stopped strips and the TREADY watchdog. See `doc/design/stream.rst`.

Specified but not built yet: the vector scatter, gradient unit, flow solver and pyramid builder (their job types fault with `DESC_TYPE`).

The specification is `doc/interface.rst`, and software sees the block through the register header `include/asw_regs.h`. The design review findings and their tests are in `doc/design_review.rst`, and the test plan in `dv/tests/README.rst`. Everything that names the simulator, synthesis, layout and equivalence tools lives in `tools/` (see `tools/README.rst`).

## Test command

```
make ci
```

This runs `make lint` (Verilator `-Wall` and slang on both tops), `make test` (Python model tests, then every unit and top-level test in both simulators), `make elab` (structural check for latches, loops, undriven and multiply driven nets), `make formal` (bounded proofs of the AXI tracker's ordering, the AXI limits and the warp scheduler's start bound, listed in `dv/formal/README.rst`) and `make mutants`. `.ci/run` installs NumPy, SciPy and pytest and then runs it. Two runs took 9 minutes 36 seconds and 10 minutes 7 seconds on an 8-core machine, most of it in the Verilator builds, before `make formal` joined. That target alone took about 95 seconds.
This runs `make lint` (Verilator `-Wall` and slang on both tops), `make test` (Python model tests, then every unit and top-level test in both simulators), `make elab` (structural check for latches, loops, undriven and multiply driven nets), `make mutants`, the flow accuracy check and `make coverage` (line and branch coverage of the RTL from the Verilator runs of `make test`). `.ci/run` installs NumPy, SciPy and pytest and then runs it. Two runs took 9 minutes 36 seconds and 10 minutes 7 seconds on an 8-core machine, most of it in the Verilator builds. Those runs predate the coverage builds. Coverage makes the C++ of each Verilator build 8 to 22% larger (18% for the ASW_FLOW top-level testbench), and `make coverage` itself takes a few seconds. The whole `make ci` has not been timed with coverage, and `make verilator-test COVERAGE=0` still gives the plain builds.

## Measured results

Each figure names the make target that measured it. Targets are the requirements' figures.

| Figure | Target | Measured | Target run |
| --- | --- | --- | --- |
| Warp output over a full 2160x2160 eye, vectors to 32 pixels, 5 degrees, 200-cycle latency, 20% backpressure | at least 3.4 pixels a clock | 3.757 pixels a clock (1,241,986 cycles) | `make throughput` |
| Eye strip deadlines missed with a best-effort overlay at token rate 1/256 byte and quota 1 (`dr1_blocking`) | none | none | `make test` |
| Spread of bytes among six equal-weight best-effort warp contexts, 32-row strips (`sr6_warp_drr`, 134,000 cycles) | within 10% | 5.6% (444,928 to 471,296 bytes) | `make test` |
| Spread of bytes among equal-weight best-effort contexts over 1,000,000 cycles, eyes running, one context faulting (`dr5_fairness`) | within 10% | 3.3% (2,557,312 to 2,643,328 bytes among the five that do not fault) | `make long` |
| Eye deadlines missed with both eyes running the whole chain beside six best-effort chains, one flooding and one faulting (`iso_chain`) | none | none | `make test` |
| The same over 1,000,000 cycles (`iso_chain_long`) | none | none over nine eye frames (seven before Verilator stops at the byte check) | `make long` |
| Spread of bytes among the five equal-weight best-effort chain contexts that do not fault, over 1,000,000 cycles (`iso_chain_long`) | within 10% | 34.3% (2,153,088 to 3,275,872 bytes), missed; 10.1% among the four with the same chain | `make long` |
| Vector scatter unit over a full eye (270x270 blocks), 200-cycle latency (`scat_full_eye`) | at most 200,000 cycles | 157,643 cycles | `make test` |
| Vector scatter job over a full eye from doorbell to fence, 200-cycle latency (`scatter_full_eye`) | at most 200,000 cycles | 164,434 cycles | `make throughput` |
| Synthesis of `asw_flow_top` at the slow corner, aimed at 90% of the clock period to leave room for placement and the clock tree | 575 MHz with 174 ps (10% of the period) to spare by the synthesis estimate of the layout | 575 MHz met with 81 ps to spare (878,271 cells, 154,745 registers, 242,528 µm²), so the margin is missed (second attempt, see known issues) | `make synth` |
| Flow job over a full eye, 1080x1080 at level 0, four levels, three iterations, 100 to 200-cycle latency (`flow_full_eye`, doorbell to fence) | at least 0.125 block iterations a clock | 0.134 (290,715 block iterations in 2,172,664 cycles) | `make throughput` |
| Flow block iterations a clock at level 0, rows of 128 blocks, fixed 200-cycle latency (`flow_perf`, unit testbench of the flow path) | at least 0.125 | 0.137 (1,536 in 11,181 to 11,184 cycles) | `make test` |
| Pyramid first pass, 512x256 RGBA8, fixed 200-cycle latency, from the first start to the last level-0 completion (`pyr_perf`, unit testbench of the pyramid builder) | at least 4 pixels a clock | 4.46 (131,072 pixels in 29,417 cycles) | `make test` |
| Line and branch coverage of the RTL from the Verilator runs of the 112 CI tests before the stream path landed (all units but the stream path, 47 lines and 14 branches excluded; not yet measured with the stream path) | at least 90% of lines and of branches | 99.2% of lines (5,510 of 5,557), 98.6% of branches (1,738 of 1,762) | `make coverage` |
| Mutants of the units built so far | every mutant killed or shown equivalent | 18 mutants: 15 killed, 2 loop-bound mutants waived as equivalent, 1 proved equivalent (`make mutant-proofs`) | `make mutants` |
| Synthesis of `asw_mv_top` at the slow corner, with the stream path | 575 MHz | met with 21 ps to spare by the synthesis estimate of the layout: 664,177 cells, 103,211 registers, 188,737 µm². The latest path is in the scheduler's deadline check | `make synth SYNTH_TOP=asw_mv_top` |
| Stream output at 2160 wide with 20% random backpressure on TREADY and on the pixel port (`out_stream` unit test) | at least 3.4 pixels a clock | 3.18 pixels a clock, missed (the stream carries at most 3.2 under this backpressure) | `make test` |
| Warp output to the stream over a full 2160x2160 eye, vectors to 32 pixels, 5 degrees, 200-cycle latency, 20% backpressure on AXI and on TREADY (`stream_full_eye_throughput`) | at least 3.4 pixels a clock | 3.174 pixels a clock (1,469,912 cycles), missed for the same reason | `make throughput` |
| Delay from an eye doorbell to its first tile read behind a full-width best-effort warp strip at a write quota of 1 (`isolation_suspend`, three frames) | the warp row of the blocking term plus fetch and start, 27,524 cycles | 1,811 to 2,322 cycles | `make test` |
| The same behind a 2160-wide best-effort stream strip at quota 1 (`dr1_stream_quota1`, two frames) | the stream row of the blocking term plus fetch and start, 165,164 cycles | 67,126 and 102,260 cycles | `make test` |
| Mutants of the units built so far | every mutant killed or shown equivalent | 18 mutants: 15 killed, 2 loop-bound mutants waived as equivalent, 1 proved equivalent (`make mutant-proofs`). The three stream mutants added since (M22 to M24) were run alone and killed by `out_stream`, and the whole table has not been run again | `make mutants` |

Flow accuracy (mean endpoint error against the float64 model and against ground truth) is not measured, because the flow path is not built. Line and branch coverage and layout (`make pnr`) are not run yet: they join once every unit runs at the top level. The formal proofs are bounded, at the depths that `dv/formal/README.rst` gives, and cover the AXI tracker and limits and the warp unit of the scheduler only.
Flow accuracy (mean endpoint error against the float64 model and against ground truth) is not measured, because the flow path is not built. Formal proofs and layout (`make pnr`) are not run yet. The coverage figures per unit, the exclusions and what the figures leave out are in the test plan (`dv/tests/README.rst`).

## Known issues

- The isolation target's 10% spread is missed when every best-effort context runs the whole chain (`iso_chain_long`, 34.3%). The chains wait on their own fences and on the shared flow unit, so they do not keep requests waiting as the fairness rule of the specification assumes. The ASW_MV form of the case (`iso_stream`) waits for the stream path.
- The ASW_MV stream path is specified but not built. The stream outputs of `asw_mv_top` stay idle.
- The boost that a best-effort context keeps after its release counts all of its transactions in the AXI engine, whichever unit requested them. A context that ran on one unit and keeps traffic going on another therefore stays boosted whenever deadline work waits for the first unit, and bypasses its bucket meanwhile. Found by reasoning, not by a test.
- A deadline scatter job that displaces a best-effort one is checked against the context's tokens only in the unit tests (`scat_displace_starved` for the scatter's pending report, `sched_drain_scatter` for the scheduler's boost). No top-level case runs that displacement at a low token rate.
- The specification does not say what the destination word of the vector scatter holds for a scaled vector of +2048 (phase -256 with a component of -2048), or whether the hole fill with depth breaks a depth tie by motion. The unit and the model both take the left neighbour on a depth tie, and the cases avoid the +2048 vector. The design note of the scatter lists these and its other open points.
- `make synth` keeps 81 ps of the 1,740 ps period by its estimate of the layout, short of the 174 ps that we want as a margin for placement and routing. This is the better of two attempts, and the work stopped there. The estimate's latest paths in that run are listed below, with the slack against 90% of the period (add 174 ps for the slack against the full period). The four register paths are the AXI engine's 33-bit credit sum, which was built as a ripple chain of full adders and needs to be split over two stages. The estimate lists only four paths of each kind.

  | Start | End | Slack against 90% |
  | --- | --- | --- |
  | `u_axi.u_limits.quad_sum_r` | `u_axi.u_limits.credit_r[5][28]` | −93.5 ps |
  | `u_axi.u_limits.quad_sum_r` | `u_axi.u_limits.credit_r[1][28]` | −85.0 ps |
  | `u_axi.u_limits.quad_sum_r` | `u_axi.u_limits.credit_r[0][28]` | −85.0 ps |
  | `u_axi.u_limits.quad_sum_r` | `u_axi.u_limits.credit_r[7][28]` | −84.9 ps |
  | `i_psel` | `o_pslverr` | −1.3 ps |

- The latest path moves between builds, because every change of the text draws the adders anew. In the first attempt (68 ps to spare) it was the scheduler's deadline step, from `u_cmd.u_slots.info_r` through the 32-bit add of `strip_interval` to `step_carry_r` (−105.8 ps against 90%), and a build before the RTL changes of this release kept 161 ps, with the scheduler's `delta_r` subtract as its latest path (−13.2 ps). Those changes removed the tile cache's tag commit fan-out, the three-term sum in the warp projection, and the long compares in the gradient unit's J tags and block clamps, but the figure is set by whichever 32-bit add a build draws as a ripple chain. A `make synth` run on a copy whose two scheduler adds were cut to 16 bits (not a product build) showed the warp filter's row weight to product path (`row_weight_f2_r` to `product_f3_r`, −45.3 ps) and the pyramid's luma conversion (`u_pyr.u_ctrl.strip_r` to `u_pyr.u_read.push_data_r`, −13.6 ps) behind them. Some 16x16 partial products end about 30 ps after 90% of the period, and the estimate does not say which. The flow solver's 45 to 50-bit adds are not among the latest paths of either attempt.
- `o_pslverr` follows `i_psel` through one gate, so it uses the budget of both port delays (40% of the period each). The APB protocol lets it be driven from a register, which would remove the path.
- No layout has been run, so the margin after placement and routing is unknown. The slacks in `build/synth/results.txt` and `worst_paths.txt` (−223.7 ps in the second attempt) time an ideal clock with wires by fan-out and no buffering, and are dominated by the reset and APB address fan-out. They are not the figure that the target refers to.
- The strip writer shares its eight segment buffers among contexts. A context whose writes are not eligible can fill all of them while the warp keeps producing its pixels, and then holds up other contexts' pixels at the pixel port. Found by reasoning, not by a test.
- The pyramid builder pays the read latency once a strip, and above level 0 the write latency as well. Its first-pass figure comes from a 512-pixel-wide unit test, and no full-eye pyramid has been run.
- The vector scatter, gradient unit, flow solver and pyramid builder are specified but not built. Their job types fault with `DESC_TYPE`.
- `make synth` meets 575 MHz only by the synthesis estimate, with 1 ps to spare, and no layout has been run, so the margin after placement and routing is unknown. The tile cache's tag commit signal drives about 13,000 loads and is the first place to look.
- The strip writer's eight segment buffers are shared with two limits: every context holds at most six, and best-effort contexts together at most five. Two best-effort contexts can still fill the five between them, so one throttled best-effort context can hold up another best-effort context's pixels. Found by reasoning, not by a test.
- A best-effort context with a quota of 0 that holds a unit blocks deadline work without bound, because its segment never reaches its preemption point. The specification requires a quota of at least 1. `dr1_quota0` shows it: the eyes' second and third frames wait until the holder is aborted (a known issue).
- The blocking cases of the scatter, pyramid and flow units (`blocking_scatter`, `blocking_pyramid`, `blocking_flow`) fail because this design does not carry those units.
- The blocking-term figures in the scheduling specification are estimates from queue depths, not measurements. The blocking case uses the full-width figure on a 128-pixel overlay, so it would pass a blocking well above what that overlay needs.
- The command processor decodes in ring order, so a descriptor waiting for an occupied job slot holds back its whole ring. A fence wait on a later descriptor of the same context can therefore deadlock that context (the specification states this).
- The AXI engine keeps one holding register a read port for completions of dropped reads. A second dropped read on a port that receives a beat every cycle delays read issue until a gap comes.
- The tile cache stalls a whole tag pass when any one of its tile classes has no free line, and no test covers the limit on how long a fill beat may wait.
- Homographies that shrink the image by more than about 2.6 drop the warp to one or two pixels a clock, and each strip start costs 39 cycles before its first beat.
- The SR-4 case (commit through another unit's segment start) is tested only through a resumed warp strip, because no second unit is built.
- There are no stream cases yet.
- The warp scheduler can offer a start later than 24 cycles after a release while a deadline candidate waits. When the deadline candidates that lead the comparison tree are stopped one after another, the tree keeps showing each stopped context for a few cycles, and the proof `formal-sched_warp_stop` (a known issue) found a start 26 cycles after the release. Without stops the bound holds to the proof's depth of 48 cycles.
- The flow solver has not been through `make synth`. Each stage holds at most one 16x16 partial product or one add, but the widest adds are 45 to 50 bits (det, the discriminant, Nx and Ny, the signed A·R and its rounding) and N is shifted by up to 40 bits in one stage.
- The flow unit drains the gradient unit and solver at the end of every block row before it takes the next start, so the short rows of the top levels run at the latency of three sweeps rather than at the gradient unit's rate.
- The stream cases compare every header, line and sideband bit with the model at the top level, and the stream path also has its own unit testbench (`out_stream`). The full-eye stream throughput case runs outside CI (`make throughput`).
- The warp target of 3.4 pixels a clock cannot hold on the stream with 20% random backpressure on TREADY, because the stream carries four pixels a beat and so at most 3.2 pixels a clock when TREADY is low on 20% of the cycles. The full-eye stream case measures 3.174 pixels a clock and the unit testbench 3.18. The miss is closed as a limit of the stream width under that backpressure, because no design change can carry more than 3.2.
- The stream reorder buffer is one one-read-one-write RAM of 8,704 x 128 bits, which the RAM wrapper builds from 136 register-file macros. Two one-port banks would be smaller but have not been tried.
- A stream strip's `SEG_STOPPED` completion can reach the scheduler before the `SEG_DONE` completion of an earlier strip of the same stopped context. The scheduler counts completions and does not check stopped contexts, so nothing depends on their order, but the general rule of in-order completions has this exception.
