#!/usr/bin/env bash
# Line and branch coverage of the RTL and the testbench's cover points, from the tests of make test.
# Usage: run.sh [out [jobs [name...]]]. Names (unit_cmd, smoke, smoke_enterprise) pick runs from the
# full list, to look into one; the figures then cover those only.
set -uo pipefail
out=${1:-build/coverage}
jobs=${2:-4}
shift $(($# < 2 ? $# : 2))
picked=("$@")

# The corrupted random runs at this share of their commands (percent)
command_pct=${COVERAGE_COMMAND_PCT:-25}
# C++ optimization of the models (see Coverage, Run time, in the verification document)
opt_top=${COVERAGE_OPT_TOP:--O1}
opt_unit=${COVERAGE_OPT_UNIT:--O0}
opt_runtime=${COVERAGE_OPT_RUNTIME:--O1}
# Unit benches whose runs take long enough at -O0 to pay for an optimized build
long_units=${COVERAGE_LONG_UNITS:-unit_arb_enterprise unit_dma}
# C++ files of a top-level bench, compiled in parallel
top_groups=${COVERAGE_TOP_GROUPS:-$((jobs < 4 ? jobs : 4))}
# Limits in CPU seconds per process, for runs and for each step of a build, so that a loaded
# machine does not fail them. The wall-clock limit, eight times as long, is only a backstop.
run_cpu=${COVERAGE_RUN_CPU:-1800}
build_cpu=${COVERAGE_BUILD_CPU:-1800}

mkdir -p "$out/obj" "$out/dat" "$out/log"
out=$(cd "$out" && pwd)
command -v verilator > /dev/null || { echo "coverage: verilator not found"; exit 1; }
rm -f "$out"/dat/*.dat "$out/build_times.txt" "$out/results.txt" "$out/builds.txt"

# Benches: name, file list, top module. The top-level ones carry the cover points.
benches="$out/benches.txt"
echo "top_enterprise dv/tb/tb_enterprise.f tb_top" > "$benches"
echo "top_client dv/tb/tb.f tb_top" >> "$benches"
for tbf in dv/unit/*/tb.f; do
  unit=$(basename "$(dirname "$tbf")")
  echo "unit_$unit $tbf tb_$unit" >> "$benches"
  [ -f "dv/unit/$unit/tb_enterprise.f" ] && echo "unit_${unit}_enterprise dv/unit/$unit/tb_enterprise.f tb_$unit" >> "$benches"
done

# Runs: name, seed, bench, plusargs; unit benches on seeds 1 and 2 as in make test
runs="$out/runs.txt"
: > "$runs"
while read -r name _ _; do
  case "$name" in
    unit_*_enterprise) echo "$name 1 $name -" >> "$runs" ;;
    unit_*) echo "$name 1 $name -" >> "$runs"; echo "$name 2 $name -" >> "$runs" ;;
  esac
done < "$benches"
grep -v '^\s*#' dv/tests/list.txt | grep -v '^\s*$' | while read -r name seed builds extra; do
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

# Longest runs first, by CPU seconds of the last run in this folder, else of a whole run kept in
# dv/coverage/run_cpu.txt. Runs found in neither go first, the random and corrupted ones and then
# those of the enterprise build, which take longest.
sources=()
[ -f dv/coverage/run_cpu.txt ] && sources+=(dv/coverage/run_cpu.txt)
if [ -f "$out/times.txt" ]; then
  mv "$out/times.txt" "$out/times_last.txt"
  sources+=("$out/times_last.txt")
fi
awk -v runs="$runs" '
  FILENAME == runs {
    k = $1 " " $2
    guess = 100000 + ($1 ~ /^(random|corrupt)/ ? 2000 : 0) + ($3 == "top_enterprise" ? 1000 : 0)
    print ((k in t) ? t[k] : guess), $0
    next
  }
  /^#/ { next }
  FILENAME ~ /run_cpu.txt$/ { t[$1 " " $2] = $3; next }
  { t[$4 " " $5] = $2 + $3 }' "${sources[@]}" "$runs" |
  sort -s -k1,1nr > "$out/runs_sorted.txt"

limited() {
  local cpu=$1
  shift
  sh -c 'ulimit -t "$0" && exec "$@"' "$cpu" timeout $((8 * cpu)) "$@"
  local rc=$?
  case $rc in
    124) echo "coverage: stopped by the wall-clock backstop of $((8 * cpu)) s" ;;
    137 | 152) echo "coverage: stopped by the CPU limit of $cpu s, or killed" ;;
  esac
  return $rc
}

# Verilator's runtime library is the same for every bench, so it is compiled once and copied into
# each bench's folder after Verilation, newer than the makefile that would rebuild it.
flags=(--timing --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style)

# Line counters in the RTL only. The report reads none of the testbench's, and those in its loops
# cost run time. Files with covergroups keep theirs, since the cover points are counted there.
tb_off="$out/testbench_coverage_off.vlt"
{
  echo '`verilator_config'
  find dv -name '*.sv' -o -name '*.svh' | sort | while read -r file; do
    grep -q covergroup "$file" || echo "coverage_off -file \"*$file\""
  done
} > "$tb_off"
build_runtime() {
  local dir="$out/obj/runtime"
  rm -rf "$dir"
  mkdir -p "$dir"
  printf 'module tnv_cov_runtime;\n  initial #1 $finish;\nendmodule\n' > "$dir/runtime.sv"
  limited "$build_cpu" verilator --cc --exe --main "${flags[@]}" --top-module tnv_cov_runtime \
    -Mdir "$dir" "$dir/runtime.sv" &&
    limited "$build_cpu" make -C "$dir" -f Vtnv_cov_runtime.mk -j "$jobs" OPT_GLOBAL="$opt_runtime" \
      verilated.o verilated_cov.o verilated_covergroup.o verilated_timing.o verilated_threads.o
}

build_one() {
  local name=$1 flist=$2 top=$3
  local dir="$out/obj/$name" user=() opt=$opt_unit groups=1
  if [[ $name == top_* ]]; then
    user=(--coverage-user)
    opt=$opt_top
    groups=$top_groups
  elif [[ " $long_units " == *" $name "* ]]; then
    opt=$opt_top
  fi
  # COVERAGE_REUSE keeps a bench built earlier in the same folder
  if [ -n "${COVERAGE_REUSE:-}" ] && [ -x "$dir/sim" ]; then
    echo "coverage: reused $dir/sim"
    return 0
  fi
  rm -f "$dir/sim"
  limited "$build_cpu" verilator --cc --exe --main "${flags[@]}" "${user[@]}" "$tb_off" --top-module "$top" -f "$flist" \
    -Mdir "$dir" -o sim --output-groups "$groups" || return 1
  cp "$out"/obj/runtime/verilated*.o "$dir/" || return 1
  limited "$build_cpu" make -C "$dir" -f "V$top.mk" -j "$((groups < jobs ? groups : jobs))" OPT_FAST="$opt" OPT_SLOW=-O0 OPT_GLOBAL="$opt_runtime" sim
}

run_one() {
  local name=$1 seed=$2 bench=$3
  shift 3
  local plus="$*"
  [ "$plus" = - ] && plus=""
  # shellcheck disable=SC2086
  limited "$run_cpu" "$out/obj/$bench/sim" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$out/dat/${name}_$seed.dat" $plus
}

# One pool of jobs for builds and runs. Every build starts first, the top-level ones before the
# units, and a bench's runs may start once it is built, so that runs fill the time the top-level
# benches take to compile. Times are wall, user and system seconds.
declare -A job_of=()
declare -A built=()
builds_left=()
while read -r line; do builds_left+=("$line"); done < "$benches"
mapfile -t runs_left < "$out/runs_sorted.txt"
running=0
start=$(date +%s)

launch() {
  local kind=$1 tag=$2 log=$3
  shift 3
  (
    TIMEFORMAT="%R %U %S $tag"
    { time "$@" > "$log" 2>&1; } 2> "$log.time"
  ) &
  job_of[$!]="$kind $tag"
  running=$((running + 1))
}

timed_runtime() {
  local TIMEFORMAT="%R %U %S runtime"
  { time build_runtime > "$out/log/build_runtime.log" 2>&1; } 2>> "$out/build_times.txt"
}
if ! timed_runtime; then
  echo "coverage: FAILED: Verilator runtime did not build, see $out/log/build_runtime.log"
  exit 1
fi

next_run() {
  # the longest queued run whose bench is built
  local i cpu name seed bench rest
  for i in "${!runs_left[@]}"; do
    read -r cpu name seed bench rest <<< "${runs_left[$i]}"
    case "${built[$bench]:-}" in
      yes)
        unset "runs_left[$i]"
        launch run "$name $seed" "$out/log/${name}_$seed.log" run_one "$name" "$seed" "$bench" $rest
        return 0 ;;
      failed)
        unset "runs_left[$i]"
        echo "NOT-BUILT $name $seed" >> "$out/results.txt"
        ;;
    esac
  done
  return 1
}

while :; do
  while [ "$running" -lt "$jobs" ]; do
    if [ ${#builds_left[@]} -ne 0 ]; then
      read -r name flist top <<< "${builds_left[0]}"
      builds_left=("${builds_left[@]:1}")
      launch build "$name" "$out/log/build_$name.log" build_one "$name" "$flist" "$top"
    elif ! next_run; then
      break
    fi
  done
  [ "$running" -eq 0 ] && break
  wait -n -p done_pid
  rc=$?
  [ -n "${done_pid:-}" ] || continue
  read -r kind tag <<< "${job_of[$done_pid]}"
  unset "job_of[$done_pid]"
  running=$((running - 1))
  if [ "$kind" = build ]; then
    log="$out/log/build_$tag.log"
    cat "$log.time" >> "$out/build_times.txt"
    if [ $rc -eq 0 ]; then
      built[$tag]=yes
      echo "BUILT $tag" >> "$out/builds.txt"
    else
      built[$tag]=failed
      echo "BUILD-FAILED $tag" >> "$out/builds.txt"
    fi
  else
    read -r name seed <<< "$tag"
    cat "$out/log/${name}_$seed.log.time" >> "$out/times.txt"
    rm -f "$out/log/${name}_$seed.log.time"
    if [ $rc -eq 0 ]; then
      echo "PASS $tag" >> "$out/results.txt"
    else
      echo "FAIL $tag" >> "$out/results.txt"
    fi
  fi
done
# Runs left in the queue had no bench
for line in "${runs_left[@]}"; do
  read -r _ name seed _ <<< "$line"
  echo "NOT-BUILT $name $seed" >> "$out/results.txt"
done

cpu() { awk '{ s += $2 + $3 } END { printf "%d", s }' "$1" 2> /dev/null || echo 0; }
echo "coverage: on $jobs jobs, $(($(date +%s) - start)) s, builds $(cpu "$out/build_times.txt") s of CPU," \
  "runs $(cpu "$out/times.txt") s of CPU"

# CPU seconds of each run, for the order of the next whole run in a fresh folder
if [ ${#picked[@]} -eq 0 ]; then
  { echo "# CPU seconds of each coverage run, written by dv/coverage/run.sh as run_cpu.txt in its folder"
    awk '{ printf "%s %s %.1f\n", $4, $5, $2 + $3 }' "$out/times.txt" | sort -k3,3nr; } > "$out/run_cpu.txt"
fi

shopt -s nullglob
sort -o "$out/builds.txt" "$out/builds.txt"
sort -o "$out/results.txt" "$out/results.txt"
python3 dv/coverage/report.py --exclusions dv/coverage/exclusions.txt \
  --builds "$out/builds.txt" --results "$out/results.txt" \
  --known dv/tests/known_failures.txt dv/coverage/known_failures.txt --report "$out/report.txt" \
  --runs "$out/runs.txt" --build-list client rtl/tnv_client.f --build-list enterprise rtl/tnv_enterprise.f \
  "$out"/dat/*.dat
