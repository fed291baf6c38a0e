#!/usr/bin/env bash
# Applies each mutant of an active unit to a copy of the tree and runs its test; every one must be killed
set -uo pipefail
out=${1:-build/mutants}
jobs=${2:-4}
: "${SIM_RUN:?SIM_RUN not set, run through make}"
table=dv/mutants/table.tsv
active=dv/mutants/active_units.txt
mkdir -p "$out"

if [ ! -s "$active" ]; then
  echo "mutants: no unit is active yet"
  echo "mutants: 0 passed, 0 failed"
  exit 0
fi

run_mutant() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local dir="$out/$id"
  rm -rf "$dir"; mkdir -p "$dir"
  cp -r rtl dv "$dir/"
  if ! python3 dv/mutants/apply.py "$dir/$file" "$line" "$old" "$new"; then
    echo "GONE $id"
    return
  fi
  local flist top plus=""
  case "$test" in
    unit_*) flist="dv/unit/${test#unit_}/tb.f"; top="tb_${test#unit_}" ;;
    *) flist="dv/tb/tb.f"; top="tb_top"; plus="+test=$test" ;;
  esac
  # shellcheck disable=SC2086
  # A CPU limit rather than a wall-clock one, as make ci runs its checks side by side
  (cd "$dir" && ulimit -t 900 && exec timeout 7200 $SIM_RUN -f "$flist" --top "$top" $SIM_SEED 1 $plus > run.log 2>&1)
  local rc=$?
  if [ $rc -eq 124 ] || [ $rc -eq 137 ] || [ $rc -eq 152 ]; then
    echo "TIMEOUT $id"
  elif [ $rc -ne 0 ] && grep -qE "$SIM_BUILD_ERROR" "$dir/run.log"; then
    echo "NOBUILD $id"
  elif [ $rc -ne 0 ]; then
    echo "KILLED $id"
  else
    echo "SURVIVED $id"
  fi
}
export -f run_mutant
export out

tail -n +2 "$table" | while IFS=$'\t' read -r id unit file line class old new test; do
  grep -qx "$unit" "$active" && printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 7 -P "$jobs" bash -c 'run_mutant "$@"' _ | sort > "$out/results.txt"

expected=$(tail -n +2 "$table" | cut -f2 | grep -cxFf "$active")
ran=$(wc -l < "$out/results.txt")
killed=0; bad=0
if [ "$ran" -ne "$expected" ]; then
  echo "mutants: $ran results for $expected rows"
  bad=$((bad + expected - ran))
fi
while read -r verdict id; do
  if [ "$verdict" = KILLED ]; then
    killed=$((killed + 1))
  elif [ "$verdict" = SURVIVED ] && grep -qE "^$id\b" dv/mutants/known_survivors.txt 2>/dev/null; then
    echo "known survivor: $id (see doc/known_issues.rst)"
  else
    bad=$((bad + 1))
    echo "$verdict: $id"
  fi
done < "$out/results.txt"
echo "mutants: $killed passed, $bad failed"
[ "$bad" -eq 0 ]
