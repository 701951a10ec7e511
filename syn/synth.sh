#!/usr/bin/env bash
set -euo pipefail

build=$(realpath -m "$1")
shift
units=("$@")
[ ${#units[@]} -gt 0 ] || units=(fth_frz fth_llr fth_csr fth_dma fth_srch fth_path fth_crc fth_enc fth_rm fth_ras fth_pe fth_top)
syn_dir=$(cd "$(dirname "$0")" && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
mkdir -p "$build"

# PRE-PLACEMENT TIMING SCRIPT
cat > "$build/report.tcl" <<'EOF'
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Reset fans out unbuffered until placement, so its paths are left to the
# placed design and only the remaining data paths are timed here.
set_false_path -from [get_ports i_rst_n]

# AREA
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}

# WORST SETUP PATH AT THE SLOW CORNER
set worst [lindex [find_timing_paths -path_delay max -corner WC -group_path_count 1 -sort_by_slack] 0]
if {$worst eq ""} { error "no constrained path" }
set slack [$worst slack]
set pins [lreverse [[$worst path] pins]]
# A path launched by a register lists the clock port first in a
# hierarchical netlist, so the ends are taken from the path end itself.
set start [get_property $worst startpoint]
set end [get_property $worst endpoint]
set stages {}
foreach pin $pins {
  set inst [$pin instance]
  if {$inst eq [sta::top_instance] || $inst eq [$start instance] || $inst eq [$end instance]} continue
  if {[lsearch -exact $stages [get_full_name $inst]] < 0} { lappend stages [get_full_name $inst] }
}
# A new path search frees the path ends of the previous one, so the
# failing ends are written out before report_checks searches again.
set failing_paths [find_timing_paths -path_delay max -corner WC -slack_max 0 -group_path_count 1000000]
set failing [llength $failing_paths]
set listing [open $::env(REPORTS_DIR)/pre_place_failing.txt w]
foreach path_end $failing_paths {
  puts $listing [format "%.3f %s %s" [expr {[$path_end slack] * 1e9}] \
    [get_full_name [get_property $path_end startpoint]] [get_full_name [get_property $path_end endpoint]]]
}
close $listing

# ENDS UNDER THE MARGIN
# Placement adds wire delay and buffers, so every end with less than the
# margin left before placement is listed as well, worst first.
set margin_ns 0.3
set margin_paths [find_timing_paths -path_delay max -corner WC -sort_by_slack \
  -slack_max [sta::time_sta_ui [expr {$margin_ns * 1e-9}]] -group_path_count 1000000]
set margin_ends [llength $margin_paths]
set listing [open $::env(REPORTS_DIR)/pre_place_margin.txt w]
foreach path_end $margin_paths {
  puts $listing [format "%.3f %s %s" [expr {[$path_end slack] * 1e9}] \
    [get_full_name [get_property $path_end startpoint]] [get_full_name [get_property $path_end endpoint]]]
}
close $listing

report_checks -path_delay max -corner WC -group_path_count 10 -fields {fanout cap slew} \
  > $::env(REPORTS_DIR)/pre_place_timing.rpt

puts "REPORT cells $cells"
puts [format "REPORT area %.1f %.1f" [expr {$cell_area + $macro_area}] $cell_area]
puts "REPORT macros $macros"
puts [format "REPORT slack %.3f" [expr {$slack * 1e9}]]
puts "REPORT failing $failing"
puts [format "REPORT margin %.3f %d" $margin_ns $margin_ends]
puts "REPORT start [get_full_name $start]"
puts "REPORT end [get_full_name $end]"
puts "REPORT depth [llength $stages]"
EOF

# Prints a variable of syn/config.mk for one unit
config_value() {
  env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS make --no-print-directory -s -f "$syn_dir/config.mk" \
    -f <(printf 'print-value:\n\t@echo $(%s)\n' "$2") DESIGN="$1" print-value
}

netlist_of() {
  echo "$build/$1/results/asap7/$1/base/1_2_yosys.v"
}

fail=0
for unit in "${units[@]}"; do
  work=$build/$unit
  rm -rf "$work"
  mkdir -p "$work"
  flow=(env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS make -f "$flow_home/Makefile"
    DESIGN_CONFIG="$syn_dir/config.mk" DESIGN="$unit" WORK_HOME="$work" NUM_CORES=3)

  # PARTS
  # A part (an engine in fth_top) is a black box here and its own netlist,
  # from an earlier run in this build folder, is joined to the unit's before
  # timing. The part's sources must not be newer than that netlist.
  parts=$(config_value "$unit" "${unit}_PARTS")
  # SYNTHESIS
  started=$SECONDS
  status=0
  if [ -z "$parts" ]; then
    timeout 150m "${flow[@]}" synth > "$work/synth.log" 2>&1 || status=$?
  else
    shell=$work/shell
    shell_netlist=$shell/results/asap7/$unit/base/1_2_yosys.v
    timeout 150m "${flow[@]/#WORK_HOME=*/WORK_HOME=$shell}" "$shell_netlist" \
      > "$work/synth.log" 2>&1 || status=$?

    # The shell needs no part netlist, so a part run may go on beside it.
    # SYNTH_PART_WAIT gives it that many minutes more to finish its
    # synthesis, which writes the database after the netlist.
    netlists=()
    stale=0
    for part in $parts; do
      [ $status -eq 0 ] || break
      netlist=$(netlist_of "$part")
      waited=0
      while [ ! -f "${netlist%/*}/1_synth.odb" ] && [ $waited -lt "${SYNTH_PART_WAIT:-0}" ]; do
        sleep 60
        waited=$((waited + 1))
      done
      if [ ! -f "$netlist" ]; then
        echo "synth: $unit: no netlist of $part in $build, synthesize $part first"
        stale=1
      elif [ -n "$(find $(config_value "$part" VERILOG_FILES) -newer "$netlist" | head -n 1)" ]; then
        echo "synth: $unit: the netlist of $part is older than its sources, synthesize $part again"
        stale=1
      fi
      netlists+=("$netlist")
    done
    if [ $stale -eq 1 ]; then
      fail=1
      continue
    fi

    # OpenSTA reads no parameter list on a cell instance, so the overrides
    # that slang leaves on every black box are dropped before the join.
    for part in $parts; do
      [ $status -ne 0 ] || PART=$part perl -0pi -e \
        's/\b\Q$ENV{PART}\E #\(.*?\n\s*\) (?=[\\\w])/$ENV{PART} /gs' "$shell_netlist"
    done
    flow+=(SYNTH_NETLIST_FILES="$shell_netlist ${netlists[*]}")
    [ $status -ne 0 ] || timeout 30m "${flow[@]}" synth >> "$work/synth.log" 2>&1 || status=$?
  fi
  if [ $status -eq 124 ]; then
    echo "synth: $unit: stopped at its time limit (log $work/synth.log)"
    fail=1
    continue
  elif [ $status -ne 0 ]; then
    echo "synth: $unit: flow FAILED (log $work/synth.log)"
    grep -E -m 5 "ERROR|Error" "$work/synth.log" || tail -n 20 "$work/synth.log"
    fail=1
    continue
  fi

  # TIMING
  # SYNTH_TIMING=0 keeps the netlist and skips the timing run (about 12 GB
  # for fth_top), for a netlist wanted only by the gate-level tests.
  if [ "${SYNTH_TIMING:-1}" = 0 ]; then
    echo "synth: $unit: netlist $(netlist_of "$unit")"
    echo "synth: $unit: timing SKIPPED (SYNTH_TIMING=0), no area, slack or cell figures"
    echo "synth: $unit: run time $(( (SECONDS - started) / 60 )) min $(( (SECONDS - started) % 60 )) s"
    continue
  fi
  if ! timeout 30m "${flow[@]}" run RUN_SCRIPT="$build/report.tcl" RUN_LOG_NAME_STEM=pre_place_timing \
    > "$work/timing.log" 2>&1; then
    echo "synth: $unit: timing FAILED (log $work/timing.log)"
    tail -n 20 "$work/timing.log"
    fail=1
    continue
  fi

  # REPORT PARSING
  declare -A field=()
  while read -r line; do
    if [[ $line =~ ^REPORT\ (cells|macros|failing|depth)\ ([0-9]+)$ ]] ||
      [[ $line =~ ^REPORT\ (slack)\ (-?[0-9]+\.[0-9]+)$ ]] ||
      [[ $line =~ ^REPORT\ (area)\ ([0-9]+\.[0-9]\ [0-9]+\.[0-9])$ ]] ||
      [[ $line =~ ^REPORT\ (margin)\ ([0-9]+\.[0-9]{3}\ [0-9]+)$ ]] ||
      [[ $line =~ ^REPORT\ (start|end)\ ([^[:space:]]+)$ ]]; then
      field[${BASH_REMATCH[1]}]=${BASH_REMATCH[2]}
    else
      echo "synth: $unit: unparsed report line: $line"
      fail=1
    fi
  done < <(grep '^REPORT' "$work/timing.log")
  missing=0
  for key in cells area macros slack failing margin start end depth; do
    [ -n "${field[$key]:-}" ] || { echo "synth: $unit: report has no $key"; missing=1; }
  done
  if [ $missing -eq 1 ]; then
    fail=1
    unset field
    continue
  fi
  read -r total_area cell_area <<< "${field[area]}"
  echo "synth: $unit: ${field[cells]} cells, ${field[macros]} macros," \
    "area ${total_area} um2 (${cell_area} in cells)"
  echo "synth: $unit: worst setup slack at WC ${field[slack]} ns, ${field[failing]} failing endpoints"
  echo "synth: $unit: worst path ${field[start]} -> ${field[end]}, ${field[depth]} cells deep"
  read -r margin margin_ends <<< "${field[margin]}"
  echo "synth: $unit: ${margin_ends} endpoints under ${margin} ns of slack at WC" \
    "(listed in $work/reports/asap7/$unit/base/pre_place_margin.txt)"
  echo "synth: $unit: run time $(( (SECONDS - started) / 60 )) min $(( (SECONDS - started) % 60 )) s"
  unset field
done
exit $fail
