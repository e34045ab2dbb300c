#!/usr/bin/env bash
# One block through gatesyn, laypnr under OpenROAD-flow-scripts, and eqcheck
set -euo pipefail

block=$1
# Steps to run: all (default), or any of synthesis, layout, equivalence
steps=${2:-all}
cores=${NUM_CORES:-4}
root=$(pwd -P)
# PNR_OUT moves the block folder, to lay out a block twice side by side
out=${PNR_OUT:-$root/build/pnr}/$block
platform=$FLOW_HOME/platforms/asap7
export TMPDIR=/tmp
if [ "$steps" = all ]; then
  steps="synthesis layout equivalence"
fi
wants() {
  [[ " $steps " == *" $1 "* ]]
}

# A block is a unit's module under the parameters of one build. The stream
# output exists only in ASW_MV. The scheduler and the command processor differ
# between the builds, so they are laid out once more with the parameters that
# asw_core gives them in ASW_MV (VARIANT_MV is 1, and UNITS_PRESENT holds the
# scatter, warp and depth units).
top=$block
file_list=rtl/asw_flow.f
params=()
case $block in
  asw_out_stream)
    file_list=rtl/asw_mv.f
    ;;
  asw_sched_mv)
    top=asw_sched
    file_list=rtl/asw_mv.f
    params=(-G VARIANT=1)
    ;;
  asw_cmd_mv)
    top=asw_cmd
    file_list=rtl/asw_mv.f
    params=(-G VARIANT=1 -G "UNITS_PRESENT=5'b11100" -G STREAM_PRESENT=1)
    ;;
esac

# A step makes the results of the later steps stale, so their records go too.
# Each step records a digest of the sources it reads (source.txt), and the
# table refuses a step of other sources than those of the checkout.
if wants synthesis; then
  rm -rf "$out"
fi
if wants layout; then
  rm -rf "$out/eq" "$out/equivalence.txt"
fi
mkdir -p "$out"
touch "$out/times.txt" "$out/source.txt"
stamp=$(python3 tools/pnr_table.py --source-stamp)
stale=0
for step in synthesis layout equivalence; do
  if wants $step; then
    stale=1
  fi
  if [ $stale = 1 ]; then
    sed -i "/^$step /d" "$out/times.txt" "$out/source.txt"
  fi
  if wants $step; then
    echo "$step $stamp" >>"$out/source.txt"
  fi
done

# Slow-corner cells first, macros last
libs=()
for group in AO INVBUF OA SEQ SIMPLE; do
  libs+=(--lib "$(ls "$platform"/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib* | head -n 1)")
done
cell_libs=("${libs[@]}")
macro_files=($(grep -v '^#' rtl/common/macros/macros.f))
boxes=()
for file in "${macro_files[@]}"; do
  macro=$(basename "$file" .sv)
  libs+=(--lib "$platform/lib/NLDM/$macro.lib")
  boxes+=(--blackbox "$macro")
done

# Runs one step, and records its wall time in seconds and the peak resident
# memory of its largest process in KiB
timed() {
  local step=$1 status=0
  shift
  /usr/bin/time -f "%e %M" -o "$out/$step.time" "$@" || status=$?
  read -r seconds peak < <(tail -n 1 "$out/$step.time")
  echo "$step ${seconds%.*} $peak" >>"$out/times.txt"
  return $status
}

if wants synthesis; then
  timed synthesis gatesyn --top "$top" "${params[@]}" "${libs[@]}" --threads "$cores" \
    --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
    --sdc syn/asw.sdc --same-polarity --stages "$out/stages" \
    -D ASW_ASAP7_MACROS "${boxes[@]}" --ignore-assertions \
    -o "$out/$block.v" "${macro_files[@]}" -f "$file_list" >"$out/synth.log" 2>&1

  # Every macro in the netlist must be one that config.mk lists
  for macro in $(grep -o '^ *fake[a-z0-9_]* ' "$out/$block.v" | sort -u); do
    if ! grep -q "/$macro.sv$" rtl/common/macros/macros.f; then
      echo "$block: macro $macro is not in rtl/common/macros/macros.f" >&2
      exit 1
    fi
  done
fi

if wants layout; then
  # The flow's own make runs alone, without the -j and -k of make pnr, because
  # its stages are not safe to run in parallel.
  rm -rf "$out/flow"
  status=0
  timed layout env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" BLOCK="$block" BLOCK_TOP="$top" BLOCK_DIR="$out" WORK_HOME="$out/flow" \
    OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$cores" >"$out/flow.log" 2>&1 || status=$?
  if [ $status -ne 0 ]; then
    echo "$block: layout failed (make exit $status), see $out/flow.log" >&2
    echo "not_run layout_failed" >"$out/equivalence.txt"
    exit 1
  fi
fi

if wants equivalence; then
  # Equivalence of the routed netlist with the RTL, macros at their pins.
  # eqcheck wants its inputs one folder below where it runs.
  rm -rf "$out/eq" "$out/equivalence.txt"
  mkdir -p "$out/eq/in"
  cp "$out/flow/results/asap7/$block/base/6_final.v" "$out/eq/in/final.v"
  cp -r "$out/stages" "$out/eq/in/stages"
  gatesyn ref --top "$top" "${params[@]}" "${cell_libs[@]}" "${boxes[@]}" -D ASW_ASAP7_MACROS \
    --ignore-assertions --findings "$out/eq/findings.txt" -o "$out/eq/in/ref.v" \
    "${macro_files[@]}" -f "$file_list" >"$out/eq/ref.log" 2>&1
  # The stage netlists name the macros without defining them. The macros'
  # Liberty defines them for every stage, packed or plain, so the job lists it
  # in place of the reference's box file. Without it eqcheck leaves out the
  # stage ladder, which records the registers that synthesis merged, and the
  # tile cache then ran out of its hour without a verdict.
  lib_list=$(printf "'%s', " $(printf '%s\n' "${libs[@]}" | grep -v '^--lib$'))
  cat >"$out/eq/job.yaml" <<JOB
input_paths:
  - ['in/ref.v']
  - ['in/final.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['i_clk']
reset: {i_rst_n: 0}
reset_cycles: 4
hints: ['in/stages']
threads: $cores
budget_wall_s: ${EQ_BUDGET_S:-3600}
report_json: report.json
JOB
  status=0
  (cd "$out/eq" && timed equivalence eqcheck --config job.yaml) >"$out/eq/eqcheck.log" 2>&1 || status=$?
  echo "exit $status" >"$out/equivalence.txt"
  if grep -q 'ladder left out' "$out/eq/eqcheck.log"; then
    echo "$block: eqcheck read no synthesis stage, see $out/eq/eqcheck.log" >&2
  fi
fi

# The flow's databases of every stage and the proof's work files take several
# GB a block (16 GB for the tile cache). Unless PNR_KEEP is 1, only the logs,
# reports, stage netlists, routed netlist and final GDS stay once the proof has
# run.
if wants equivalence && [ "${PNR_KEEP:-0}" != 1 ]; then
  find "$out/flow/results" -type f ! -name 6_final.v ! -name 6_final.gds ! -name 6_final.sdc -delete
  rm -rf "$out/flow/objects" "$out/eq/in" "$out"/eq/eqcheck.work.*
fi
