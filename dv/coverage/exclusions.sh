#!/usr/bin/env bash
# Usage: exclusions.sh <exclusions> <out.vlt> <summary>
set -euo pipefail

list=$1
vlt=$2
summary=$3

# TESTBENCH AND MODEL
# They are not instrumented at all, which also keeps the builds fast.
{
  echo '`verilator_config'
  echo 'coverage_off -file "*dv/tb/*"'
  echo 'coverage_off -file "*dv/model/*"'
  echo 'coverage_off -file "*dv/formal/*"'
} > "$vlt.tmp"
: > "$summary.tmp"

# ONE ENTRY PER LINE
fail=0
lineno=0
while IFS= read -r entry || [ -n "$entry" ]; do
  lineno=$((lineno + 1))
  [[ "$entry" =~ ^[[:space:]]*(#|$) ]] && continue
  IFS='|' read -r pattern where reason <<< "$entry"
  pattern=$(echo "$pattern" | xargs)
  where=$(echo "$where" | sed -e 's/^ *//' -e 's/ *$//')
  reason=$(echo "$reason" | sed -e 's/^ *//' -e 's/ *$//')
  if [ -z "$pattern" ] || [ -z "$where" ] || [ -z "$reason" ]; then
    echo "exclusions: line $lineno: needs file, lines and reason" >&2
    fail=1
    continue
  fi

  files=$(compgen -G "$pattern" || true)
  if [ -z "$files" ]; then
    echo "exclusions: line $lineno: no file matches $pattern" >&2
    fail=1
    continue
  fi

  # Ranges of each file, as first-last pairs
  hits=0
  for file in $files; do
    case "$where" in
      all)
        ranges="1-$(wc -l < "$file")"
        ;;
      ifndef\ SYNTHESIS)
        ranges=$(awk '/^`ifndef SYNTHESIS/ && !depth { start = NR }
          start && /^`if(n)?def/ { depth++ }
          start && /^`endif/ { if (--depth == 0) { print start "-" NR; start = 0 } }' "$file")
        ;;
      function\ *)
        name=${where#function }
        ranges=$(awk -v name="$name" '!start && $0 ~ "function .*[ ]" name "[ (]" { start = NR }
          start && /endfunction/ { print start "-" NR; exit }' "$file")
        ;;
      /*/)
        regex=${where:1:${#where}-2}
        ranges=$(grep -n -E -- "$regex" "$file" | cut -d: -f1 | sed 's/.*/&-&/' || true)
        ;;
      [0-9]*)
        ranges=$where
        [[ "$ranges" == *-* ]] || ranges="$ranges-$ranges"
        ;;
      *)
        echo "exclusions: line $lineno: unknown lines field '$where'" >&2
        fail=1
        continue
        ;;
    esac
    for range in $ranges; do
      first=${range%-*}
      last=${range#*-}
      echo "coverage_off -file \"*$file\" -lines $first-$last" >> "$vlt.tmp"
      printf '%s\t%s\t%s\t%s\n' "$lineno" "$file" "$range" "$reason" >> "$summary.tmp"
      hits=$((hits + 1))
    done
  done
  if [ "$hits" -eq 0 ]; then
    echo "exclusions: line $lineno: '$where' matches nothing in $pattern" >&2
    fail=1
  fi
done < "$list"

[ "$fail" -eq 0 ] || exit 1
mv -f "$vlt.tmp" "$vlt"
mv -f "$summary.tmp" "$summary"
