#!/usr/bin/env bash
# Lists the shape and tiles of every RAM over 4,096 bits in one unit, as mapped for ORFS
set -euo pipefail
unit=$1
params=${2:-}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
args=()
read -r -a pairs <<<"$params"
for ((index = 0; index + 1 < ${#pairs[@]}; index += 2)); do
  args+=(-G "${pairs[index]}=${pairs[index + 1]}")
done
slang --top "$unit" -D SYNTHESIS -D BMJ_RAM_MACROS -D BMJ_RAM_LIST --disable-instance-caching \
  "${args[@]}" rtl/common/macros/*.sv $(grep -v '^-' rtl/bmj_files.f) 2>&1 | grep -o 'ram [^ ]* [0-9]* x [0-9]* bits.*' | sort || true
