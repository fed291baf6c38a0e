#!/usr/bin/env bash
# Full corrupted runs (corrupt_pi, 20,000 commands) on the enterprise build, one per seed
set -uo pipefail
out=${1:-build/corrupt-full}
seeds=${2:-1 2 3}
jobs=${3:-2}
: "${SIM_RUN:?SIM_RUN not set, run through make}"
mkdir -p "$out"

run_seed() {
  local seed=$1
  local random=${SIM_RANDOM_STATE//SEED/$seed}
  random=${random//MODULE/tnv_enterprise_top}
  # shellcheck disable=SC2086
  if $SIM_RUN -f dv/tb/tb_enterprise.f --top tb_top $SIM_SEED "$seed" $random +test=corrupt_pi \
      > "$out/corrupt_pi_$seed.log" 2>&1; then
    echo "PASS corrupt_pi $seed"
  else
    echo "FAIL corrupt_pi $seed"
  fi
}
export -f run_seed
export out

# shellcheck disable=SC2086
printf '%s\n' $seeds | xargs -P "$jobs" -I{} bash -c 'run_seed {}' | sort > "$out/results.txt"
cat "$out/results.txt"
for seed in $seeds; do
  log="$out/corrupt_pi_$seed.log"
  echo "seed $seed:"
  grep -h "commands, .* corrupted" "$log" | sed 's/^/  /' || echo "  no summary line"
  grep -h "commands submitted" "$log" | tail -n 1 | sed 's/^/  last progress: /'
  grep -h "no completion for" "$log" | sed 's/^/  /'
  grep -h "MEASURE" "$log" | sed 's/^/  /' || echo "  no measurement"
  echo "  $(grep -c '^\[[0-9]*\] MISS' "$log") misses, each printed in $log"
done
! grep -q FAIL "$out/results.txt"
