#!/usr/bin/env bash
# Applies each deliberate test bug of table.tsv to a copy of the tree and runs the named
# test, which must fail by its own checks or its cycle watchdog
set -uo pipefail
out=${1:-build/planted}
jobs=${2:-2}
: "${SIM_RUN:?SIM_RUN not set, run through make}"
: "${SIM_BUILD_ERROR:?SIM_BUILD_ERROR not set, run through make}"
table=${PLANTED_TABLE:-dv/planted/table.tsv}
mkdir -p "$out"

run_row() {
  local id=$1 file=$2 edit=$3 test=$4
  local dir="$out/$id"
  rm -rf "$dir"; mkdir -p "$dir"
  cp -r rtl dv "$dir/"
  sed -i -e "$edit" "$dir/$file"
  if cmp -s "$file" "$dir/$file"; then
    echo "GONE $id"
    return
  fi
  local flist=dv/tb/tb.f top=tb_top name=$test plus verdict
  case "$test" in
    unit_*) name=${test#unit_}; flist=dv/unit/$name/tb.f; top=tb_$name ;;
    *_enterprise) flist=dv/tb/tb_enterprise.f; name=${test%_enterprise} ;;
  esac
  plus="+test=$name"
  verdict="^tb_top $name: [0-9]+ passed, [1-9][0-9]* failed"
  if [ "$top" != tb_top ]; then
    plus=""
    verdict="^$top: [0-9]+ passed, [1-9][0-9]* failed"
  fi
  # shellcheck disable=SC2086
  (cd "$dir" && timeout 900 $SIM_RUN -f "$flist" --top "$top" $SIM_SEED 1 $plus > run.log 2>&1)
  local rc=$?
  if [ $rc -eq 124 ]; then
    echo "TIMEOUT $id"
  elif [ $rc -ne 0 ] && grep -qE "$SIM_BUILD_ERROR" "$dir/run.log"; then
    echo "NOBUILD $id"
  elif grep -qF "no test named $name" "$dir/run.log"; then
    # The testbench fails a name it does not know, which is no catch
    echo "NOTEST $id"
  elif grep -qE "$verdict" "$dir/run.log"; then
    echo "KILLED $id"
  elif [ $rc -ne 0 ]; then
    echo "CRASHED $id"
  else
    echo "SURVIVED $id"
  fi
}
export -f run_row
export out

tail -n +2 "$table" | while IFS=$'\t' read -r id file edit test _; do
  printf '%s\0%s\0%s\0%s\0' "$id" "$file" "$edit" "$test"
done | xargs -0 -n 4 -P "$jobs" bash -c 'run_row "$@"' _ | sort > "$out/results.txt"

rows=$(($(wc -l < "$table") - 1))
killed=$(grep -c '^KILLED ' "$out/results.txt")
while read -r verdict id; do
  [ "$verdict" = KILLED ] || echo "$verdict: $id, log $out/$id/run.log"
done < "$out/results.txt"
echo "planted: $killed of $rows killed"
[ "$killed" -eq "$rows" ]
