#!/usr/bin/env bash
# Draws mutant lines for one unit and appends rows to mutants.tsv.
# Usage: [SINCE=REV] dv/mutants/draw.sh UNIT TEST_TARGET N_CONTROL N_DATA FILE...
# With SINCE, only lines added or changed since that revision are drawn.
set -euo pipefail
cd "$(dirname "$0")/../.."

unit=$1 test=$2 n_ctl=$3 n_dat=$4
shift 4
table=dv/mutants/mutants.tsv
seed_src() { yes "pk-mutants-$unit-$1" | head -c 65536; }

# Candidate lines: statements that an operator of the fixed list applies to
candidates() {
  local kind=$1
  shift
  python3 dv/mutants/operator.py --candidates "$kind" "$@"
}

pick() {
  local kind=$1 n=$2
  shift 2
  [ "$n" -gt 0 ] || return 0
  candidates "$kind" "$@" | shuf -n "$n" --random-source=<(seed_src "$kind")
}

next_id=$(( $(grep -o "^M[0-9]*" "$table" | tr -d M | sort -n | tail -1 | sed "s/^0*//" | grep . || echo 0) + 1 ))
{
  pick control "$n_ctl" "$@" | sed 's/^/control\t/'
  pick data "$n_dat" "$@" | sed 's/^/data\t/'
} | while IFS=$'\t' read -r kind loc; do
  file=${loc%%:*}
  rest=${loc#*:}
  line=${rest%%:*}
  text=${rest#*:}
  new=$(python3 dv/mutants/operator.py "$kind" "$text")
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$kind" "$file" "$line" \
    "$(echo "$text" | sed 's/^\s*//')" "$(echo "$new" | sed 's/^\s*//')" "$test" >> "$table"
  next_id=$((next_id + 1))
done
