#!/usr/bin/env bash
# Plants each fault of faults.txt in a copy of its RTL file and expects a bounded
# check of the proof's properties to fail within the given depth. The second
# argument picks the faults of one proof, or a list of fault numbers.
set -uo pipefail
out=${1:-build/formal/faults}
only=${2:-}
limit=${FORMAL_TIMEOUT:-1800}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)

caught=0
missed=0
n=0
while IFS=$'\t' read -r proof file edit depth; do
  [[ -z "$proof" || "$proof" == \#* ]] && continue
  n=$((n + 1))
  [[ -n "$only" && "$proof" != "$only" && ",$only," != *",$n,"* ]] && continue
  work="$out/$n"
  rm -rf "$work"
  mkdir -p "$work/src"
  cp "$here/$proof/$proof.sby" "$work/src/"
  cp "$here/$proof/"*.sv "$work/src/" 2> /dev/null

  # The planted copy replaces the original in the file list
  name=$(basename "$file")
  sed -e "$edit" "$root/$file" > "$work/src/$name"
  if cmp -s "$root/$file" "$work/src/$name"; then
    echo "fault $n ($proof, $file): edit does not apply"
    missed=$((missed + 1))
    continue
  fi
  sed -i -e "s#^\.\./\.\./$file\$#$name#" -e "s#^\.\./\.\./#$root/#" -e "s#^\.\./#$here/#" \
    -e "s#^mode prove#mode bmc#" -e "s#^depth .*#depth $depth#" -e "s#^abc pdr#smtbmc bitwuzla#" \
    -e "s#^bmc: depth .*#bmc: depth $depth#" \
    "$work/src/$proof.sby"

  # A proof with tasks runs its bounded task
  task=""
  grep -q '^\[tasks\]' "$work/src/$proof.sby" && task=bmc
  # shellcheck disable=SC2086
  (cd "$work/src" && timeout "$limit" sby -f "$proof.sby" $task -d "$work/run" > "$work/log" 2>&1)
  status=$(awk '{print $1}' "$work/run/status" 2>/dev/null)
  if [ "$status" = FAIL ]; then
    what=$(grep -ho "failed assertion [^ ]*" "$work/log" | head -1)
    echo "fault $n ($proof, $file, $edit): caught, $what"
    caught=$((caught + 1))
  else
    echo "fault $n ($proof, $file, $edit): MISSED (${status:-no status})"
    missed=$((missed + 1))
  fi
done < "$here/faults.txt"

echo "faults: $caught caught, $missed missed"
[ "$missed" -eq 0 ]
