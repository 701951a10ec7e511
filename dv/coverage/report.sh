#!/usr/bin/env bash
# Usage: report.sh <data folder> <report folder> <target percent> <verilator_coverage>
set -uo pipefail

data=$1
report=$2
target=$3
vcov=$4
mkdir -p "$report"
fail=0

# DATA FILES
# A run that stopped before its end leaves an empty file.
shopt -s nullglob
files=("$data"/*.dat)
if [ ${#files[@]} -eq 0 ]; then
  echo "coverage: no data in $data"
  exit 1
fi
empty=0
for f in "${files[@]}"; do
  if [ ! -s "$f" ]; then
    echo "coverage: $(basename "$f") holds no data, its run did not finish"
    empty=$((empty + 1))
  fi
done
[ "$empty" -eq 0 ] || fail=1

# MERGE
# The same RTL point sits under a different hierarchy in each testbench, and
# under a different module name in each parameter set. The hierarchy is set
# to one value and the parameter suffix is dropped, or verilator_coverage
# would count every copy as a point of its own.
rm -rf "$report/points"
mkdir -p "$report/points"
for f in "${files[@]}"; do
  [ -s "$f" ] || continue
  sed -e 's/\x01h\x02[^\x27]*/\x01h\x02rtl/' -e 's/\(\x01page\x02v_[a-z_]*\/[A-Za-z0-9_]*\)__[A-Za-z0-9_]*/\1/' \
    "$f" > "$report/points/$(basename "$f")"
done
if ! "$vcov" --write "$report/merged.dat" "$report"/points/*.dat > "$report/merge.log" 2>&1; then
  echo "coverage: merge failed"
  cat "$report/merge.log"
  exit 1
fi

# PER MODULE
"$vcov" --report hierarchy "$report/merged.dat" > "$report/hierarchy.txt" 2>&1 || {
  echo "coverage: verilator_coverage --report failed"
  cat "$report/hierarchy.txt"
  exit 1
}
rtl_units=$(grep -h -E '^(module|package) ' $(find rtl -name '*.sv' ! -path 'rtl/mem/sim/*') |
  awk '{ sub(/[;(#].*/, "", $2); print $2 }' | sort -u)
awk -v units="$rtl_units" '
  BEGIN { n = split(units, list, "\n"); for (i = 1; i <= n; i++) rtl[list[i]] = 1 }
  /^Design Unit Coverage Summary/ { on = 1; next }
  on && /^  [^ ]/ { unit = $1; next }
  function counts(text) { sub(/.*\(/, "", text); sub(/\).*/, "", text); gsub(/ /, "", text); split(text, p, "/") }
  on && unit in rtl && $1 == "line" { counts($0); lh[unit] = p[1]; lt[unit] = p[2] }
  on && unit in rtl && $1 == "branch" { counts($0); bh[unit] = p[1]; bt[unit] = p[2] }
  END { for (u in lt) print u, lh[u], lt[u], (u in bt) ? bh[u] : 0, (u in bt) ? bt[u] : 0
        for (u in bt) if (!(u in lt)) print u, 0, 0, bh[u], bt[u] }
' "$report/hierarchy.txt" | sort > "$report/modules.txt"
if [ ! -s "$report/modules.txt" ]; then
  echo "coverage: no RTL module in the Design Unit summary"
  exit 1
fi

# PER UNIT
# Modules go to the unit whose name starts theirs. The memory wrappers and
# the packages have units of their own.
unit_of='
  function unit_of(m) {
    if (m ~ /^fth_(ram|flop|secded|mem)/) return "memory wrappers"
    if (m ~ /^fth_(pkg|if_pkg|tables_pkg)$/) return "packages"
    n = split("fth_crc fth_path fth_pe fth_frz fth_llr fth_srch fth_enc fth_rm fth_ras fth_csr fth_dma fth_top", names, " ")
    for (i = 1; i <= n; i++) if (index(m, names[i]) == 1) return names[i]
    return m
  }'
pct='function pct(h, t) { return t ? sprintf("%5.1f %%", 100 * h / t) : "    -  " }'
{
  echo "Line and branch points per RTL unit"
  echo
  printf '%-18s %16s %9s %16s %9s\n' unit "lines hit/total" "" "branches hit/total" ""
  awk "$unit_of $pct"'
    { u = unit_of($1); lh[u] += $2; lt[u] += $3; bh[u] += $4; bt[u] += $5
      LH += $2; LT += $3; BH += $4; BT += $5 }
    END {
      for (u in lt) printf "%-18s %7d / %-6d %9s %7d / %-6d %9s\n", u, lh[u], lt[u], pct(lh[u], lt[u]), bh[u], bt[u], pct(bh[u], bt[u]) | "sort"
      close("sort")
      printf "%-18s %7d / %-6d %9s %7d / %-6d %9s\n", "total", LH, LT, pct(LH, LT), BH, BT, pct(BH, BT)
    }' "$report/modules.txt"
  echo
  echo "Per module"
  echo
  awk "$pct"'{ printf "%-22s %7d / %-6d %9s %7d / %-6d %9s\n", $1, $2, $3, pct($2, $3), $4, $5, pct($4, $5) }' \
    "$report/modules.txt"
  echo
  echo "RTL modules and packages without a point (structure only, or fully excluded)"
  echo
  comm -23 <(echo "$rtl_units") <(cut -d' ' -f1 "$report/modules.txt")
} > "$report/summary.txt"

# UNCOVERED BLOCKS
# Runs of consecutive RTL lines that carry an unhit point, largest first.
rm -rf "$report/annotate"
"$vcov" --annotate-all --annotate-min 1 --annotate "$report/annotate" "$report/merged.dat" > "$report/annotate.log" 2>&1 || {
  echo "coverage: verilator_coverage --annotate failed"
  cat "$report/annotate.log"
  exit 1
}
# verilator_coverage names each annotated file by its base name, which is
# unique in rtl/.
find rtl -name '*.sv' ! -path 'rtl/mem/sim/*' | sort | while read -r file; do
  annotated="$report/annotate/$(basename "$file")"
  [ -f "$annotated" ] || continue
  awk -v file="$file" '
    function flush() { if (n) print n, file ":" first "-" last, text; n = 0 }
    /^%0+ / { if (!n) { first = NR - 1; text = substr($0, 9); sub(/^ +/, "", text) } n++; last = NR - 1; next }
    /^.[0-9]/ { flush() }
    END { flush() }' "$annotated"
done | sort -k1,1nr -k2,2 > "$report/uncovered.txt"

# COVER POINTS
# Every cover property of dv/coverage, reached or not. One that is missing
# from the data was not built, and counts as not reached.
reached=0
points=0
{
  echo "Cover points"
  echo
  for src in dv/coverage/*.sv; do
    grep -n -E '^\s*c_[a-z0-9_]+\s*:\s*cover property' "$src" | while IFS=: read -r lineno label _; do
      label=$(echo "$label" | xargs)
      count=$(awk -v n="$lineno" 'NR == n + 1 && /^.[0-9]/ { print substr($0, 2, 7) + 0 }' \
        "$report/annotate/$(basename "$src")" 2> /dev/null)
      printf '%-26s %-34s %s\n' "$label" "$src:$lineno" "${count:-not built}"
    done
  done
} > "$report/cover.txt"
points=$(tail -n +3 "$report/cover.txt" | wc -l)
reached=$(tail -n +3 "$report/cover.txt" | awk '$3 ~ /^[0-9]+$/ && $3 > 0' | wc -l)

# EXCLUSIONS
if [ -f "$report/../exclusions.txt" ]; then
  cp "$report/../exclusions.txt" "$report/exclusions.txt"
fi

# VERDICT
sed -n '1,/^total/p' "$report/summary.txt"
echo
cat "$report/cover.txt"
echo
echo "Largest uncovered blocks (lines, file, first line), full list in $report/uncovered.txt"
head -n 25 "$report/uncovered.txt"
echo
read -r lines_pct branches_pct <<< "$(awk '{ lh += $2; lt += $3; bh += $4; bt += $5 }
  END { print (lt ? 100 * lh / lt : 0), (bt ? 100 * bh / bt : 0) }' "$report/modules.txt")"
verdict() {
  if awk -v v="$2" -v t="$target" 'BEGIN { exit !(v >= t) }'; then
    echo "coverage: $1 $(printf '%.1f' "$2") %, target $target %: passed"
  else
    echo "coverage: $1 $(printf '%.1f' "$2") %, target $target %: FAILED"
    return 1
  fi
}
verdict lines "$lines_pct" || fail=1
verdict branches "$branches_pct" || fail=1
if [ "$points" -gt 0 ] && [ "$reached" -eq "$points" ]; then
  echo "coverage: cover points $reached of $points reached: passed"
else
  echo "coverage: cover points $reached of $points reached: FAILED"
  fail=1
fi
exit $fail
