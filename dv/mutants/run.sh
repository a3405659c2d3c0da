#!/usr/bin/env bash
# Applies each mutant of mutants.tsv to a copy of the tree and runs its test; a mutant must fail it.
# Usage: dv/mutants/run.sh [ID...]   (MUTANT_JOBS copies run at once)
#        dv/mutants/run.sh --one ID RESULT   (one row, as make mutants runs them)
#        dv/mutants/run.sh --summary RESULT...
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
work=${BUILD:-build}/mutants
jobs=${MUTANT_JOBS:-4}
mkdir -p "$work"

run_one() {
  local id=$1 unit=$2 kind=$3 file=$4 line=$5 old=$6 new=$7 test=$8
  local copy=$work/$id log=$work/$id.log status
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 cp --parents -t "$copy"
  # Edits above a drawn line move it, so the nearest line with the drawn text is taken.
  line=$(awk -v want="$old" -v at="$line" '{ sub(/^[ \t]+/, "") } $0 == want {
      d = NR - at; if (d < 0) d = -d; if (best == "" || d < bestd) { best = NR; bestd = d } }
      END { print best }' "$copy/$file")
  if [ -z "$line" ]; then
    echo "$id $unit $kind LINE GONE, not run ($file)"
    return
  fi
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY
  # The copy builds on its own, whatever flags the calling make was given
  (cd "$copy" && timeout 900 env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
    make --no-print-directory JOBS=1 COVERAGE=0 "$test" > "$root/$log" 2>&1)
  status=$?
  if [ "$status" -eq 0 ]; then
    echo "$id $unit $kind SURVIVED ($test)"
  elif [ "$status" -eq 124 ] || grep -qE "Exiting due to|No such file|command not found" "$log"; then
    echo "$id $unit $kind BUILD ERROR or TIME-OUT, not a kill ($test)"
  elif grep -qE "[0-9]+ passed, [1-9][0-9]* failed|Assertion failed|watchdog|FAIL" "$log"; then
    echo "$id $unit $kind killed ($test)"
  else
    echo "$id $unit $kind NO VERDICT, see $log"
  fi
  rm -rf "$copy"
}

summary() {
  local killed total
  sort "$@"
  killed=$(cat "$@" | grep -c " killed ")
  total=$(cat "$@" | grep -c .)
  echo "mutants: $killed killed of $total"
  [ "$killed" -eq "$total" ] && [ "$total" -gt 0 ]
}

rows() {
  while IFS=$'\t' read -r id unit kind file line old new test; do
    [ "$id" = id ] && continue
    [[ "$id" == \#* ]] && continue
    [ $# -gt 0 ] && [[ " $* " != *" $id "* ]] && continue
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$kind" "$file" "$line" "$old" \
      "$new" "$test"
  done < dv/mutants/mutants.tsv
}

# ONE ROW
if [ "${1:-}" = --one ]; then
  id=$2 result=$3
  row=$(rows "$id")
  [ -n "$row" ] || { echo "$id: no such mutant"; exit 1; }
  IFS=$'\t' read -r id unit kind file line old new test <<< "$row"
  run_one "$id" "$unit" "$kind" "$file" "$line" "$old" "$new" "$test" > "$result.tmp"
  mv "$result.tmp" "$result"
  cat "$result"
  exit 0
fi

# SUMMARY
if [ "${1:-}" = --summary ]; then
  shift
  summary "$@"
  exit
fi

# ALL ROWS
results=$work/results.txt
: > "$results"
while IFS=$'\t' read -r id unit kind file line old new test; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_one "$id" "$unit" "$kind" "$file" "$line" "$old" "$new" "$test" >> "$results" &
done < <(rows "$@")
wait

summary "$results"
