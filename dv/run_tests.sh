#!/usr/bin/env bash
# Builds and runs every test listed in dv/**/tests.txt; prints one closing count
#
# A tests.txt line is: name top-module file-list [plusargs...]. Tests that share
# a top module and file list share one build. A test passes when its simulation
# exits 0 and prints "TEST PASSED". Tests named in dv/known_issues.txt still run,
# and their result is reported apart from the count.
set -uo pipefail
cd "$(dirname "$0")/.."

filter="${1:-}"
jobs="${JOBS:-$(nproc)}"
build="${BUILD_DIR:-build/test}"
mkdir -p "$build"

known=$(grep -v '^#' dv/known_issues.txt 2>/dev/null | awk 'NF {print $1}')

build_one() {
  local top=$1 flist=$2
  local key
  key=$(echo "$top $flist" | tr '/ ' '__')
  local dir="$build/obj/$key"
  mkdir -p "$dir"
  if verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
      -O2 --x-assign unique --x-initial unique \
      --top-module "$top" -f "$flist" -Mdir "$dir" -o sim >"$dir/build.log" 2>&1; then
    echo ok >"$dir/status"
  else
    echo fail >"$dir/status"
  fi
}

run_one() {
  local name=$1 top=$2 flist=$3
  shift 3
  local key
  key=$(echo "$top $flist" | tr '/ ' '__')
  local obj="$build/obj/$key"
  local dir="$build/$name"
  mkdir -p "$dir"
  if [ "$(cat "$obj/status" 2>/dev/null)" != ok ]; then
    echo "FAIL $name (build, see $obj/build.log)"
    return
  fi
  local seed sim
  seed=$(echo "$name" | cksum | cut -d' ' -f1)
  sim="$(cd "$obj" && pwd)/sim"
  if (cd "$dir" && timeout "${TEST_TIMEOUT:-900}" "$sim" +verilator+rand+reset+2 \
      +verilator+seed+$((seed % 100000 + 1)) "$@" >sim.log 2>&1) &&
      grep -q "TEST PASSED" "$dir/sim.log"; then
    echo "PASS $name"
  else
    echo "FAIL $name (see $dir/sim.log)"
  fi
}
export -f build_one run_one
export build

lines=$(cat dv/*/*/tests.txt dv/*/tests.txt 2>/dev/null | grep -v '^#' | awk 'NF' |
  { if [ -n "$filter" ]; then grep -E -- "$filter"; else cat; fi } || true)
if [ -z "$lines" ]; then
  echo "no tests found"
  echo "0 passed, 1 failed"
  exit 1
fi

echo "$lines" | awk '{print $2, $3}' | sort -u | xargs -P "$jobs" -L 1 bash -c 'build_one "$@"' _
results=$(echo "$lines" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _)
echo "$results" | sort

pass=0
fail=0
known_fail=0
while read -r verdict name _; do
  if echo "$known" | grep -qx "$name"; then
    if [ "$verdict" = FAIL ]; then known_fail=$((known_fail + 1)); fi
    echo "known issue: $name $verdict"
    continue
  fi
  if [ "$verdict" = PASS ]; then pass=$((pass + 1)); else fail=$((fail + 1)); fi
done <<<"$results"
echo "known issues failing: $known_fail"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
