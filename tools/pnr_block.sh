#!/usr/bin/env bash
# Usage: tools/pnr_block.sh BLOCK PARAMETERS OUT_DIR MACRO..
# Synthesis, layout at both corners, sign-off figures and the equivalence
# check of one block. PARAMETERS is NAME=VALUE,.. or "-". Run from the top of
# the repository with PDK_ROOT and FLOW_HOME set.
set -euo pipefail

if [ $# -lt 4 ]; then
  echo "usage: tools/pnr_block.sh BLOCK PARAMETERS OUT_DIR MACRO.." >&2
  exit 2
fi
block=$1
parameters=$2
out=$(realpath -m "$3")
shift 3
macros=("$@")

: "${PDK_ROOT:?PDK_ROOT is not set}"
: "${FLOW_HOME:?FLOW_HOME is not set}"
cores=${NUM_CORES:-4}
wall=${EQ_WALL_S:-1800}
repo=$(pwd)
libs=$PDK_ROOT/ihp-sg13g2/libs.ref
cell_lib=$libs/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib

mkdir -p "$out"
rm -f "$out/equivalence.txt"
echo "parameters $parameters" > "$out/block.txt"

# SYNTHESIS
gatesyn tools/synth_block.tcl "$out/synth" "$block" "$parameters" "${macros[@]}" \
  > "$out/synth.log" 2>&1 || { echo "pnr: synthesis of $block failed, see $out/synth.log" >&2; exit 1; }

# LAYOUT
flow=(make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$repo/syn/config.mk" "WORK_HOME=$out/flow"
  "BLOCK=$block" "BLOCK_NETLIST=$out/synth/$block.v" "OPENROAD_EXE=$(command -v laypnr)"
  "NUM_CORES=$cores" "SRAM_MACROS=${macros[*]}")
rm -rf "$out/flow"
"${flow[@]}" > "$out/layout.log" 2>&1 \
  || { echo "pnr: layout of $block failed, see $out/layout.log" >&2; exit 1; }
"${flow[@]}" run "RUN_SCRIPT=$repo/syn/signoff.tcl" > "$out/signoff.log" 2>&1 \
  || { echo "pnr: sign-off report of $block failed, see $out/signoff.log" >&2; exit 1; }
results=$out/flow/results/ihp-sg13g2/$block/base
cp "$out/flow/reports/ihp-sg13g2/$block/base/signoff.rpt" "$out/signoff.rpt"
cp "$out/flow/reports/ihp-sg13g2/$block/base/5_route_drc.rpt" "$out/route_drc.rpt"

# EQUIVALENCE
# The checker refuses inputs in its own folder and paths through links, so
# it runs in a real folder with every input copied one level below.
eq=$out/eq
rm -rf "$eq"
mkdir -p "$eq/in"
cp "$results/6_final.v" "$eq/in/net.v"
cp -r "$out/synth/stages" "$eq/in/stages"
lib_names=("'in/$(basename "$cell_lib")'")
cp "$cell_lib" "$eq/in/"
lib_args=(--lib "$cell_lib")
for macro in "${macros[@]}"; do
  macro_lib=$libs/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib
  cp "$macro_lib" "$eq/in/"
  lib_names+=("'in/$(basename "$macro_lib")'")
  lib_args+=(--lib "$macro_lib")
done
parameter_args=()
if [ "$parameters" != "-" ]; then
  IFS=, read -ra pairs <<< "$parameters"
  for pair in "${pairs[@]}"; do
    parameter_args+=(-G "$pair")
  done
fi
mapfile -t sources < <(grep -v -e '^\s*$' -e '^\s*#' -e '^\s*//' rtl/hm_psfp.f)
gatesyn ref --top "$block" "${lib_args[@]}" "${parameter_args[@]}" -o "$eq/in/ref.v" \
  --findings "$eq/in/ref.found" "${sources[@]}" > "$eq/ref.log" 2>&1 \
  || { echo "pnr: reference of $block failed, see $eq/ref.log" >&2; exit 1; }

lib_list=$(IFS=,; echo "${lib_names[*]}")
cat > "$eq/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$block'
verilog_design2_top: '$block'
liberty_files: [$lib_list]
mode: replace
golden_x: free
coarse_cells: true
clock: ['i_clk']
hints: ['in/stages']
budget_wall_s: $wall
threads: $cores
report_json: report.json
log_file: eq.log
EOF

set +e
(cd "$eq" && eqcheck --config job.yaml > run.log 2>&1)
status=$?
set -e
if [ $status -eq 0 ]; then
  echo "equivalence proved" > "$out/equivalence.txt"
else
  echo "equivalence failed $status" > "$out/equivalence.txt"
  echo "pnr: equivalence of $block not proved (exit $status), see $eq/run.log" >&2
  exit 1
fi
