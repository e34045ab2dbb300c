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

The specification is `doc/interface.rst`. The design review findings and their tests are in `doc/design_review.rst`, and the test plan in `dv/tests/README.rst`. Everything that names the simulator, synthesis, layout and equivalence tools lives in `tools/` (see `tools/README.rst`).

## Test command

```
make ci
```

This runs `make lint` (Verilator `-Wall` and slang on both tops), `make test` (Python model tests, then every unit and top-level test in both simulators), `make elab` (structural check for latches, loops, undriven and multiply driven nets) and `make mutants`. `.ci/run` installs NumPy, SciPy and pytest and then runs it.
