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

The specification is `doc/interface.rst`, and software sees the block through the register header `include/asw_regs.h`. The design review findings and their tests are in `doc/design_review.rst`, and the test plan in `dv/tests/README.rst`. Everything that names the simulator, synthesis, layout and equivalence tools lives in `tools/` (see `tools/README.rst`).

## Test command

```
make ci
```

This runs `make lint` (Verilator `-Wall` and slang on both tops), `make test` (Python model tests, then every unit and top-level test in both simulators), `make elab` (structural check for latches, loops, undriven and multiply driven nets), `make mutants`, the flow accuracy check and `make coverage` (line and branch coverage of the RTL from the Verilator runs of `make test`). `.ci/run` installs NumPy, SciPy and pytest and then runs it. Two runs took 9 minutes 36 seconds and 10 minutes 7 seconds on an 8-core machine, most of it in the Verilator builds. Those runs predate the coverage builds. Coverage makes the C++ of each Verilator build 8 to 22% larger (18% for the ASW_FLOW top-level testbench), and `make coverage` itself takes a few seconds. The whole `make ci` has not been timed with coverage, and `make verilator-test COVERAGE=0` still gives the plain builds.

## Measured results

Each figure names the make target that measured it. Targets are the requirements' figures.

| Figure | Target | Measured | Target run |
| --- | --- | --- | --- |
| Warp output over a full 2160x2160 eye, vectors to 32 pixels, 5 degrees, 200-cycle latency, 20% backpressure | at least 3.4 pixels a clock | 3.757 pixels a clock (1,241,986 cycles) | `make throughput` |
| Eye strip deadlines missed with a best-effort overlay at token rate 1/256 byte and quota 1 (`dr1_blocking`) | none | none | `make test` |
| Spread of bytes among six equal-weight best-effort warp contexts, 32-row strips (`sr6_warp_drr`, 134,000 cycles) | within 10% | 5.6% (444,928 to 471,296 bytes) | `make test` |
| Spread of bytes among equal-weight best-effort contexts over 1,000,000 cycles, eyes running, one context faulting (`dr5_fairness`) | within 10% | 3.3% (2,557,312 to 2,643,328 bytes among the five that do not fault) | `make long` |
| Vector scatter unit over a full eye (270x270 blocks), 200-cycle latency (`scat_full_eye`) | at most 200,000 cycles | 157,643 cycles | `make test` |
| Vector scatter job over a full eye from doorbell to fence, 200-cycle latency (`scatter_full_eye`) | at most 200,000 cycles | 164,434 cycles | `make throughput` |
| Synthesis of `asw_flow_top` at the slow corner | 575 MHz | met with 1 ps to spare by the synthesis estimate of the layout: 655,607 cells, 101,948 registers, 187,346 µm² (second attempt; the first missed by 35 ps on a tile cache path, which was pipelined) | `make synth` |
| Flow job over a full eye, 1080x1080 at level 0, four levels, three iterations, 100 to 200-cycle latency (`flow_full_eye`, doorbell to fence) | at least 0.125 block iterations a clock | 0.134 (290,715 block iterations in 2,172,664 cycles) | `make throughput` |
| Flow block iterations a clock at level 0, rows of 128 blocks, fixed 200-cycle latency (`flow_perf`, unit testbench of the flow path) | at least 0.125 | 0.137 (1,536 in 11,181 to 11,184 cycles) | `make test` |
| Pyramid first pass, 512x256 RGBA8, fixed 200-cycle latency, from the first start to the last level-0 completion (`pyr_perf`, unit testbench of the pyramid builder) | at least 4 pixels a clock | 4.46 (131,072 pixels in 29,417 cycles) | `make test` |
| Line and branch coverage of the RTL from the Verilator runs of every CI test (all units but the stream path, 47 lines and 14 branches excluded) | at least 90% of lines and of branches | 99.2% of lines (5,510 of 5,557), 98.6% of branches (1,738 of 1,762) | `make coverage` |
| Mutants of the units built so far | every mutant killed or shown equivalent | 18 mutants: 15 killed, 2 loop-bound mutants waived as equivalent, 1 proved equivalent (`make mutant-proofs`) | `make mutants` |

Flow accuracy (mean endpoint error against the float64 model and against ground truth) is not measured, because the flow path is not built. Formal proofs and layout (`make pnr`) are not run yet. The coverage figures per unit, the exclusions and what the figures leave out are in the test plan (`dv/tests/README.rst`).

## Known issues

- The ASW_MV stream path is specified but not built. The stream outputs of `asw_mv_top` stay idle.
- When a deadline scatter job displaces a best-effort one, the best-effort context's pending reads and queued writes stay ahead of the deadline job's on the scatter's ports without a boost, so at a low token rate the deadline job waits for that context's tokens. It was found by reasoning, and the unit test `scat_displace_starved` shows it and fails.
- The specification does not say what the destination word of the vector scatter holds for a scaled vector of +2048 (phase -256 with a component of -2048), or whether the hole fill with depth breaks a depth tie by motion. The unit and the model both take the left neighbour on a depth tie, and the cases avoid the +2048 vector. The design note of the scatter lists these and its other open points.
- The synthesis row above is for the design without the vector scatter. With it, `make synth` gave 685,042 cells and 109,619 registers, and its estimate of the layout misses 575 MHz by 10 ps on a warp filter path (row weight to product in `asw_warp_filter`). No scatter path is among the failing or nearest paths of that estimate.
- `make synth` meets 575 MHz only by the synthesis estimate, with 1 ps to spare, and no layout has been run, so the margin after placement and routing is unknown. The tile cache's tag commit signal drives about 13,000 loads and is the first place to look.
- The strip writer shares its eight segment buffers among contexts. A context whose writes are not eligible can fill all of them while the warp keeps producing its pixels, and then holds up other contexts' pixels at the pixel port. Found by reasoning, not by a test.
- The pyramid builder pays the read latency once a strip, and above level 0 the write latency as well. Its first-pass figure comes from a 512-pixel-wide unit test, and no full-eye pyramid has been run.
- The blocking-term figures in the scheduling specification are estimates from queue depths, not measurements. The blocking case uses the full-width figure on a 128-pixel overlay, so it would pass a blocking well above what that overlay needs.
- The command processor decodes in ring order, so a descriptor waiting for an occupied job slot holds back its whole ring. A fence wait on a later descriptor of the same context can therefore deadlock that context (the specification states this).
- The AXI engine keeps one holding register a read port for completions of dropped reads. A second dropped read on a port that receives a beat every cycle delays read issue until a gap comes.
- The tile cache stalls a whole tag pass when any one of its tile classes has no free line, and no test covers the limit on how long a fill beat may wait.
- Homographies that shrink the image by more than about 2.6 drop the warp to one or two pixels a clock, and each strip start costs 39 cycles before its first beat.
- The SR-4 case (commit through another unit's segment start) is tested only through a resumed warp strip, because no second unit is built.
- There are no stream cases yet.
- The flow solver has not been through `make synth`. Each stage holds at most one 16x16 partial product or one add, but the widest adds are 45 to 50 bits (det, the discriminant, Nx and Ny, the signed A·R and its rounding) and N is shifted by up to 40 bits in one stage.
- The flow unit drains the gradient unit and solver at the end of every block row before it takes the next start, so the short rows of the top levels run at the latency of three sweeps rather than at the gradient unit's rate.
