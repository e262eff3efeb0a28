#!/usr/bin/env bash
# Reads one build with Yosys and fails on latches, loops, undriven or multiply driven nets
set -euo pipefail
build=$1
out=$2
mkdir -p "$out"
params=$(grep '^-G' "rtl/bmj_$build.f" | sed 's/^-G/-G /' | tr '\n' ' ' || true)
files=$(grep -v '^-' rtl/bmj_files.f | tr '\n' ' ')
log="$out/$build.log"
yosys -q -l "$log" -p "
  read_slang --top bmj_top $params -D SYNTHESIS $files
  hierarchy -check -top bmj_top
  proc
  opt_clean
  check -assert -noinit
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
" >/dev/null
echo "elab $build clean"
