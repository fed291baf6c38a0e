#!/usr/bin/env bash
# Full corrupted runs (corrupt_pi, 20,000 commands) on the enterprise build, one per seed
set -uo pipefail
out=${1:-build/corrupt-full}
seeds=${2:-1 2 3}
jobs=${3:-2}
# A run that has not ended after this many seconds fails
limit=${CORRUPT_TIMEOUT:-7200}
: "${SIM_RUN:?SIM_RUN not set, run through make}"
mkdir -p "$out"

run_seed() {
  local seed=$1
  local random=${SIM_RANDOM_STATE//SEED/$seed}
  random=${random//MODULE/tnv_enterprise_top}
  # shellcheck disable=SC2086
  timeout "$limit" $SIM_RUN -f dv/tb/tb_enterprise.f --top tb_top $SIM_SEED "$seed" $random +test=corrupt_pi \
    > "$out/corrupt_pi_$seed.log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ]; then
    echo "PASS corrupt_pi $seed"
  elif [ $rc -eq 124 ]; then
    echo "FAIL corrupt_pi $seed (timed out after $limit s)"
  else
    echo "FAIL corrupt_pi $seed"
  fi
}
export -f run_seed
export out limit

# shellcheck disable=SC2086
printf '%s\n' $seeds | xargs -P "$jobs" -I{} bash -c 'run_seed {}' | sort > "$out/results.txt"
cat "$out/results.txt"
for seed in $seeds; do
  log="$out/corrupt_pi_$seed.log"
  echo "seed $seed:"
  grep -h "commands, .* corrupted" "$log" | sed 's/^/  /' || echo "  no summary line"
  grep -h "host error beats" "$log" | sed 's/^/  /'
  grep -h "commands submitted" "$log" | tail -n 1 | sed 's/^/  last progress: /'
  grep -h -A3 "\] STALL:" "$log" | sed 's/^/  /'
  grep -h "MEASURE" "$log" | sed 's/^/  /' || echo "  no measurement"
  echo "  $(grep -c '^\[[0-9]*\] MISS' "$log") misses, each printed in the log, by command, fault and format:"
  grep -ho '\] MISS [^#]*' "$log" | sed -E 's/^\] MISS //; s/@[0-9]+//; s#^([^/]*/[^/]*/[a-z]+[0-9]+\+[0-9]+/t[0-9]).*#\1#' |
    sort | uniq -c | sort -rn | sed 's/^/    /'
  echo "  $(grep -c '^\[[0-9]*\] ERROR' "$log") errors printed (the first 40 of each run)"
  grep -h "^tb_top " "$log" | sed 's/^/  /' || echo "  no closing line"
done
! grep -q FAIL "$out/results.txt"
