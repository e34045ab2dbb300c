# Commands of the simulator, synthesis, layout and equivalence tools. The top
# Makefile includes this file, and nothing outside tools/ names these tools.

SIMULATOR := poppy
RUN_TESTS := python3 tools/run_tests.py
TEST_JOBS ?= $(shell nproc)
COVERAGE ?= 1

# Self-checking tests, unit and top level, in the team's simulator
sim-test:
	$(RUN_TESTS) --sim $(SIMULATOR) --jobs $(TEST_JOBS) $(if $(TESTS),--only $(TESTS))

# The same testbenches built once each under Verilator, with line and
# branch coverage unless COVERAGE=0
verilator-test:
	$(RUN_TESTS) --sim verilator --jobs $(TEST_JOBS) $(if $(filter 1,$(COVERAGE)),--coverage build/coverage) $(if $(TESTS),--only $(TESTS))

# Merge the coverage files of the last verilator-test and check the target
coverage-run:
	python3 tools/coverage.py

# Full-eye warp throughput (outside CI)
throughput-run:
	$(RUN_TESTS) --sim verilator --list dv/tests/throughput.txt --jobs 1 --timeout 7200

# Long runs outside CI
long-run:
	$(RUN_TESTS) --sim verilator --list dv/tests/long.txt --jobs 2 --timeout 7200

# Structural check of both shipped builds: no latch, loop, undriven or
# multiply driven net
elab-run:
	@set -e; for top in $(TOPS); do \
	  echo "elab $$top"; \
	  gatesyn lint --top $$top --rules chip --no-latches \
	    -f rtl/$$(echo $$top | sed 's/_top$$//').f; \
	done

# Mutant runs use the simulator through the same test runner
mutants-run:
	python3 dv/mutants/run_mutants.py --runner "$(RUN_TESTS) --sim $(SIMULATOR) --jobs 1"

# Synthesis of each top at 575 MHz into build/synth/TOP. The summary takes the
# exit status and the FLOW-040 note of each run; a failed run or one without a
# note fails, and so does a top that keeps less than a tenth of the period of
# syn/asw.sdc, a period longer than that of 575 MHz, or a top that SYNTH_TOPS
# leaves out.
SYNTH_TOPS ?= $(TOPS)
CLOCK_MHZ := 575
SDC_PERIOD_PS := $(shell sed -n 's/^set period \([0-9]*\)$$/\1/p' syn/asw.sdc)
SYNTH_THREADS ?= 2

$(addprefix synth-,$(TOPS)): synth-%: synth-period
	@rm -rf build/synth/$* && mkdir -p build/synth/$*
	@echo "synth $*"
	@status=0; TMPDIR=/tmp SYNTH_THREADS=$(SYNTH_THREADS) gatesyn tools/synth.tcl $* build/synth/$* \
	  >build/synth/$*/synth.log 2>&1 || status=$$?; \
	  echo "exit $$status" >build/synth/$*/status.txt; \
	  if [ $$status -ne 0 ]; then tail -n 20 build/synth/$*/synth.log; exit 1; fi

synth-period:
	@period='$(SDC_PERIOD_PS)'; \
	if [ -z "$$period" ]; then echo "syn/asw.sdc: no line 'set period PS'"; exit 1; fi; \
	if [ $$((period * $(CLOCK_MHZ))) -gt 1000000 ]; then \
	  echo "syn/asw.sdc: a period of $$period ps is slower than $(CLOCK_MHZ) MHz"; exit 1; \
	fi

# The tops run under -k, so that a failed run does not keep the other top from
# running or from the summary.
synth-run: synth-period
	-@$(MAKE) --no-print-directory -k $(addprefix synth-,$(SYNTH_TOPS))
	@status=0; for top in $(TOPS); do \
	  case " $(SYNTH_TOPS) " in *" $$top "*) ;; *) echo "MISS $$top: SYNTH_TOPS leaves it out"; status=1;; esac; \
	done; \
	for top in $(SYNTH_TOPS); do \
	  run=$$(cat build/synth/$$top/status.txt 2>/dev/null); \
	  note=$$(grep -sh '\[FLOW-040\]' build/synth/$$top/synth.log | tail -n 1); \
	  spare=$$(echo "$$note" | grep -v missed | \
	    sed -n 's/.* the clock of $(SDC_PERIOD_PS) ps is met with \([0-9]*\) ps to spare.*/\1/p'); \
	  echo "$$top: $${note:-no FLOW-040 note}"; \
	  if [ "$$run" != "exit 0" ]; then \
	    echo "MISS $$top: the run failed ($${run:-no exit status}), see build/synth/$$top/synth.log"; status=1; \
	  fi; \
	  if [ -z "$$spare" ]; then \
	    echo "MISS $$top: no FLOW-040 note that meets the clock of $(SDC_PERIOD_PS) ps"; status=1; \
	  elif [ $$((spare * 10)) -lt $(SDC_PERIOD_PS) ]; then \
	    echo "MISS $$top: less than a tenth of the $(SDC_PERIOD_PS) ps period to spare"; status=1; \
	  fi; \
	done; exit $$status

# Gate-level runs outside CI: one top-level case on each netlist of make synth,
# started from X with the RAM macro and ASAP7 cell models
GATE_CASES := identity_copy stream_channels
GATE_TIMEOUT ?= 14400

gate-run:
	$(RUN_TESTS) --sim poppy --netlist build/synth --only $(GATE_CASES) --jobs 2 --timeout $(GATE_TIMEOUT)

.PHONY: sim-test verilator-test coverage-run throughput-run long-run elab-run mutants-run synth-period synth-run gate-run \
  $(addprefix synth-,$(TOPS))

# Layout of each block outside CI: gatesyn, laypnr under OpenROAD-flow-scripts
# and eqcheck, then the block table. Every unit is one block, laid out whole
# under the parameters of ASW_FLOW, and the scheduler and the command processor
# once more under those of ASW_MV (asw_sched_mv, asw_cmd_mv), largest first so
# that the longest runs start first. The register block joins the list if it
# moves out of the command processor into the core.
PNR_BLOCKS ?= asw_tc asw_warp asw_cmd asw_cmd_mv asw_grad asw_sched asw_sched_mv asw_axi_engine \
  asw_flow asw_pyr asw_dep asw_scat asw_out_strip asw_out_stream \
  $(if $(shell grep -ls '^ *asw_regs\b' rtl/core/*.sv),asw_regs)

# Blocks run side by side on PNR_CORES cores each (four, or all if fewer), as
# many as the cores and memory hold. PNR_BLOCK_GIB is above the largest peak
# that a block has taken (the tile cache's layout, 8.8 GiB).
PNR_CORES ?= $(shell cores=$$(nproc); echo $$((cores < 4 ? cores : 4)))
PNR_BLOCK_GIB ?= 9
PNR_JOBS ?= $(shell cores=$$(nproc); gib=$$(awk '/MemTotal/ {print int($$2 / 1048576)}' /proc/meminfo); \
  jobs=$$((cores / $(PNR_CORES))); memory_jobs=$$((gib / $(PNR_BLOCK_GIB))); \
  [ $$memory_jobs -lt $$jobs ] && jobs=$$memory_jobs; [ $$jobs -lt 1 ] && jobs=1; echo $$jobs)

# The table, then the check that every unit that asw_core and its paths
# instantiate is a block, and a unit that takes parameters of the build a
# block under those of ASW_MV too
PNR_TABLE = status=0; python3 tools/pnr_table.py --clock-mhz $(CLOCK_MHZ) --readme README.md $(PNR_BLOCKS) || status=1; \
  units=$$(sed -n -e 's/^ *\(asw_[a-z0-9_]*\) u_[a-z0-9_]* ($$/\1/p' -e 's/^ *\(asw_[a-z0-9_]*\) \#($$/\1 \1_mv/p' \
    rtl/core/asw_core*.sv | grep -v '^asw_core_'); \
  if [ -z "$$units" ]; then echo "rtl/core: no unit instance found"; status=1; fi; \
  for unit in $$units; do \
    case " $(PNR_BLOCKS) " in *" $$unit "*) ;; *) echo "$$unit: a unit of asw_core that PNR_BLOCKS leaves out"; status=1;; esac; \
  done; exit $$status

# The folders of the blocks go first, so that the table reads this run alone
pnr-run: synth-period
	@mkdir -p build/pnr
	@rm -rf $(addprefix build/pnr/,$(PNR_BLOCKS))
	@echo "pnr: $(words $(PNR_BLOCKS)) blocks, $(PNR_JOBS) at a time on $(PNR_CORES) cores each"
	-@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-block-,$(PNR_BLOCKS))
	@$(PNR_TABLE)

pnr-block-%:
	@echo "pnr $*"
	@NUM_CORES=$(PNR_CORES) tools/pnr_block.sh $*

# The block table again, from the reports of the last run
pnr-table:
	@$(PNR_TABLE)

.PHONY: pnr-run pnr-table
