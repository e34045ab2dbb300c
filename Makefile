# Anandpur-ASW build and test targets
TOPS := asw_flow_top asw_mv_top

include tools/tools.mk

.PHONY: all ci coverage lint lint-verilator lint-slang lint-sdc test model-test flow-accuracy flow-accuracy-full parallax-accuracy elab formal mutants mutant-proofs throughput long synth gate pnr clean

all: lint test elab

ci: lint test elab formal mutants flow-accuracy parallax-accuracy coverage

lint: lint-verilator lint-slang lint-sdc

lint-verilator:
	@set -e; for top in $(TOPS); do \
	  echo "verilator lint $$top"; \
	  verilator --lint-only -Wall rtl/lint/waivers.vlt \
	    -f rtl/$$(echo $$top | sed 's/_top$$//').f --top-module $$top; \
	done

# The clock and the port shares of the layout's constraints
lint-sdc:
	tclsh syn/check_sdc.tcl

lint-slang:
	@set -e; for top in $(TOPS); do \
	  echo "slang $$top"; \
	  slang -q --top $$top -f rtl/$$(echo $$top | sed 's/_top$$//').f; \
	done

model-test:
	python3 -m pytest -q dv/model

test: model-test sim-test verilator-test

# Seed of the random textures, translations and envelope points of the accuracy targets
# (CI runs seed 1)
ACCURACY_SEED ?= 1

# Flow error targets on 256x256 and 512x512 frames
flow-accuracy:
	python3 dv/model/flow_accuracy.py --seed $(ACCURACY_SEED)

# The same targets on full-eye frames (outside CI)
flow-accuracy-full:
	python3 dv/model/flow_accuracy.py --size 2160 --textures 4 --seed $(ACCURACY_SEED)

# Parallax error target over the depth, translation and focal-length envelope, 512x512 frames
parallax-accuracy:
	python3 dv/model/parallax_accuracy.py --seed $(ACCURACY_SEED)

elab: elab-run

# Proofs in dv/formal, two at a time. A failed, undecided or timed-out proof fails the target.
FORMAL_PROOFS := $(basename $(notdir $(wildcard dv/formal/*.sby)))

formal:
	@$(MAKE) --no-print-directory -j2 $(addprefix formal-,$(FORMAL_PROOFS))

# A proof listed in the known issues passes the target only with a counterexample (sby exit 2)
# in which every failed assertion is the listed one. Any other outcome of it still counts.
formal-%:
	@mkdir -p build/formal
	@cd dv/formal && sby -f -d ../../build/formal/$* $*.sby > ../../build/formal/$*.log 2>&1; \
	  status=$$?; log=../../build/formal/$*.log; tail -n 1 $$log; \
	  listed=$$(awk -F ' [|] ' '$$1 == "formal-$*" {print $$2}' ../tests/known_issues.txt); \
	  failed=$$(grep -c 'summary: *failed assertion' $$log); \
	  others=$$(grep 'summary: *failed assertion' $$log | grep -cvF -- "$$listed"); \
	  if [ -n "$$listed" ] && [ $$status -eq 2 ] && [ $$failed -gt 0 ] && [ $$others -eq 0 ]; then \
	    echo "KNOWN formal-$*: counterexample of $$listed, listed as a known issue"; \
	  elif [ $$status -ne 0 ]; then \
	    echo "FAIL formal-$* (sby exit $$status)"; exit 1; \
	  else \
	    echo "PASS formal-$*$${listed:+ (listed as a known issue but passed)}"; \
	  fi

# Line and branch coverage of the RTL from the last make test
coverage: coverage-run

mutants: mutants-run

# Equivalence proofs of the surviving mutants listed in dv/mutants/proved.tsv (outside CI)
mutant-proofs:
	@set -e; grep -v '^#' dv/mutants/proved.tsv | while IFS='	' read -r id module; do \
	  echo "prove $$id $$module"; python3 dv/mutants/prove_equivalent.py $$id $$module; \
	done

throughput: throughput-run

long: long-run

synth: synth-run

# The synthesized netlists of make synth in the simulator (outside CI)
gate: gate-run

# Layout and equivalence of each block (outside CI)
pnr: pnr-run

clean:
	rm -rf build
