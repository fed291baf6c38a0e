#!/usr/bin/env bash
# Builds every testbench with line and branch coverage, runs every test, and reports the RTL's figures
set -uo pipefail
out=${1:-build/coverage}
jobs=${2:-4}
mkdir -p "$out/obj" "$out/dat" "$out/log"
out=$(cd "$out" && pwd)
command -v verilator > /dev/null || { echo "coverage: verilator not found"; exit 1; }

# Testbenches: name, file list, top module
benches="$out/benches.txt"
: > "$benches"
for tbf in dv/unit/*/tb.f; do
  unit=$(basename "$(dirname "$tbf")")
  echo "unit_$unit $tbf tb_$unit" >> "$benches"
  [ -f "dv/unit/$unit/tb_enterprise.f" ] && echo "unit_${unit}_enterprise dv/unit/$unit/tb_enterprise.f tb_$unit" >> "$benches"
done
echo "top_client dv/tb/tb.f tb_top" >> "$benches"
echo "top_enterprise dv/tb/tb_enterprise.f tb_top" >> "$benches"

build_one() {
  local name=$1 flist=$2 top=$3
  # COVERAGE_REUSE keeps a bench built earlier in the same folder
  if [ -n "${COVERAGE_REUSE:-}" ] && [ -x "$out/obj/$name/sim" ]; then
    echo "BUILT $name"
    return
  fi
  if verilator --binary --timing --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style \
      --top-module "$top" -f "$flist" -Mdir "$out/obj/$name" -o sim -j 1 \
      > "$out/log/build_$name.log" 2>&1; then
    echo "BUILT $name"
  else
    echo "BUILD-FAILED $name"
  fi
}
export -f build_one
export out

xargs -P "$jobs" -L 1 bash -c 'build_one "$@"' _ < "$benches" | sort > "$out/builds.txt"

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
  case "$builds" in client|both) echo "$name $seed top_client +test=$name${extra:+ $extra}" >> "$runs" ;; esac
  case "$builds" in enterprise|both) echo "${name}_enterprise $seed top_enterprise +test=$name${extra:+ $extra}" >> "$runs" ;; esac
done

run_one() {
  local name=$1 seed=$2 bench=$3
  shift 3
  local plus="$*"
  [ "$plus" = - ] && plus=""
  local sim="$out/obj/$bench/sim"
  [ -x "$sim" ] || { echo "NOT-BUILT $name $seed"; return; }
  # shellcheck disable=SC2086
  if timeout 900 "$sim" +verilator+seed+"$seed" +verilator+rand+reset+2 \
      +verilator+coverage+file+"$out/dat/${name}_$seed.dat" $plus \
      > "$out/log/${name}_$seed.log" 2>&1; then
    echo "PASS $name $seed"
  else
    echo "FAIL $name $seed"
  fi
}
export -f run_one

xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$runs" | sort > "$out/results.txt"

python3 dv/coverage/report.py --exclusions dv/coverage/exclusions.txt \
  --builds "$out/builds.txt" --results "$out/results.txt" \
  --known dv/tests/known_failures.txt dv/coverage/known_failures.txt --report "$out/report.txt" "$out"/dat/*.dat
