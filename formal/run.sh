#!/usr/bin/env bash
# Runs every formal proof; a failed, undecided or missing proof fails the run
set -uo pipefail
out=${1:-build/formal}
limit=${FORMAL_TIMEOUT:-3600}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)
command -v sby > /dev/null || { echo "formal: sby not found"; echo "formal: 0 passed, 1 failed"; exit 1; }

passed=0
failed=0

# name, folder, what a pass means
proofs=(
  "qctx qctx induction"
  "tags tags induction"
  "be be induction"
  "cpl cpl induction"
)

# Written but not yet provable, with the reason
pending=(
  "rst rst the reset and drain sequences of tnv_rst are not in the design yet"
)

for entry in "${proofs[@]}"; do
  read -r name dir kind <<< "$entry"
  start=$(date +%s)
  (cd "$here/$dir" && timeout "$limit" sby -f "$name.sby" -d "$out/$name" > "$out/$name.log" 2>&1)
  rc=$?
  took=$(($(date +%s) - start))
  status=$(cat "$out/$name/status" 2>/dev/null | awk '{print $1}')
  if [ "$rc" -eq 0 ] && [ "$status" = PASS ]; then
    echo "formal: $name proved by $kind (${took} s)"
    passed=$((passed + 1))
  else
    [ "$rc" -eq 124 ] && status="TIMEOUT after ${limit} s"
    echo "formal: $name FAILED: ${status:-no status} (${took} s, see $out/$name.log)"
    grep -h "failed assertion\|counterexample" "$out/$name.log" | sed 's/^/  /' | head -5
    failed=$((failed + 1))
  fi
done

# The same properties as concurrent assertions, in the simulator beside the units
checked=(
  "be tb_be_checked 1"
  "cmd tb_cmd_checked 1"
  "top tb_top_checked 1 smoke"
  "top tb_top_checked 1 queue_create_delete"
  "top tb_top_checked 1 rw_prp_sizes"
)

if [ -z "${SIM_RUN:-}" ]; then
  echo "formal: simulator runs of the checkers FAILED: SIM_RUN not set, run through make"
  failed=$((failed + 1))
else
  for entry in "${checked[@]}"; do
    read -r list top seed test <<< "$entry"
    name="sim_${top}${test:+_$test}"
    plus=${test:++test=$test}
    start=$(date +%s)
    # shellcheck disable=SC2086
    (cd "$here/.." && timeout "$limit" $SIM_RUN -f "formal/sim/$list.f" --top "$top" $SIM_SEED "$seed" \
      $plus > "$out/$name.log" 2>&1)
    rc=$?
    took=$(($(date +%s) - start))
    if [ "$rc" -eq 0 ] && ! grep -q "u_check\." "$out/$name.log"; then
      echo "formal: $name checkers held (${took} s)"
      passed=$((passed + 1))
    else
      echo "formal: $name FAILED (rc $rc, ${took} s, see $out/$name.log)"
      failed=$((failed + 1))
    fi
  done
fi

for entry in "${pending[@]}"; do
  read -r name dir reason <<< "$entry"
  echo "formal: $name FAILED: not provable yet, $reason ($dir/$name.sby)"
  failed=$((failed + 1))
done

echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
