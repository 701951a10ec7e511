#!/usr/bin/env bash
# Layout of the runs of syn/config.mk: each run goes from synthesis to the
# routed design, is read back at both corners and checked by
# syn/check_layout.py. With no run named, every run of LAYOUT_RUNS is taken,
# and the parts of LAYOUT_UNCOVERED, which no passing run stands for, fail
# the target by name.
# Several runs go side by side while their expected peak memory
# (<run>_LAYOUT_GB) fits the memory budget; the target fails if any run
# fails, stops at its time limit or cannot be started.
set -uo pipefail

build=$(realpath -m "$1")
shift
units=("$@")
syn_dir=$(cd "$(dirname "$0")" && pwd)
repo_dir=$(dirname "$syn_dir")
flow_home=${FLOW_HOME:-/opt/orfs/flow}
mkdir -p "$build"

# Prints a variable of syn/config.mk for one run
config_value() {
  env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS make --no-print-directory -s -f "$syn_dir/config.mk" \
    -f <(printf 'print-value:\n\t@echo $(%s)\n' "$2") DESIGN="$1" print-value
}

uncovered=()
if [ ${#units[@]} -eq 0 ]; then
  runs=$(config_value fth_ras LAYOUT_RUNS) || { echo "pnr: cannot read LAYOUT_RUNS of syn/config.mk"; exit 1; }
  parts=$(config_value fth_ras LAYOUT_UNCOVERED) || { echo "pnr: cannot read LAYOUT_UNCOVERED of syn/config.mk"; exit 1; }
  read -r -a units <<< "$runs"
  [ ${#units[@]} -gt 0 ] || { echo "pnr: LAYOUT_RUNS of syn/config.mk is empty"; exit 1; }
  read -r -a uncovered <<< "$parts"
  for part in "${uncovered[@]}"; do
    printf '%s\n' "${units[@]}" | grep -qx "$part" && { echo "pnr: $part is both a run and a part without a run"; exit 1; }
  done
  [ ${#uncovered[@]} -eq 0 ] || echo "pnr: no passing run stands for ${#uncovered[@]} parts, so the target will fail: ${uncovered[*]}"
fi
repeated=$(printf '%s\n' "${units[@]}" | sort | uniq -d | tr '\n' ' ')
[ -z "$repeated" ] || { echo "pnr: runs named twice: $repeated"; exit 1; }

# BUDGET
# LAYOUT_MEMORY (GB) defaults to the memory available now less 2 GB, and
# LAYOUT_JOBS to the cores over the threads of one run. A run also starts
# only while the memory available at that moment holds its expected peak,
# so other work on the machine is left its share.
cores=${LAYOUT_CORES:-4}
jobs=${LAYOUT_JOBS:-$(( $(nproc) / cores ))}
[ "$jobs" -ge 1 ] || jobs=1
available_gb() {
  local kb
  kb=$(awk '/^MemAvailable:/ {print $2}' /proc/meminfo)
  [ -n "$kb" ] || { echo "pnr: no MemAvailable in /proc/meminfo" >&2; echo 0; return; }
  echo $(( kb / 1048576 ))
}
if [ -n "${LAYOUT_MEMORY:-}" ]; then
  budget=$LAYOUT_MEMORY
else
  budget=$(( $(available_gb) - 2 ))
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

# The settings a run was built from. A resumed run whose settings or
# sources changed starts again from synthesis, because the flow rebuilds on
# file times alone.
run_stamp() {
  local unit=$1 name
  for name in DESIGN_NAME VERILOG_TOP_PARAMS VERILOG_DEFINES VERILOG_FILES ADDITIONAL_LEFS \
    CORE_UTILIZATION PLACE_DENSITY_LB_ADDON HOLD_SLACK_MARGIN CORNERS; do
    echo "$name=$(config_value "$unit" "$name")"
  done
  cat "$syn_dir/config.mk" "$syn_dir/constraint.sdc"
  read -r -a files <<< "$(config_value "$unit" VERILOG_FILES)"
  cat "${files[@]}"
}

# One run, from synthesis to the check. Its lines go to $build/<run>.pnr.log.
run_one() {
  local unit=$1 work=$build/$1 status=0 limit child=
  trap '[ -n "$child" ] && kill -TERM "$child" 2>/dev/null; exit 143' TERM
  exec 9> "$build/$unit.lock"
  flock -n 9 || { echo "pnr: $unit: another make pnr holds $build/$unit"; return 1; }
  local stamp
  stamp=$(run_stamp "$unit" | sha256sum | cut -d' ' -f1)
  # LAYOUT_RESUME=1 keeps the steps a stopped run has finished, for example
  # after the kernel ended a step for lack of memory. The final report and
  # the parasitics are always made again.
  if [ "${LAYOUT_RESUME:-0}" = 1 ] && [ "$(cat "$work/settings.sha256" 2>/dev/null)" = "$stamp" ]; then
    rm -f "$work/logs/asap7/$unit/base/6_report.log" "$work/results/asap7/$unit/base/6_final.spef"
  else
    rm -rf "$work"
  fi
  mkdir -p "$work"
  echo "$stamp" > "$work/settings.sha256"
  local flow=(env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS TERM=xterm make -f "$flow_home/Makefile"
    DESIGN_CONFIG="$syn_dir/config.mk" DESIGN="$unit" WORK_HOME="$work" NUM_CORES="$cores")
  limit=$(config_value "$unit" LAYOUT_LIMIT)

  # SYNTHESIS TO FINAL REPORT
  timeout -k 2m "$limit" "${flow[@]}" "$work/logs/asap7/$unit/base/6_report.log" \
    "$work/results/asap7/$unit/base/6_final.sdc" >> "$work/flow.log" 2>&1 &
  child=$!
  wait "$child"
  status=$?
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    echo "pnr: $unit: stopped at its time limit of $limit (log $work/flow.log)"
    return 1
  elif [ $status -ne 0 ]; then
    echo "pnr: $unit: flow FAILED with status $status (log $work/flow.log)"
    grep -q "Killed\|Error 137" "$work/flow.log" && echo "pnr: $unit: a step was killed, most likely by the kernel for lack of memory"
    grep -E -m 5 "ERROR|Error" "$work/flow.log" || tail -n 20 "$work/flow.log"
    return 1
  fi

  # BOTH CORNERS
  timeout -k 2m 30m "${flow[@]}" run RUN_SCRIPT="$syn_dir/layout_report.tcl" \
    RUN_LOG_NAME_STEM=layout_report > "$work/report.log" 2>&1 &
  child=$!
  wait "$child"
  status=$?
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    echo "pnr: $unit: corner report stopped at its time limit of 30 minutes (log $work/report.log)"
    return 1
  elif [ $status -ne 0 ]; then
    echo "pnr: $unit: corner report FAILED (log $work/report.log)"
    tail -n 20 "$work/report.log"
    return 1
  fi
  child=

  python3 "$syn_dir/check_layout.py" "$work" "$unit"
}

# Runs still going when the target ends are stopped with it.
declare -A running_unit=()
stop_runs() {
  local pid
  for pid in "${!running_unit[@]}"; do kill -TERM "$pid" 2>/dev/null; done
  wait
}
trap 'echo "pnr: stopped, ending ${#running_unit[@]} runs"; stop_runs; exit 1' INT TERM HUP

declare -a passed=() failed=()
used=0
while [ ${#queue[@]} -gt 0 ] || [ ${#running_unit[@]} -gt 0 ]; do
  # Start the first queued run that fits; a run larger than the whole
  # budget starts only when nothing else runs.
  started=0
  if [ ${#queue[@]} -gt 0 ] && [ ${#running_unit[@]} -lt "$jobs" ]; then
    free_now=$(available_gb)
    for i in "${!queue[@]}"; do
      unit=${queue[$i]}
      if [ ${#running_unit[@]} -eq 0 ] || \
        { [ $(( used + need[$unit] )) -le "$budget" ] && [ $(( need[$unit] + 2 )) -le "$free_now" ]; }; then
        mkdir -p "$build"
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

  # Each run is waited for by its own id, which also returns the status of
  # a run that ended while the loop was busy.
  sleep 10
  for pid in "${!running_unit[@]}"; do
    kill -0 "$pid" 2>/dev/null && continue
    wait "$pid"
    status=$?
    unit=${running_unit[$pid]}
    unset "running_unit[$pid]"
    used=$(( used - need[$unit] ))
    cat "$build/$unit.pnr.log"
    if [ $status -eq 0 ]; then
      passed+=("$unit")
      echo "pnr: $unit: passed $(date '+%H:%M:%S')"
    else
      failed+=("$unit")
      echo "pnr: $unit: FAILED with status $status $(date '+%H:%M:%S')"
    fi
  done
done

echo "pnr: ${#passed[@]} of $(( ${#passed[@]} + ${#failed[@]} )) runs passed"
for part in "${uncovered[@]}"; do
  echo "pnr: $part: FAILED, no passing layout run stands for this part (LAYOUT_UNCOVERED in syn/config.mk)"
done
[ ${#failed[@]} -eq 0 ] && [ ${#uncovered[@]} -eq 0 ] && exit 0
echo "pnr: FAILED: ${failed[*]}${failed[*]:+ }${uncovered[*]}"
exit 1
