#!/usr/bin/env bash
# Applies each mutant of mutants.tsv to a copy of the tree and runs its test; a mutant must fail it.
# Usage: dv/mutants/run.sh [ID...]
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
work=${BUILD:-build}/mutants
mkdir -p "$work"
killed=0 survived=0 broken=0

while IFS=$'\t' read -r id unit kind file line old new test; do
  [ "$id" = id ] && continue
  [[ "$id" == \#* ]] && continue
  [ $# -gt 0 ] && [[ " $* " != *" $id "* ]] && continue
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 cp --parents -t "$copy"
  actual=$(sed -n "${line}p" "$copy/$file" | sed 's/^\s*//')
  if [ "$actual" != "$old" ]; then
    echo "$id: line $file:$line no longer holds the drawn text"
    broken=$((broken + 1))
    continue
  fi
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY
  (cd "$copy" && timeout 900 make --no-print-directory "$test" > "$root/$work/$id.log" 2>&1)
  status=$?
  if [ "$status" -eq 0 ]; then
    echo "$id $unit $kind SURVIVED ($test)"
    survived=$((survived + 1))
  elif [ "$status" -eq 124 ] || grep -qE "Exiting due to|No such file|command not found" "$work/$id.log"; then
    echo "$id $unit $kind BUILD ERROR or TIME-OUT, not a kill ($test)"
    broken=$((broken + 1))
  elif grep -qE "[0-9]+ passed, [1-9][0-9]* failed|Assertion failed|watchdog|FAIL" "$work/$id.log"; then
    echo "$id $unit $kind killed ($test)"
    killed=$((killed + 1))
  else
    echo "$id $unit $kind NO VERDICT, see $work/$id.log"
    broken=$((broken + 1))
  fi
  rm -rf "$copy/build"
done < dv/mutants/mutants.tsv

echo "mutants: $killed killed, $survived survived, $broken not run"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
