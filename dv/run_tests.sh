#!/usr/bin/env bash
# Builds and runs every test listed in dv/**/tests.txt; prints one closing count
#
# A tests.txt line is: name top-module file-list [plusargs...]. A test passes when
# its simulation exits 0 and prints "TEST PASSED". Tests named in
# dv/known_issues.txt still run, and their result is reported apart from the count.
set -uo pipefail
cd "$(dirname "$0")/.."

filter="${1:-}"
jobs="${JOBS:-$(nproc)}"
build="${BUILD_DIR:-build/test}"
mkdir -p "$build"

known=$(grep -v '^#' dv/known_issues.txt 2>/dev/null | awk 'NF {print $1}')

run_one() {
  local name=$1 top=$2 flist=$3
  shift 3
  local dir="$build/$name"
  mkdir -p "$dir"
  if ! verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
      -O2 --x-assign unique --x-initial unique \
      --top-module "$top" -f "$flist" -Mdir "$dir/obj" -o sim >"$dir/build.log" 2>&1; then
    echo "FAIL $name (build, see $dir/build.log)"
    return
  fi
  local seed
  seed=$(echo "$name" | cksum | cut -d' ' -f1)
  if (cd "$dir" && timeout "${TEST_TIMEOUT:-900}" ./obj/sim +verilator+rand+reset+2 \
      +verilator+seed+$((seed % 100000 + 1)) "$@" >sim.log 2>&1) &&
      grep -q "TEST PASSED" "$dir/sim.log"; then
    echo "PASS $name"
  else
    echo "FAIL $name (see $dir/sim.log)"
  fi
}
export -f run_one
export build

lines=$(cat dv/*/*/tests.txt dv/*/tests.txt 2>/dev/null | grep -v '^#' | awk 'NF' |
  { if [ -n "$filter" ]; then grep -E -- "$filter"; else cat; fi } || true)
if [ -z "$lines" ]; then
  echo "no tests found"
  echo "0 passed, 1 failed"
  exit 1
fi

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
