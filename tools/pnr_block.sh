#!/usr/bin/env bash
# Usage: tools/pnr_block.sh BLOCK PARAMETERS OUT_DIR MACRO..
# Synthesis, layout at both corners, sign-off figures and the equivalence
# check of one block. PARAMETERS is NAME=VALUE,.. or "-". Run from the top of
# the repository with PDK_ROOT and FLOW_HOME set. PNR_GDS=0 stops the layout
# at the final report, before the GDS merge. PNR_EQUIVALENCE=0 leaves out the
# equivalence check, and PNR_EQUIVALENCE=only runs it alone on the synthesis
# and layout already in OUT_DIR. PNR_UNIT_PATHS=1 adds the worst path between
# every pair of units to a layout of the top level, and PNR_UNIT_PATHS=only
# runs that report alone on the layout already in OUT_DIR. PNR_UNITS names
# modules that synthesis keeps as units, whose RTL is then checked one unit
# at a time.
set -euo pipefail

# The whole script is read before it runs, and the exit on the last line
# stops bash from reading on, so an edit during a long layout cannot change
# what the running copy does
main() {
  source tools/block_inputs.sh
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
  gds=${PNR_GDS:-1}
  equivalence=${PNR_EQUIVALENCE:-1}
  unit_paths=${PNR_UNIT_PATHS:-0}
  read -ra units <<< "${PNR_UNITS:-}"
  repo=$(pwd)

  mkdir -p "$out"
  results=$out/flow/results/ihp-sg13g2/$block/base
  flow=(make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$repo/syn/config.mk" "WORK_HOME=$out/flow"
    "BLOCK=$block" "BLOCK_NETLIST=$out/synth/$block.v" "OPENROAD_EXE=$(command -v laypnr)"
    "NUM_CORES=$cores" "SRAM_MACROS=${macros[*]}")
  if [ "$unit_paths" = only ]; then
    paths
    exit 0
  fi
  rm -f "$out/equivalence.txt"
  if [ "$equivalence" != only ]; then
    build
  fi
  if [ "$unit_paths" = 1 ]; then
    paths
  fi
  if [ "$equivalence" != 0 ]; then
    check
  fi
}

# SYNTHESIS AND LAYOUT
build() {
  echo "parameters $parameters" > "$out/block.txt"

  gatesyn tools/synth_block.tcl "$out/synth" "$block" "$parameters" "${macros[@]}" \
    > "$out/synth.log" 2>&1 || { echo "pnr: synthesis of $block failed, see $out/synth.log" >&2; exit 1; }

  target=finish
  if [ "$gds" = 0 ]; then
    target=$out/flow/logs/ihp-sg13g2/$block/base/6_report.log
  fi
  rm -rf "$out/flow"
  "${flow[@]}" "$target" > "$out/layout.log" 2>&1 \
    || { echo "pnr: layout of $block failed, see $out/layout.log" >&2; exit 1; }
  "${flow[@]}" run "RUN_SCRIPT=$repo/syn/signoff.tcl" > "$out/signoff.log" 2>&1 \
    || { echo "pnr: sign-off report of $block failed, see $out/signoff.log" >&2; exit 1; }
  cp "$out/flow/reports/ihp-sg13g2/$block/base/signoff.rpt" "$out/signoff.rpt"
  cp "$out/flow/reports/ihp-sg13g2/$block/base/5_route_drc.rpt" "$out/route_drc.rpt"
  if [ "$gds" = 0 ]; then
    echo "gds not merged" > "$out/gds.txt"
  elif [ -s "$results/6_final.gds" ]; then
    echo "gds merged $(stat -c %s "$results/6_final.gds")" > "$out/gds.txt"
  else
    echo "pnr: no merged GDS of $block" >&2
    exit 1
  fi

  # The databases of the steps before take most of the disk (11 GB for
  # hm_sid), and only the final one is read again
  rm -f "$results"/[1-5]_*.odb "$results/6_1_fill.odb" "$results/6_1_merged.gds"
}

# PATHS BETWEEN UNITS
paths() {
  "${flow[@]}" run "RUN_SCRIPT=$repo/syn/unit_paths.tcl" > "$out/unit_paths.log" 2>&1 \
    || { echo "pnr: unit path report of $block failed, see $out/unit_paths.log" >&2; exit 1; }
  cp "$out/flow/reports/ihp-sg13g2/$block/base/unit_paths.rpt" "$out/unit_paths.rpt"
}

# EQUIVALENCE
check() {
  # Two checks in a chain: the RTL against the synthesis netlist, guided by
  # the synthesis stages, then that netlist against the routed one register
  # by register, because layout keeps every register and its name. A single
  # check from the RTL to the routed netlist found no register relation on
  # hm_meter, where layout had rebuilt logic that the stages do not show.
  # The checker refuses inputs in its own folder and paths through links, so
  # each check runs in a real folder with every input copied one level below.
  eq=$out/eq
  rm -rf "$eq"
  block_libraries "${macros[@]}"
  block_parameters "$parameters"

  # check_job FOLDER, with the job's own lines on stdin, prints the exit status
  check_job() {
    local dir=$1
    local names=()
    mkdir -p "$dir/in"
    for lib in "${lib_files[@]}"; do
      cp "$lib" "$dir/in/"
      names+=("'in/$(basename "$lib")'")
    done
    {
      cat
      echo "verilog_design1_top: '$block'"
      echo "verilog_design2_top: '$block'"
      echo "liberty_files: [$(IFS=,; echo "${names[*]}")]"
      echo "clock: ['i_clk']"
      echo "budget_wall_s: $wall"
      echo "threads: $cores"
      echo "report_json: report.json"
      echo "log_file: eq.log"
    } > "$dir/job.yaml"
    local status=0
    (cd "$dir" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
    echo "$status"
  }

  # reference FOLDER BOXED.. writes the RTL reference of the block, with the
  # modules named kept as black boxes
  reference() {
    local dir=$1
    shift
    local box_args=()
    for module in "$@"; do
      box_args+=(--blackbox "$module")
    done
    mkdir -p "$dir/in"
    gatesyn ref --top "$block" "${lib_args[@]}" "${parameter_args[@]}" "${box_args[@]}" \
      -o "$dir/in/ref.v" --findings "$dir/in/ref.found" "${sources[@]}" > "$dir/ref.log" 2>&1 \
      || { echo "pnr: reference of $block failed, see $dir/ref.log" >&2; exit 1; }
  }

  # An x of the RTL, such as a read past the end of an array or an undriven
  # bit, is a don't care for synthesis, and as a free value no netlist could
  # match it. Only a check whose reference holds one gets the weaker claim.
  x_rule() {
    if grep -q -E '^(x|undriven|full_case|parallel_case) ' "$1/in/ref.found"; then
      echo dont_care
    else
      echo free
    fi
  }

  # record NAME STATUS X_RULE FOLDER adds the job's line to jobs.txt
  record() {
    python3 - "$@" >> "$eq/jobs.txt" <<'PY'
import json
import sys

name, status, rule, folder = sys.argv[1:]
try:
    with open(folder + "/report.json") as report:
        used = json.load(report)["resources"]
    figures = f"wall_s {used['wall_s']:.0f} peak_mb {used['peak_rss_mb']}"
except (OSError, ValueError, KeyError, TypeError):
    figures = "wall_s none peak_mb none"
print(f"{name} exit {status} golden_x {rule} {figures}")
PY
  }

  mapfile -t sources < <(grep -v -e '^\s*$' -e '^\s*#' -e '^\s*//' rtl/hm_psfp.f)
  failed=""
  weakened=0
  open_units=()

  # whole_job NETLIST checks the RTL of the whole block against the netlist,
  # with the stages of synthesis as hints, in eq/synthesis
  whole_job() {
    reference "$eq/synthesis"
    cp "$1" "$eq/synthesis/in/net.v"
    cp -r "$out/synth/stages" "$eq/synthesis/in/stages"
    golden_x=$(x_rule "$eq/synthesis")
    status=$(check_job "$eq/synthesis" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
mode: replace
golden_x: $golden_x
coarse_cells: true
hints: ['in/stages']
EOF
    )
    record synthesis "$status" "$golden_x" "$eq/synthesis"
    if [ "$golden_x" != free ]; then
      weakened=1
    fi
  }

  # RTL TO SYNTHESIS
  if [ ${#units[@]} -eq 0 ]; then
    whole_job "$out/synth/$block.v"
    if [ "$status" -ne 0 ]; then
      failed="synthesis $status"
    fi
  else
    # One job per unit covers the logic of the top level and that unit, with
    # every other unit a black box on both sides. The copy of the netlist
    # leaves out the modules of the boxed units. The stages of synthesis
    # describe the whole design, which the checker cannot match against
    # boxes, so these jobs run without them.
    for unit in "${units[@]}"; do
      boxed=()
      for other in "${units[@]}"; do
        if [ "$other" != "$unit" ]; then
          boxed+=("$other")
        fi
      done
      dir=$eq/synthesis_$unit
      reference "$dir" "${boxed[@]}"
      awk -v drop="${boxed[*]}" '
        BEGIN { count = split(drop, names, " "); for (i = 1; i <= count; i++) boxed[names[i]] = 1 }
        /^module / { name = $2; sub(/\(.*/, "", name); skip = (name in boxed) }
        !skip { print }
        /^endmodule/ { skip = 0 }
      ' "$out/synth/${block}_units.v" > "$dir/in/net.v"
      golden_x=$(x_rule "$dir")
      status=$(check_job "$dir" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
mode: replace
golden_x: $golden_x
coarse_cells: true
EOF
      )
      record "synthesis_$unit" "$status" "$golden_x" "$dir"
      if [ "$status" -eq 2 ]; then
        open_units+=("$unit")
      elif [ "$status" -ne 0 ] && [ -z "$failed" ]; then
        failed="synthesis $unit $status"
      fi
      if [ "$golden_x" != free ]; then
        weakened=1
      fi
    done

    # A unit job without an answer is taken over by one job of the whole
    # design, which the stages can guide. On the full-size design that job
    # took 10 GB, and it proved hm_meter, whose own job found no relation
    # between the registers without the stages.
    if [ -z "$failed" ] && [ ${#open_units[@]} -gt 0 ]; then
      whole_job "$out/synth/${block}_units.v"
      if [ "$status" -ne 0 ]; then
        failed="synthesis $status"
      fi
    fi
  fi

  # SYNTHESIS TO LAYOUT
  # Where synthesis kept units, the netlist with the units as modules is the
  # golden, so that this job links the unit checks to the flat netlist that
  # was laid out. Flattened, its names are those of the flat netlist.
  synth_netlist=$out/synth/$block.v
  if [ ${#units[@]} -gt 0 ]; then
    synth_netlist=$out/synth/${block}_units.v
  fi
  mkdir -p "$eq/layout/in"
  cp "$synth_netlist" "$eq/layout/in/synth.v"
  cp "$results/6_final.v" "$eq/layout/in/net.v"
  status=$(check_job "$eq/layout" <<EOF
input_paths:
  - ['in/synth.v']
  - ['in/net.v']
registers: paired
mode: strict
EOF
  )
  record layout "$status" free "$eq/layout"
  if [ "$status" -ne 0 ] && [ -z "$failed" ]; then
    failed="layout $status"
  fi

  if [ -n "$failed" ]; then
    echo "equivalence failed $failed" > "$out/equivalence.txt"
    echo "pnr: routed $block not proved equal to its RTL ($failed), see $eq/jobs.txt" >&2
    exit 1
  fi
  if [ "$weakened" = 0 ]; then
    echo "equivalence proved" > "$out/equivalence.txt"
  else
    echo "equivalence proved x_dont_care" > "$out/equivalence.txt"
  fi
}

main "$@"; exit
