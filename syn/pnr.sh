#!/usr/bin/env bash
# Layout of the runs of syn/config.mk: each run goes from synthesis to the
# routed design, is read back at both corners and checked by
# syn/check_layout.py. With no run named, every run of LAYOUT_RUNS is taken.
# Several runs go side by side while their expected peak memory
# (<run>_LAYOUT_GB) fits the memory budget; the target fails if any run
# fails, stops at its time limit or cannot be started.
set -uo pipefail

build=$(realpath -m "$1")
shift
units=("$@")
syn_dir=$(cd "$(dirname "$0")" && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
mkdir -p "$build"

# Prints a variable of syn/config.mk for one run
config_value() {
  env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS make --no-print-directory -s -f "$syn_dir/config.mk" \
    -f <(printf 'print-value:\n\t@echo $(%s)\n' "$2") DESIGN="$1" print-value
}

if [ ${#units[@]} -eq 0 ]; then
  read -r -a units <<< "$(config_value fth_ras LAYOUT_RUNS)"
  [ ${#units[@]} -gt 0 ] || { echo "pnr: LAYOUT_RUNS of syn/config.mk is empty"; exit 1; }
fi

# BUDGET
# LAYOUT_MEMORY (GB) defaults to the memory available now less 2 GB, and
# LAYOUT_JOBS to the cores over the threads of one run.
cores=${LAYOUT_CORES:-4}
jobs=${LAYOUT_JOBS:-$(( $(nproc) / cores ))}
[ "$jobs" -ge 1 ] || jobs=1
if [ -n "${LAYOUT_MEMORY:-}" ]; then
  budget=$LAYOUT_MEMORY
else
  available_kb=$(awk '/^MemAvailable:/ {print $2}' /proc/meminfo)
  [ -n "$available_kb" ] || { echo "pnr: no MemAvailable in /proc/meminfo"; exit 1; }
  budget=$(( available_kb / 1048576 - 2 ))
  [ "$budget" -ge 1 ] || budget=1
fi

declare -A need=()
for unit in "${units[@]}"; do
  gb=$(config_value "$unit" LAYOUT_GB) || { echo "pnr: $unit: not a run of syn/config.mk"; exit 1; }
  [[ "$gb" =~ ^[0-9]+$ ]] || { echo "pnr: $unit: LAYOUT_GB '$gb' is not a whole number"; exit 1; }
  need[$unit]=$gb
done
# Largest first, so that the long runs start early and the small ones fill
# the memory left beside them
mapfile -t queue < <(for unit in "${units[@]}"; do echo "${need[$unit]} $unit"; done | sort -k1,1nr -k2 | awk '{print $2}')
echo "pnr: ${#queue[@]} runs, up to $jobs at once within $budget GB, $cores threads each"

# One run, from synthesis to the check. Its lines go to $work/pnr.log.
run_one() {
  local unit=$1 work=$build/$1 status=0 limit
  # LAYOUT_RESUME=1 keeps the steps a stopped run has finished, for example
  # after the kernel ended a step for lack of memory.
  [ "${LAYOUT_RESUME:-0}" = 1 ] || rm -rf "$work"
  mkdir -p "$work"
  local flow=(env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS TERM=xterm make -f "$flow_home/Makefile"
    DESIGN_CONFIG="$syn_dir/config.mk" DESIGN="$unit" WORK_HOME="$work" NUM_CORES="$cores")
  limit=$(config_value "$unit" LAYOUT_LIMIT)

  # SYNTHESIS TO FINAL REPORT
  timeout "$limit" "${flow[@]}" "$work/logs/asap7/$unit/base/6_report.log" \
    "$work/results/asap7/$unit/base/6_final.sdc" \
    >> "$work/flow.log" 2>&1 || status=$?
  if [ $status -eq 124 ]; then
    echo "pnr: $unit: stopped at its time limit of $limit (log $work/flow.log)"
    return 1
  elif [ $status -ne 0 ]; then
    echo "pnr: $unit: flow FAILED (log $work/flow.log)"
    grep -E -m 5 "ERROR|Error" "$work/flow.log" || tail -n 20 "$work/flow.log"
    return 1
  fi

  # BOTH CORNERS
  if ! timeout 30m "${flow[@]}" run RUN_SCRIPT="$syn_dir/layout_report.tcl" \
    RUN_LOG_NAME_STEM=layout_report > "$work/report.log" 2>&1; then
    echo "pnr: $unit: corner report FAILED (log $work/report.log)"
    tail -n 20 "$work/report.log"
    return 1
  fi

  python3 "$syn_dir/check_layout.py" "$work" "$unit"
}

declare -A running_unit=()
declare -a passed=() failed=()
used=0
while [ ${#queue[@]} -gt 0 ] || [ ${#running_unit[@]} -gt 0 ]; do
  # Start the first queued run that fits; a run larger than the whole
  # budget starts only when nothing else runs.
  started=0
  if [ ${#running_unit[@]} -lt "$jobs" ]; then
    for i in "${!queue[@]}"; do
      unit=${queue[$i]}
      if [ $(( used + need[$unit] )) -le "$budget" ] || [ ${#running_unit[@]} -eq 0 ]; then
        mkdir -p "$build/$unit"
        echo "pnr: $unit: started $(date '+%H:%M:%S'), expects ${need[$unit]} GB"
        run_one "$unit" > "$build/$unit.pnr.log" 2>&1 &
        running_unit[$!]=$unit
        used=$(( used + need[$unit] ))
        unset 'queue[i]'
        queue=("${queue[@]}")
        started=1
        break
      fi
    done
  fi
  [ $started -eq 1 ] && continue
  finished=
  wait -n -p finished
  status=$?
  [ -n "$finished" ] || { echo "pnr: lost track of a run"; exit 1; }
  unit=${running_unit[$finished]}
  unset "running_unit[$finished]"
  used=$(( used - need[$unit] ))
  cat "$build/$unit.pnr.log"
  if [ $status -eq 0 ]; then
    passed+=("$unit")
  else
    failed+=("$unit")
  fi
  echo "pnr: $unit: $([ $status -eq 0 ] && echo passed || echo FAILED) $(date '+%H:%M:%S')"
done

echo "pnr: ${#passed[@]} of $(( ${#passed[@]} + ${#failed[@]} )) runs passed"
[ ${#failed[@]} -eq 0 ] || { echo "pnr: FAILED: ${failed[*]}"; exit 1; }
