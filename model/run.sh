#!/usr/bin/env bash
# Checks every model/*.m with rumur; fails on any error or a run past five minutes
set -uo pipefail
cd "$(dirname "$0")/.."
out=${1:-build/model}
mkdir -p "$out"
limit=${MODEL_TIMEOUT:-300}

models=(model/*.m)
if [ ! -e "${models[0]}" ]; then
  echo "no models found"
  exit 1
fi

fail=0
for m in "${models[@]}"; do
  name=$(basename "$m" .m)
  log="$out/$name.log"
  # A model may name extra rumur options on a line starting with "-- rumur-flags:"
  flags=$(sed -n 's/^-- rumur-flags://p' "$m")
  # shellcheck disable=SC2086
  if ! rumur $flags --output "$out/$name.c" "$m" >"$log" 2>&1; then
    echo "FAIL $name (rumur, see $log)"
    fail=1
    continue
  fi
  if ! gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >>"$log" 2>&1; then
    echo "FAIL $name (gcc, see $log)"
    fail=1
    continue
  fi
  timeout "$limit" "$out/$name" >>"$log" 2>&1
  rc=$?
  if [ "$rc" -eq 124 ]; then
    echo "FAIL $name (past ${limit} s, see $log)"
    fail=1
  elif [ "$rc" -ne 0 ] || ! grep -q "No error found" "$log"; then
    echo "FAIL $name (see $log)"
    fail=1
  else
    echo "PASS $name ($(grep -E "states, .* rules fired" "$log" | tail -1 | tr -s ' \t' ' '))"
  fi
done
exit "$fail"
