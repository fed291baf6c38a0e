#!/bin/sh
# Fails a synthesis run that missed the clock by ideal-clock timing or cut a
# flop array, from the reports of synth.tcl. Usage: synth_check.sh DIR TOP
dir=$1
top=$2

fail() {
  echo "synth: $top: $1"
  exit 1
}

[ -n "$dir" ] && [ -n "$top" ] || fail "usage: synth_check.sh DIR TOP"
log=$dir/synth.log
timing=$dir/timing.txt
summary=$dir/summary.txt
for file in "$log" "$timing" "$summary"; do
  [ -s "$file" ] || fail "no report $file"
done

# gatesyn warns with WOPT-005 when set_memory_limit -mock cuts an array to
# one word
if grep -q '^Warning: \[WOPT-005\]' "$log"; then
  grep '^Warning: \[WOPT-005\]' "$log" | head -5
  fail "an array was cut to one word, so the netlist differs from the source"
fi
cut=$(sed -n 's/^arrays cut to one word: \([0-9][0-9]*\) .*$/\1/p' "$summary")
[ -n "$cut" ] || fail "no count of cut arrays in $summary"
[ "$cut" -eq 0 ] || fail "$cut arrays were cut to one word, so the netlist differs from the source"

# The first path of report_checks is the worst, and the summary repeats it
number='-\{0,1\}[0-9][0-9]*\.\{0,1\}[0-9]*'
first=$(grep -m 1 '^Endpoint ' "$timing")
[ -n "$first" ] || fail "no Endpoint line in $timing"
slack=$(echo "$first" | sed -n "s/^Endpoint [^ ]*, slack \($number\)\$/\1/p")
[ -n "$slack" ] || fail "slack not read from: $first"
line=$(grep -m 1 '^worst slack, ideal clock: ' "$summary")
summary_slack=$(echo "$line" | sed -n "s/^worst slack, ideal clock: \($number\) ps, .*\$/\1/p")
[ -n "$summary_slack" ] || fail "ideal-clock slack not read from $summary"
if awk -v a="$slack" -v b="$summary_slack" 'BEGIN { d = a - b; exit !(d > 0.06 || d < -0.06) }'; then
  fail "timing report gives $slack ps and summary $summary_slack ps"
fi
if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
  fail "ideal-clock slack $summary_slack ps is negative"
fi
