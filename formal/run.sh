#!/usr/bin/env bash
# Runs every formal proof; a failed, undecided or missing proof fails the run unless it is listed as known.
# Names after the output folder pick runs (proof names, or sim_<top>_<test> as the results print them).
set -uo pipefail
out=${1:-build/formal}
shift $(($# > 0 ? 1 : 0))
picked=" $* "
# Each process of a run is stopped after FORMAL_TIMEOUT CPU seconds, so that
# the limit holds whatever else shares the machine, and the whole run after
# four times that in wall-clock seconds
limit=${FORMAL_TIMEOUT:-1800}
backstop=$((limit * 4))
# Half the cores, and at least two, so that a small machine does not leave a
# core idle behind the longest proof
cores=$(nproc)
jobs=${FORMAL_JOBS:-$((cores / 2 > 2 ? cores / 2 : 2))}
[ "$jobs" -ge 1 ] || jobs=1
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)
command -v sby > /dev/null || { echo "formal: sby not found"; echo "formal: 0 passed, 1 failed"; exit 1; }

# name, folder, .sby file, task (- for none), what a pass means. The longest
# runs go first, so that they start together. The queue context proofs run as
# one task for each group of properties (see README.rst).
proofs=(
  "cpl_cover cpl cpl cover cover"
  "rst_bmc rst rst bmc bounded check to depth 48"
  "cpl_live cpl cpl live induction"
  "cpl_live_cover cpl cpl live_cover cover"
  "cpl_lane cpl cpl lane induction"
  "cpl_lane_cover cpl cpl lane_cover cover"
  "be4_cover be be4_cover - cover"
)
for size in qctx3 qctx; do
  for group in budget stage12 stage3 inflight next rest match model result pend ctx; do
    proofs+=("${size}_$group qctx $size $group induction, $group group")
  done
done
proofs+=(
  "be_cover be be_cover - cover"
  "cpl_prove cpl cpl prove induction"
  "be4 be be4 - induction"
  "be be be - induction"
  "tags tags tags - induction"
  "rst_prove rst rst prove induction"
  "rst_cover rst rst cover cover"
)

# The same properties as concurrent assertions in the simulator: file list,
# top, seed, test and, for a random start state, the module it applies to.
# The reset runs hold the top-level testbench's own check of the host gate.
# The coalescing state RAM is not reset, so the MSI-X tests start from a
# random state as make test runs them.
checked=(
  "formal/sim/be.f tb_be_checked 1"
  "formal/sim/cmd.f tb_cmd_checked 1"
  "formal/sim/top.f tb_top_checked 1 smoke"
  "formal/sim/top.f tb_top_checked 1 queue_create_delete"
  "formal/sim/top.f tb_top_checked 1 rw_prp_sizes"
  "formal/sim/top.f tb_top_checked 1 reset_inflight"
  "formal/sim/top.f tb_top_checked 1 msix_change_pending tnv_client_top"
  "formal/sim/top.f tb_top_checked 1 aer_admin_cq2"
  "dv/tb/tb_enterprise.f tb_top 1 fn_reset"
  "dv/tb/tb_enterprise.f tb_top 1 fn_flr"
  "dv/tb/tb.f tb_top 1 flr_traffic"
)

# CPU seconds of the finished children of this shell. The builtin runs
# here and not in a command substitution, whose fork would count nothing.
child_cpu() {
  times > "$1"
  awk 'NR == 2 {
    n = split($0, t, " "); s = 0
    for (i = 1; i <= n; i++) { split(t[i], p, "m"); s += p[1] * 60 + p[2] }
    printf "%d", s + 0.5 }' "$1"
  rm -f "$1"
}

# The command with both limits
limited() {
  sh -c 'ulimit -t "$0" && exec "$@"' "$limit" timeout "$backstop" "$@"
}

# Which limit stopped a run, if any
stopped_by() {
  local rc=$1 log=$2
  if [ "$rc" -eq 124 ]; then
    echo "TIMEOUT after ${backstop} s wall-clock"
  elif [ "$rc" -eq 152 ] || [ "$rc" -eq 137 ] ||
    grep -q "returncode=-24\|returncode=-9\b\|returncode=152\|returncode=137" "$log"; then
    echo "CPU LIMIT of ${limit} s"
  fi
}

run_proof() {
  local name=$1 dir=$2 file=$3 task=$4 kind="${*:5}" start rc took cpu status stop
  [ "$task" = - ] && task=""
  start=$(date +%s)
  # shellcheck disable=SC2086
  (cd "$here/$dir" && limited sby -f "$file.sby" $task -d "$out/$name" > "$out/$name.log" 2>&1)
  rc=$?
  took=$(($(date +%s) - start))
  child_cpu "$out/$name.times" > "$out/$name.cpu"
  cpu=$(cat "$out/$name.cpu")
  status=$(awk '{print $1}' "$out/$name/status" 2>/dev/null)
  if [ "$rc" -eq 0 ] && [ "$status" = PASS ]; then
    echo "formal: $name passed, $kind (${took} s, cpu ${cpu} s)"
  else
    stop=$(stopped_by "$rc" "$out/$name.log")
    [ -n "$stop" ] && status=$stop
    echo "formal: $name FAILED: ${status:-no status} (${took} s, cpu ${cpu} s, see $out/$name.log)"
    grep -h "failed assertion\|counterexample\|unreached cover" "$out/$name.log" | sed 's/^/  /' | head -5
  fi
}

run_sim() {
  local list=$1 top=$2 seed=$3 test=${4:-} module=${5:-} name plus random="" start rc took cpu stop
  name="sim_${top}${test:+_$test}"
  [[ "$list" == *enterprise* ]] && name="${name}_enterprise"
  plus=${test:++test=$test}
  if [ -n "$module" ]; then
    random=${SIM_RANDOM_STATE//SEED/$seed}
    random=${random//MODULE/$module}
  fi
  start=$(date +%s)
  # shellcheck disable=SC2086
  (cd "$here/.." && limited $SIM_RUN -f "$list" --top "$top" $SIM_SEED "$seed" \
    $random $plus > "$out/$name.log" 2>&1)
  rc=$?
  took=$(($(date +%s) - start))
  child_cpu "$out/$name.times" > "$out/$name.cpu"
  cpu=$(cat "$out/$name.cpu")
  if [ "$rc" -eq 0 ] && ! grep -q "u_check[a-z_]*\." "$out/$name.log"; then
    echo "formal: $name checkers held (${took} s, cpu ${cpu} s)"
  else
    stop=$(stopped_by "$rc" "$out/$name.log")
    echo "formal: $name FAILED (${stop:-rc $rc}, ${took} s, cpu ${cpu} s, see $out/$name.log)"
  fi
}

# Whether a run is picked, when names were given
wanted() {
  [ "$picked" = "  " ] || [[ "$picked" == *" $1 "* ]]
}

sim_name() {
  local list=$1 top=$2 test=${4:-} name
  name="sim_${top}${test:+_$test}"
  [[ "$list" == *enterprise* ]] && name="${name}_enterprise"
  echo "$name"
}

# A name that picks no run fails the run
unknown=0
for name in $picked; do
  found=0
  for entry in "${proofs[@]}"; do
    [ "${entry%% *}" = "$name" ] && found=1
  done
  for entry in "${checked[@]}"; do
    # shellcheck disable=SC2086
    [ "$(sim_name $entry)" = "$name" ] && found=1
  done
  if [ "$found" -eq 0 ]; then
    echo "formal: $name FAILED: no such run"
    unknown=$((unknown + 1))
  fi
done

# Up to $jobs runs at a time, results printed in list order
rm -f "$out"/result_*
n=0
for entry in "${proofs[@]}"; do
  # shellcheck disable=SC2086
  wanted ${entry%% *} || continue
  n=$((n + 1))
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  # shellcheck disable=SC2086
  run_proof $entry > "$out/result_$(printf %02d $n)" &
done
if [ -z "${SIM_RUN:-}" ] && [ "$picked" = "  " ]; then
  n=$((n + 1))
  echo "formal: simulator runs of the checkers FAILED: SIM_RUN not set, run through make" \
    > "$out/result_$(printf %02d $n)"
else
  for entry in "${checked[@]}"; do
    # shellcheck disable=SC2086
    wanted "$(sim_name $entry)" || continue
    n=$((n + 1))
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    # shellcheck disable=SC2086
    run_sim $entry > "$out/result_$(printf %02d $n)" &
  done
fi
wait

# A proof listed in known_failures.txt is reported but does not fail the run
known=$here/known_failures.txt
cat "$out"/result_* 2> /dev/null
passed=$(cat "$out"/result_* 2> /dev/null | grep -c "^formal: .* \(passed\|held\)")
failed=0
known_failed=0
while read -r _ name _; do
  if grep -qE "^${name}( |$)" "$known" 2> /dev/null; then
    echo "formal: $name is a known failure"
    known_failed=$((known_failed + 1))
  else
    failed=$((failed + 1))
  fi
done < <(cat "$out"/result_* 2> /dev/null | grep "^formal: .*FAILED")
cpu_total=$(cat "$out"/result_* 2> /dev/null | grep -o "cpu [0-9]* s" | awk '{s += $2} END {print s + 0}')
echo "formal: ${cpu_total} cpu seconds in all, $jobs runs at a time"
rm -f "$out"/result_*
failed=$((failed + unknown))
echo "formal: $passed passed, $failed failed, $known_failed known failures"
[ "$failed" -eq 0 ] && [ "$n" -gt 0 ] && [ $((passed + known_failed)) -eq "$n" ]
