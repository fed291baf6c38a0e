#!/usr/bin/env bash
# Builds every testbench with line and branch coverage, runs every test, and reports the RTL's figures
# and the testbench's cover points. Usage: run.sh [out [jobs [name...]]]. Names (unit_cmd, smoke,
# smoke_enterprise) pick runs from the full list, to look into one; the figures then cover those only.
set -uo pipefail
out=${1:-build/coverage}
jobs=${2:-4}
shift $(($# < 2 ? $# : 2))
picked=("$@")
# The corrupted random runs are scaled to this share of their commands (percent)
command_pct=${COVERAGE_COMMAND_PCT:-25}
mkdir -p "$out/obj" "$out/dat" "$out/log"
out=$(cd "$out" && pwd)
command -v verilator > /dev/null || { echo "coverage: verilator not found"; exit 1; }
rm -f "$out"/dat/*.dat

# Testbenches: name, file list, top module. The top-level ones come first, because they take longest
# to build, and carry the cover points.
benches="$out/benches.txt"
echo "top_client dv/tb/tb.f tb_top" > "$benches"
echo "top_enterprise dv/tb/tb_enterprise.f tb_top" >> "$benches"
for tbf in dv/unit/*/tb.f; do
  unit=$(basename "$(dirname "$tbf")")
  echo "unit_$unit $tbf tb_$unit" >> "$benches"
  [ -f "dv/unit/$unit/tb_enterprise.f" ] && echo "unit_${unit}_enterprise dv/unit/$unit/tb_enterprise.f tb_$unit" >> "$benches"
done

# Runs: name, seed, bench, plusargs; unit testbenches on seeds 1 and 2 as in make test
runs="$out/runs.txt"
: > "$runs"
while read -r name _ _; do
  case "$name" in
    unit_*_enterprise) echo "$name 1 $name -" >> "$runs" ;;
    unit_*) echo "$name 1 $name -" >> "$runs"; echo "$name 2 $name -" >> "$runs" ;;
  esac
done < "$benches"
grep -v '^\s*#' dv/tests/list.txt | grep -v '^\s*$' | while read -r name seed builds extra; do
  # xargs -L joins a line that ends in a blank with the next, so none may
  plus="+test=$name +command_pct=$command_pct${extra:+ $extra}"
  case "$builds" in client|both) echo "$name $seed top_client $plus" >> "$runs" ;; esac
  case "$builds" in enterprise|both) echo "${name}_enterprise $seed top_enterprise $plus" >> "$runs" ;; esac
done
if [ ${#picked[@]} -ne 0 ]; then
  mv "$runs" "$out/runs_all.txt"
  for name in "${picked[@]}"; do
    grep -E "^$name " "$out/runs_all.txt" >> "$runs" || { echo "coverage: no run named $name"; exit 1; }
  done
  awk '{print $3}' "$runs" | sort -u > "$out/picked_benches.txt"
  grep -F -w -f "$out/picked_benches.txt" "$benches" > "$out/benches_picked.txt"
  mv "$out/benches_picked.txt" "$benches"
fi

build_one() {
  local name=$1 flist=$2 top=$3
  # Verilator splits a bench's C++ into as many files as it has compile jobs. A single file of the
  # top-level or DMA benches takes 7 to 13 minutes of CPU, so every bench compiles in parallel.
  local user=() make_jobs=2
  [[ $name == top_* ]] && user=(--coverage-user) && make_jobs=$jobs
  # COVERAGE_REUSE keeps a bench built earlier in the same folder
  if [ -n "${COVERAGE_REUSE:-}" ] && [ -x "$out/obj/$name/sim" ]; then
    echo "BUILT $name"
    return
  fi
  local rc TIMEFORMAT="%R %U %S $name"
  { time verilator --binary --timing --assert --coverage-line "${user[@]}" -Wno-fatal -Wno-lint -Wno-style \
      --top-module "$top" -f "$flist" -Mdir "$out/obj/$name" -o sim -j "$make_jobs" \
      > "$out/log/build_$name.log" 2>&1; } 2>> "$out/build_times.txt"
  rc=$?
  if [ $rc -eq 0 ]; then
    echo "BUILT $name"
  else
    echo "BUILD-FAILED $name"
  fi
}
export -f build_one
export out jobs

start=$(date +%s)
rm -f "$out/build_times.txt"
xargs -P "$jobs" -L 1 bash -c 'build_one "$@"' _ < "$benches" | sort > "$out/builds.txt"
built=$(date +%s)

run_one() {
  local name=$1 seed=$2 bench=$3
  shift 3
  local plus="$*"
  [ "$plus" = - ] && plus=""
  local sim="$out/obj/$bench/sim"
  [ -x "$sim" ] || { echo "NOT-BUILT $name $seed"; return; }
  local rc TIMEFORMAT="%R %U %S $name $seed"
  # shellcheck disable=SC2086
  { time timeout 900 "$sim" +verilator+seed+"$seed" +verilator+rand+reset+2 \
      +verilator+coverage+file+"$out/dat/${name}_$seed.dat" $plus \
      > "$out/log/${name}_$seed.log" 2>&1; } 2>> "$out/times.txt"
  rc=$?
  if [ $rc -eq 0 ]; then
    echo "PASS $name $seed"
  else
    echo "FAIL $name $seed"
  fi
}
export -f run_one

# Longest runs first, by the CPU times of the last run in this folder, so that none starts last.
# Times are wall, user and system seconds of each build and run.
if [ -f "$out/times.txt" ]; then
  awk 'NR == FNR { t[$4 " " $5] = $2 + $3; next } { k = $1 " " $2; print ((k in t) ? t[k] : 100000), $0 }' \
    "$out/times.txt" "$runs" |
    sort -s -k1,1nr | cut -d' ' -f2- > "$out/runs_sorted.txt"
  mv "$out/times.txt" "$out/times_last.txt"
else
  cp "$runs" "$out/runs_sorted.txt"
fi
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$out/runs_sorted.txt" | sort > "$out/results.txt"
cpu() { awk '{ s += $2 + $3 } END { printf "%d", s }' "$1" 2> /dev/null || echo 0; }
echo "coverage: on $jobs jobs, builds $((built - start)) s ($(cpu "$out/build_times.txt") s of CPU)," \
  "runs $(($(date +%s) - built)) s ($(cpu "$out/times.txt") s of CPU)"

shopt -s nullglob
python3 dv/coverage/report.py --exclusions dv/coverage/exclusions.txt \
  --builds "$out/builds.txt" --results "$out/results.txt" \
  --known dv/tests/known_failures.txt dv/coverage/known_failures.txt --report "$out/report.txt" "$out"/dat/*.dat
