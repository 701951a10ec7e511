#!/usr/bin/env bash
# Applies each planted fault of srch_faults.tsv to a copy of the tree and runs make formal-srch there.
set -uo pipefail
out=${1:-build/srch_faults}
shift || true
table=dv/formal/srch_faults.tsv
limit=${FAULT_TIMEOUT:-2400}

[ -f "$table" ] || { echo "srch_faults: table $table missing"; exit 1; }
mkdir -p "$out"
root=$(pwd)
ids=("$@")
[ ${#ids[@]} -eq 0 ] && mapfile -t ids < <(cut -f1 "$table" | uniq)

for id in "${ids[@]}"; do
  copy="$out/$id"
  rm -rf "$copy" && mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$root/Makefile" "$copy/"

  # Every row of the fault must match its line exactly once
  if ! python3 - "$copy" "$id" "$table" <<'PY'; then echo "$id: not applied"; continue; fi
import sys
copy, fault, table = sys.argv[1:4]
for row in open(table):
    fid, path, old, new, _ = row.rstrip("\n").split("\t")
    if fid != fault:
        continue
    text = open(f"{copy}/{path}").read()
    if text.count(old) != 1:
        sys.exit(f"{fault}: {path} holds the line {text.count(old)} times")
    open(f"{copy}/{path}", "w").write(text.replace(old, new))
PY

  timeout "$limit" make -C "$copy" --no-print-directory formal-srch BUILD=build JOBS=${FAULT_JOBS:-2} > "$copy/formal.log" 2>&1
  rc=$?
  [ $rc -eq 124 ] && echo "$id: make formal-srch timed out"

  # First failure of each task and of each testbench run
  for t in intake groups batch cover take take_cover; do
    dir="$copy/build/formal/srch_$t"
    status=$(cut -d' ' -f1 "$dir/status" 2>/dev/null)
    what=$(grep -oE "failed assertion [^ ]* at [^ ]* step [0-9]+" "$dir/logfile.txt" 2>/dev/null |
      sed -E 's/failed assertion .*\.\\?u_check\.([a-z_]+) at .* step ([0-9]+)/\1, step \2/; s/failed assertion .*\.([a-z_]+) at .* step ([0-9]+)/\1, step \2/' |
      tr '\n' ' ')
    echo "$id: srch_$t ${status:-none} $what"
  done
  for run in 1 2; do
    log="$copy/build/formal/tb_srch_job_$run.log"
    if [ ! -f "$log" ]; then echo "$id: tb_srch_job seed $run not run"; continue; fi
    first=$(grep -m 1 -E "%Error: .*Assertion failed|^FAIL" "$log" | grep -oE "\.a_[a-z_]+|FAIL.*" | head -n 1 | sed "s/^\.//")
    if grep -qx PASS "$log" && [ -z "$first" ]; then first=passed; fi
    echo "$id: tb_srch_job seed $run ${first:-failed}"
  done
done
