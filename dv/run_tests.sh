#!/usr/bin/env bash
# Runs every unit testbench and top-level test; known failures are reported but do not fail the run.
# Usage: run_tests.sh [out [jobs [name...]]]. Names (unit_cmd, reset_inflight, reset_inflight_enterprise)
# pick runs from the full list; a name that matches no run fails.
set -uo pipefail
out=${1:-build/test}
jobs=${2:-4}
shift $(($# < 2 ? $# : 2))
picked=("$@")
: "${SIM_RUN:?SIM_RUN not set, run through make}"
mkdir -p "$out"

list="$out/tests.txt"
: > "$list"
for tbf in dv/unit/*/tb.f; do
  [ -e "$tbf" ] || continue
  unit=$(basename "$(dirname "$tbf")")
  # The module started from a random state; a testbench whose device is not
  # tnv_<unit> names it in its folder's dut file
  dut=tnv_$unit
  [ -f "dv/unit/$unit/dut" ] && dut=$(cat "dv/unit/$unit/dut")
  for seed in 1 2; do
    echo "unit_$unit $seed $tbf tb_$unit $dut -" >> "$list"
  done
  # Enterprise variant of a unit testbench
  if [ -f "dv/unit/$unit/tb_enterprise.f" ]; then
    echo "unit_${unit}_enterprise 1 dv/unit/$unit/tb_enterprise.f tb_$unit $dut -" >> "$list"
  fi
done
# Top-level tests: name, seed, builds (client, enterprise or both), plusargs.
# A run on the enterprise build is named with the suffix _enterprise.
if [ -f dv/tests/list.txt ]; then
  grep -v '^\s*#' dv/tests/list.txt | grep -v '^\s*$' | while read -r name seed builds extra; do
    case "$builds" in
      client|both) echo "$name $seed dv/tb/tb.f tb_top tnv_client_top ${extra:--}" >> "$list" ;;
    esac
    case "$builds" in
      enterprise|both)
        echo "${name}_enterprise $seed dv/tb/tb_enterprise.f tb_top tnv_enterprise_top ${extra:--}" >> "$list" ;;
    esac
    case "$builds" in
      client|enterprise|both) ;;
      *) echo "test: dv/tests/list.txt: $name has no build column (client, enterprise or both)"; exit 1 ;;
    esac
  done || exit 1
fi
# Only the named runs, every seed of each
if [ ${#picked[@]} -ne 0 ]; then
  all="$out/tests_all.txt"
  mv "$list" "$all"
  for name in "${picked[@]}"; do
    if ! grep -E "^$name " "$all" >> "$list"; then
      echo "test: no run named $name"
      exit 1
    fi
  done
fi
total=$(wc -l < "$list")
if [ "$total" -eq 0 ]; then
  echo "test: no test found"
  exit 1
fi

# Each run is limited in CPU seconds rather than wall seconds, because make ci
# runs its checks side by side and a loaded machine stretches wall time
cpu_limit=${TEST_CPU_LIMIT:-900}

run_one() {
  local name=$1 seed=$2 flist=$3 top=$4 module=$5
  shift 5
  local extra="$*"
  [ "$extra" = - ] && extra=""
  local log="$out/${name}_${seed}.log"
  local random=${SIM_RANDOM_STATE//SEED/$seed}
  random=${random//MODULE/$module}
  local plus=""
  [ "$top" = tb_top ] && plus="+test=${name%_enterprise} $extra"
  local rc TIMEFORMAT="%R %U %S $name $seed"
  # shellcheck disable=SC2086
  { time sh -c 'ulimit -t "$0" && exec "$@"' "$cpu_limit" timeout $((cpu_limit * 8)) $SIM_RUN -f "$flist" \
      --top "$top" $SIM_SEED "$seed" $random $plus > "$log" 2>&1; } 2>> "$out/times.txt"
  rc=$?
  if [ $rc -eq 0 ]; then
    echo "PASS $name $seed"
  else
    [ $rc -eq 152 ] || [ $rc -eq 137 ] && echo "test: stopped at the limit of $cpu_limit CPU seconds" >> "$log"
    [ $rc -eq 124 ] && echo "test: stopped at the wall-clock backstop" >> "$log"
    echo "FAIL $name $seed"
  fi
}
export -f run_one
export out cpu_limit

# Longest runs first, so that none starts last. The CPU times of an earlier
# run in the same folder give the order; without them the enterprise top-level
# runs go first, as they take about three times as long as the client ones.
if [ -f "$out/times.txt" ]; then
  mv "$out/times.txt" "$out/times_last.txt"
  awk 'FILENAME == ARGV[1] { t[$4 " " $5] = $2 + $3; next } { k = $1 " " $2; print ((k in t) ? t[k] : 100000), $0 }' \
    "$out/times_last.txt" "$list" | sort -s -k1,1nr | cut -d' ' -f2- > "$out/tests_sorted.txt"
else
  { grep -E '^[^ ]+_enterprise ' "$list" | grep -v '^unit_'; grep -vE '^[^ ]+_enterprise ' "$list" | grep -v '^unit_'
    grep '^unit_' "$list"; } > "$out/tests_sorted.txt"
fi
rm -f "$out/times.txt"

xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$out/tests_sorted.txt" | sort > "$out/results.txt"
echo "test: $(wc -l < "$out/results.txt") runs on $jobs jobs, $(awk '{ s += $2 + $3 } END { printf "%d", s }' \
  "$out/times.txt") s of CPU"

known=dv/tests/known_failures.txt
passed=0; failed=0; known_failed=0; fixed=0
while read -r verdict name seed; do
  is_known=0
  if [ -f "$known" ] && grep -qE "^$name( |$)" "$known"; then is_known=1; fi
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    [ $is_known -eq 1 ] && { echo "now passes, remove from known failures: $name $seed"; fixed=$((fixed + 1)); }
  elif [ $is_known -eq 1 ]; then
    known_failed=$((known_failed + 1))
    echo "known failure: $name $seed (see doc/known_issues.rst)"
  else
    failed=$((failed + 1))
    echo "FAILED: $name $seed, log $out/${name}_${seed}.log"
    tail -n 20 "$out/${name}_${seed}.log" | sed 's/^/    /'
  fi
done < "$out/results.txt"

grep -h "MEASURE" "$out"/*.log 2>/dev/null | sort -u || true
echo "known failures: $known_failed"
echo "test: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
