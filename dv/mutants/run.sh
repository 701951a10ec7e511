#!/usr/bin/env bash
# Applies each deliberate test bug of the mutant table to a copy of the tree and runs its test.
set -uo pipefail
out=${1:-build/mutants}
mode=${2:-all}
table=dv/mutants/mutants.tsv
units=dv/mutants/ci_units.txt
jobs=${MUTANT_JOBS:-4}
limit=${MUTANT_TIMEOUT:-900}

[ -f "$table" ] || { echo "mutants: table $table missing"; exit 1; }
mkdir -p "$out"
root=$(pwd)

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 waiver=$7
  local copy="$out/$id"
  rm -rf "$copy" && mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$root/Makefile" "$copy/"
  mkdir -p "$copy/build"
  if ! python3 "$root/dv/mutants/apply.py" "$copy/$file" "$line" "$old" "$new"; then
    echo "$id gone"; return
  fi
  if ! timeout "$limit" make -C "$copy" --no-print-directory build-"$test" BUILD=build > "$copy/build.log" 2>&1; then
    echo "$id nobuild"; return
  fi
  timeout "$limit" make -C "$copy" --no-print-directory test-"$test" BUILD=build > "$copy/test.log" 2>&1
  local rc=$?
  if [ $rc -eq 124 ]; then echo "$id timeout"
  elif [ $rc -ne 0 ]; then echo "$id killed"
  elif [[ $waiver == equivalent:* ]]; then prove "$id" "$copy" "$waiver"
  elif [ -n "$waiver" ]; then echo "$id waived"
  else echo "$id survived"; fi
}

# The proof compares the mutated copy with the original, which is placed in
# gold/ of the copy. A failed, undecided or timed-out proof is a survivor.
prove() {
  local id=$1 copy=$2 waiver=$3 script
  script=$(grep -o 'dv/mutants/eqy/[^ ]*\.eqy' <<< "$waiver" | head -n 1)
  mkdir -p "$copy/gold" && cp -r "$root/rtl" "$copy/gold/"
  if [ -z "$script" ] || [ ! -f "$root/$script" ]; then echo "$id noproof"; return; fi
  (cd "$copy" && timeout "$limit" eqy -f -j 2 -d eqy "$root/$script" > eqy.log 2>&1)
  local rc=$?
  if [ $rc -eq 124 ]; then echo "$id timeout"
  elif [ $rc -ne 0 ]; then echo "$id survived"
  else echo "$id proved"; fi
}
export -f run_one prove
export out root limit

: > "$out/results.txt"
# The first mutant of each test goes ahead of the others, so that the later
# builds of that test find its unchanged objects in ccache.
rows=$(tail -n +2 "$table" | while IFS= read -r row; do
  unit=$(cut -f2 <<< "$row")
  if [ "$mode" = ci ] && ! grep -qx "$unit" "$units" 2>/dev/null; then continue; fi
  printf '%s\n' "$row"
done)
{ awk -F'\t' '!seen[$8]++' <<< "$rows"; awk -F'\t' 'seen[$8]++' <<< "$rows"; } |
while IFS=$'\t' read -r id unit kind file line old new test waiver; do
  [ -n "$id" ] || continue
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test" "${waiver:--}"
done | xargs -0 -n 7 -P "$jobs" bash -c 'w=$7; [ "$w" = - ] && w=; run_one "$1" "$2" "$3" "$4" "$5" "$6" "$w"' _ >> "$out/results.txt"

sort "$out/results.txt"
total=$(grep -c . "$out/results.txt")
killed=$(grep -c -E ' killed$' "$out/results.txt")
waived=$(grep -c -E ' waived$' "$out/results.txt")
proved=$(grep -c -E ' proved$' "$out/results.txt")
bad=$((total - killed - waived - proved))
echo "mutants: $total run, $killed killed, $proved proved equivalent, $waived waived, $bad survived, timed out, did not build or lost their line"
[ "$total" -gt 0 ] || { echo "mutants: no mutant ran"; exit 1; }
echo "$((killed + waived + proved)) passed, $bad failed"
[ "$bad" -eq 0 ]
