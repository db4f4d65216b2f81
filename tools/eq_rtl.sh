#!/usr/bin/env bash
set -euo pipefail

main() {
  source tools/block_inputs.sh
  if [ $# -lt 4 ]; then
    echo "usage: [EQ_RTL_MOVED=INSTANCE..] tools/eq_rtl.sh BLOCK PARAMS|- REVISION OUT_DIR MACRO.." >&2
    exit 2
  fi
  block=$1
  parameters=$2
  revision=$3
  out=$(realpath -m "$4")
  shift 4
  macros=("$@")
  block_parameters "$parameters"

  : "${PDK_ROOT:?PDK_ROOT is not set}"
  cores=${NUM_CORES:-2}
  wall=${EQ_WALL_S:-1800}

  rm -rf "$out"
  mkdir -p "$out/base" "$out/in"
  git archive "$revision" rtl | tar -x -C "$out/base"

  # LIBRARIES
  block_libraries "${macros[@]}"
  names=()
  for lib in "${lib_files[@]}"; do
    cp "$lib" "$out/in/"
    names+=("'in/$(basename "$lib")'")
  done

  # REFERENCES
  reference "$out/base" base
  reference . change
  if ! cmp -s <(grep -v generated-by "$out/in/base.v.boxes") <(grep -v generated-by "$out/in/change.v.boxes"); then
    echo "eq_rtl: the black boxes of $block differ between $revision and the change" >&2
    exit 1
  fi
  lower base
  lower change

  # CHECK
  {
    echo "input_paths:"
    echo "  - ['in/base_gates.v', 'in/base.v.boxes']"
    echo "  - ['in/change_gates.v', 'in/base.v.boxes']"
    echo "registers: paired"
    echo "mode: strict"
    echo "fine_cells: both"
    echo "verilog_design1_top: '$block'"
    echo "verilog_design2_top: '$block'"
    echo "liberty_files: [$(IFS=,; echo "${names[*]}")]"
    echo "clock: ['i_clk']"
    echo "budget_wall_s: $wall"
    echo "threads: $cores"
    echo "report_json: report.json"
    echo "log_file: eq.log"
  } > "$out/job.yaml"
  status=0
  (cd "$out" && eqcheck --config job.yaml > run.log 2>&1) || status=$?

  if [ "$status" -ne 0 ]; then
    echo "equivalence failed $status" > "$out/equivalence.txt"
    echo "eq_rtl: $block not proved equal to its RTL at $revision (exit $status), see $out/eq.log" >&2
    exit 1
  fi
  if grep -q -E '^(x|undriven|full_case|parallel_case) ' "$out/in/base.found" "$out/in/change.found"; then
    echo "equivalence proved x_zero" > "$out/equivalence.txt"
  else
    echo "equivalence proved" > "$out/equivalence.txt"
  fi
  cat "$out/equivalence.txt"
}

# reference TREE NAME writes the RTL reference of the block in TREE
reference() {
  local tree=$1
  local name=$2
  local sources=()
  mapfile -t sources < <(grep -v -e '^\s*$' -e '^\s*#' -e '^\s*//' "$tree/rtl/hm_psfp.f" | sed "s#^#$tree/#")
  gatesyn ref --top "$block" "${lib_args[@]}" "${parameter_args[@]}" -o "$out/in/$name.v" --findings "$out/in/$name.found" \
    "${sources[@]}" > "$out/ref_$name.log" 2>&1 \
    || { echo "eq_rtl: reference of $block ($name) failed, see $out/ref_$name.log" >&2; exit 1; }
}

# lower NAME maps the word cells of a reference to Yosys gate cells
lower() {
  # The checker reads word cells in the golden alone. Both sides are lowered
  # by the same techmap, because a word-level golden against a lowered
  # hm_ats ended without an answer. Only dangling wires and logic go, and
  # every register stays, since the check pairs each one. techmap leaves x
  # in the spare bits of a shift, which the checker refuses in a netlist, so
  # they become 0 on both sides.
  local name=$1
  local steps="read_verilog -icells $out/in/$name.v; hierarchy -top $block; techmap; setundef -zero"
  steps+="; setattr -set keep 1 t:\$_DFF* t:\$_SDFF*; opt_clean"
  steps+="; write_verilog -noexpr -noattr $out/in/${name}_gates.v"
  yosys -q -p "$steps" > "$out/lower_$name.log" 2>&1 \
    || { echo "eq_rtl: lowering of $block ($name) failed, see $out/lower_$name.log" >&2; exit 1; }
  if [ "$name" = change ]; then
    unnest "$out/in/${name}_gates.v"
  fi
}

# unnest FILE takes the instance names of EQ_RTL_MOVED off the register
# cells (NAME_reg) in FILE. The checker pairs registers by name, so a
# register that the change moved into a new submodule is named there as it
# was before the move. Wires keep their names, because a port of the
# submodule can share its name with a port of the block.
unnest() {
  local file=$1
  local instance
  for instance in ${EQ_RTL_MOVED:-}; do
    sed -i "s/\\\\$instance\\.\\([^ ]*_reg\\)\\([[ ]\\)/\\\\\\1\\2/g" "$file"
    echo "eq_rtl: registers under $instance taken as registers of $block" >&2
  done
}

main "$@"; exit
