#!/usr/bin/env bash
set -euo pipefail

build=$(realpath -m "$1")
shift
units=("$@")
[ ${#units[@]} -gt 0 ] || { echo "pnr: name the runs of syn/config.mk in DESIGN"; exit 1; }
syn_dir=$(cd "$(dirname "$0")" && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
mkdir -p "$build"

# Prints a variable of syn/config.mk for one run
config_value() {
  env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS make --no-print-directory -s -f "$syn_dir/config.mk" \
    -f <(printf 'print-value:\n\t@echo $(%s)\n' "$2") DESIGN="$1" print-value
}

fail=0
for unit in "${units[@]}"; do
  work=$build/$unit
  # LAYOUT_RESUME=1 keeps the steps a stopped run has finished, for example
  # after the kernel ended a step for lack of memory.
  [ "${LAYOUT_RESUME:-0}" = 1 ] || rm -rf "$work"
  mkdir -p "$work"
  flow=(env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS TERM=xterm make -f "$flow_home/Makefile"
    DESIGN_CONFIG="$syn_dir/config.mk" DESIGN="$unit" WORK_HOME="$work" NUM_CORES="${LAYOUT_CORES:-4}")
  limit=$(config_value "$unit" LAYOUT_LIMIT)

  # SYNTHESIS TO FINAL REPORT
  status=0
  timeout "$limit" "${flow[@]}" "$work/logs/asap7/$unit/base/6_report.log" \
    "$work/results/asap7/$unit/base/6_final.sdc" \
    >> "$work/flow.log" 2>&1 || status=$?
  if [ $status -eq 124 ]; then
    echo "pnr: $unit: stopped at its time limit of $limit (log $work/flow.log)"
    fail=1
    continue
  elif [ $status -ne 0 ]; then
    echo "pnr: $unit: flow FAILED (log $work/flow.log)"
    grep -E -m 5 "ERROR|Error" "$work/flow.log" || tail -n 20 "$work/flow.log"
    fail=1
    continue
  fi

  # BOTH CORNERS
  if ! timeout 30m "${flow[@]}" run RUN_SCRIPT="$syn_dir/layout_report.tcl" \
    RUN_LOG_NAME_STEM=layout_report > "$work/report.log" 2>&1; then
    echo "pnr: $unit: corner report FAILED (log $work/report.log)"
    tail -n 20 "$work/report.log"
    fail=1
    continue
  fi

  python3 "$syn_dir/check_layout.py" "$work" "$unit" || fail=1
done
exit $fail
