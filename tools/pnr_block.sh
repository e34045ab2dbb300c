#!/usr/bin/env bash
# One block through gatesyn, laypnr under OpenROAD-flow-scripts, and eqcheck
set -euo pipefail

block=$1
# A second word "equivalence" proves an existing layout again, alone
steps=${2:-all}
cores=${NUM_CORES:-4}
root=$(pwd -P)
out=$root/build/pnr/$block
platform=$FLOW_HOME/platforms/asap7
export TMPDIR=/tmp

# The stream output exists only in ASW_MV
file_list=rtl/asw_flow.f
if [ "$block" = asw_out_stream ]; then
  file_list=rtl/asw_mv.f
fi

if [ "$steps" = all ]; then
  rm -rf "$out"
else
  rm -rf "$out/eq" "$out/equivalence.txt"
  sed -i '/^equivalence /d' "$out/times.txt"
fi
mkdir -p "$out/eq/in"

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

elapsed() {
  echo "$1 $(( $(date +%s) - $2 ))" >>"$out/times.txt"
}

if [ "$steps" = all ]; then
  # Synthesis
  start=$(date +%s)
  gatesyn --top "$block" "${libs[@]}" --threads "$cores" \
    --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
    --sdc syn/asw.sdc --same-polarity --stages "$out/stages" \
    -D ASW_ASAP7_MACROS "${boxes[@]}" --ignore-assertions \
    -o "$out/$block.v" "${macro_files[@]}" -f "$file_list" >"$out/synth.log" 2>&1
  elapsed synthesis "$start"

  # Every macro in the netlist must be one that config.mk lists
  for macro in $(grep -o '^ *fake[a-z0-9_]* ' "$out/$block.v" | sort -u); do
    if ! grep -q "/$macro.sv$" rtl/common/macros/macros.f; then
      echo "$block: macro $macro is not in rtl/common/macros/macros.f" >&2
      exit 1
    fi
  done

  # Layout. The flow's own make runs alone, without the -j and -k of make pnr,
  # because its stages are not safe to run in parallel.
  start=$(date +%s)
  status=0
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" BLOCK="$block" \
    WORK_HOME="$out/flow" OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$cores" \
    >"$out/flow.log" 2>&1 || status=$?
  elapsed layout "$start"
  if [ $status -ne 0 ]; then
    echo "$block: layout failed (make exit $status), see $out/flow.log" >&2
    echo "not_run layout_failed" >"$out/equivalence.txt"
    exit 1
  fi
fi

# Equivalence of the routed netlist with the RTL, macros at their pins.
# eqcheck wants its inputs one folder below where it runs.
start=$(date +%s)
cp "$out/flow/results/asap7/$block/base/6_final.v" "$out/eq/in/final.v"
cp -r "$out/stages" "$out/eq/in/stages"
gatesyn ref --top "$block" "${cell_libs[@]}" "${boxes[@]}" -D ASW_ASAP7_MACROS \
  --ignore-assertions --findings "$out/eq/findings.txt" -o "$out/eq/in/ref.v" \
  "${macro_files[@]}" -f "$file_list" >"$out/eq/ref.log" 2>&1
# The stage netlists name the macros without defining them, and eqcheck reads
# none of its stage hints unless each holds the black boxes
for stage in "$out"/eq/in/stages/*.v; do
  cat "$out/eq/in/ref.v.boxes" >>"$stage"
done
lib_list=$(printf "'%s', " $(printf '%s\n' "${cell_libs[@]}" | grep -v '^--lib$'))
cat >"$out/eq/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/final.v', 'in/ref.v.boxes']
verilog_design1_top: '$block'
verilog_design2_top: '$block'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['i_clk']
reset: {i_rst_n: 0}
reset_cycles: 4
hints: ['in/stages']
threads: $cores
budget_wall_s: 1800
JOB
status=0
(cd "$out/eq" && eqcheck --config job.yaml) >"$out/eq/eqcheck.log" 2>&1 || status=$?
elapsed equivalence "$start"
echo "exit $status" >"$out/equivalence.txt"
