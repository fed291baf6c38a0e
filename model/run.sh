#!/usr/bin/env bash
# Model-checks every Murphi model of the queue protocol and the context pipeline
set -uo pipefail
out=${1:-build/model}
mkdir -p "$out"
if ! command -v rumur > /dev/null; then
  apt-get update -q && DEBIAN_FRONTEND=noninteractive apt-get install -y -q rumur || exit 1
fi
models=(model/*.m)
if [ ! -e "${models[0]}" ]; then
  echo "model: no model found"
  exit 1
fi
passed=0; failed=0
for m in "${models[@]}"; do
  name=$(basename "$m" .m)
  if rumur --output "$out/$name.c" "$m" > "$out/$name.rumur.log" 2>&1 \
     && cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread > "$out/$name.cc.log" 2>&1 \
     && timeout 300 "$out/$name" > "$out/$name.log" 2>&1 \
     && grep -q "No error found" "$out/$name.log"; then
    echo "model $name: $(grep -E 'states|rules fired' "$out/$name.log" | tr -s ' \t' ' ' | paste -sd ';')"
    passed=$((passed + 1))
  else
    echo "model $name: FAILED, see $out/$name.log"
    tail -n 30 "$out/$name.log" 2>/dev/null
    failed=$((failed + 1))
  fi
done
echo "model: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
