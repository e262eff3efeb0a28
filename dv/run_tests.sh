#!/usr/bin/env bash
# Builds and runs every test listed in dv/**/tests.txt; prints one closing count
#
# A tests.txt line is: name top-module file-list [plusargs...]. Tests that share
# a top module and file list share one build. A test passes when its simulation
# exits 0 and prints "TEST PASSED". Tests named in dv/known_issues.txt still run,
# and their result is reported apart from the count.
#
# Builds and runs share one pool of JOBS make jobs, and the C++ compiles of a
# build join that pool. Tests are taken longest first, by the seconds recorded
# in the build folder's test_seconds.txt or else in dv/test_seconds.txt, so the
# builds start in the order of the longest test that needs them. With
# BUILD_ONLY=1 nothing runs, and with RUN_ONLY=1 the tests run on the builds
# already there. With COVERAGE=1 the builds also count RTL lines, branches and
# covergroups, and every test leaves its coverage.dat in its own folder.
set -uo pipefail
cd "$(dirname "$0")/.."

filter="${1:-}"
jobs="${JOBS:-$(nproc)}"
build="${BUILD_DIR:-build/test}"
mkdir -p "$build"

known=$(grep -v '^#' dv/known_issues.txt 2>/dev/null | awk 'NF {print $1}')

# Compiler cache, shared by every build under the same CCACHE_DIR
if [ -z "${OBJCACHE+set}" ] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR="${CCACHE_DIR:-$(cd "$build" && pwd)/ccache}"
  export CCACHE_NOHASHDIR=1
fi

# Checksum of the sources, kept with every build and verdict so that a later
# stage can tell whether a result belongs to the tree it is looking at
tree=$(dv/tree_sum.sh)

elapsed() {
  awk -v from="$1" -v to="$(date +%s.%N)" 'BEGIN {printf "%.1f\n", to - from}'
}

build_one() {
  local top=$1 flist=$2
  local key start
  [ "${RUN_ONLY:-0}" = 1 ] && return
  key=$(echo "$top $flist" | tr '/ ' '__')
  local dir="$build/obj/$key"
  mkdir -p "$dir"
  rm -f "$dir/status" "$dir/tree" "$dir/cpu"
  start=$(date +%s.%N)

  # No -j, so the C++ compile joins the calling make's job pool. Model code is
  # compiled at -O1, which took about two thirds of the -Os compile time and ran
  # within a tenth of its speed; a file list can set its own OPT_FAST after it.
  # The processor seconds of the build and its compiles go to cpu
  local TIMEFORMAT='%U %S'
  local coverage=()
  if [ "${COVERAGE:-0}" = 1 ]; then
    coverage=(--coverage-line --coverage-user dv/coverage/coverage.vlt)
  fi
  if { time verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      -O2 --x-assign unique --x-initial unique --MAKEFLAGS OPT_FAST=-O1 \
      "${coverage[@]}" --top-module "$top" -f "$flist" -Mdir "$dir" -o sim >"$dir/build.log" 2>&1; } 2>"$dir/cpu"; then
    # Keep only the binary, because the generated C++ and objects of every
    # build and mutant copy together overran the disk of a CI machine
    find "$dir" -mindepth 1 ! -name sim ! -name build.log ! -name cpu -delete
    echo ok >"$dir/status"
    echo "$tree" >"$dir/tree"
  else
    echo fail >"$dir/status"
  fi
  elapsed "$start" >"$dir/seconds"
}

run_one() {
  local name=$1 top=$2 flist=$3
  shift 3
  local key start
  key=$(echo "$top $flist" | tr '/ ' '__')
  local obj="$build/obj/$key"
  local dir="$build/$name"
  mkdir -p "$dir"
  rm -f "$dir/seconds" "$dir/verdict" "$dir/cpu" "$dir/coverage.dat"
  if [ "$(cat "$obj/status" 2>/dev/null)" != ok ]; then
    echo "FAIL $name (build, see $obj/build.log)"
    return
  fi
  local seed sim
  seed=$(echo "$name" | cksum | cut -d' ' -f1)
  sim="$(cd "$obj" && pwd)/sim"
  start=$(date +%s.%N)
  local TIMEFORMAT='%U %S'
  if { time (cd "$dir" && timeout "${TEST_TIMEOUT:-1800}" "$sim" +verilator+rand+reset+2 \
      +verilator+seed+$((seed % 100000 + 1)) "$@" >sim.log 2>&1); } 2>"$dir/cpu" &&
      grep -q "TEST PASSED" "$dir/sim.log"; then
    echo "PASS $name"
    echo "PASS $(cat "$obj/tree" 2>/dev/null)" >"$dir/verdict"
  else
    echo "FAIL $name (see $dir/sim.log)"
    echo "FAIL $(cat "$obj/tree" 2>/dev/null)" >"$dir/verdict"
  fi
  elapsed "$start" >"$dir/seconds"
}
export -f elapsed build_one run_one
export build tree

lines=$(cat dv/*/*/tests.txt dv/*/tests.txt 2>/dev/null | grep -v '^#' | awk 'NF' |
  { if [ -n "$filter" ]; then grep -E -- "$filter"; else cat; fi } || true)
if [ -z "$lines" ]; then
  echo "no tests found"
  echo "0 passed, 1 failed"
  exit 1
fi

# Longest first; a test with no record goes last
lines=$(awk -v recorded="$build/test_seconds.txt" -v listed=dv/test_seconds.txt '
  function load(file,  entry, fields) {
    while ((getline entry < file) > 0)
      if (entry !~ /^#/ && split(entry, fields) == 2 && !(fields[1] in s)) s[fields[1]] = fields[2]
  }
  BEGIN {load(recorded); load(listed)}
  {print (($1 in s) ? s[$1] : 0), $0}' <<<"$lines" | sort -s -k1,1gr | cut -d' ' -f2-)

# One make target per build and per test, each test after its own build. A
# group is one build with its tests in a make of their own, so its tests start
# when that build is done rather than after every build.
makefile="$(cd "$build" && pwd)/tests.$$.mk"
awk -v makefile="$makefile" -v build_only="${BUILD_ONLY:-0}" '
  {
    key = $2 "_" $3
    gsub("/", "_", key)
    if (!(key in tests)) {
      keys[++count] = key
      make_build[key] = $2 " " $3
    }
    tests[key] = tests[key] " test-" $1
    line = $0
    gsub(/\$/, "$$", line)
    rules = rules sprintf(".PHONY: test-%s\ntest-%s: build-%s\n\t@run_one %s\n", $1, $1, key, line)
  }
  END {
    print "SHELL := /bin/bash"
    printf "all:"
    for (i = 1; i <= count; i++) printf(build_only == 1 ? " build-%s" : " group-%s", keys[i])
    print ""
    for (i = 1; i <= count; i++) {
      key = keys[i]
      printf ".PHONY: group-%s tests-%s build-%s\n", key, key, key
      printf "group-%s:\n\t+@$(MAKE) -f %s tests-%s\n", key, makefile, key
      printf "tests-%s:%s\n", key, tests[key]
      printf "build-%s:\n\t+@build_one %s\n", key, make_build[key]
    }
    printf "%s", rules
  }' <<<"$lines" >"$makefile"

unset MAKEFLAGS MFLAGS
results=$(make --no-print-directory -s -k -j "$jobs" -f "$makefile" all | grep -E '^(PASS|FAIL) ')
rm -f "$makefile"
if [ "${BUILD_ONLY:-0}" = 1 ]; then
  failed=$(awk '{print $2, $3}' <<<"$lines" | sort -u | while read -r top flist; do
    key=$(echo "$top $flist" | tr '/ ' '__')
    [ "$(cat "$build/obj/$key/status" 2>/dev/null)" = ok ] || echo "FAIL build $key"
  done)
  [ -z "$failed" ] || { echo "$failed"; exit 1; }
  exit 0
fi
echo "$results" | sort

# A test that printed nothing still fails
while read -r name _; do
  grep -q "^[A-Z]* $name\( \|$\)" <<<"$results" || results+=$'\n'"FAIL $name (no result)"
done <<<"$lines"
results=$(grep . <<<"$results")

# Tests of this run, for the coverage report
awk '{print $1}' <<<"$lines" >"$build/last_run.txt"

# Seconds per test and per build, kept for the next run's order
for name in $(awk '{print $1}' <<<"$lines"); do
  [ -f "$build/$name/seconds" ] && printf '%s %.0f\n' "$name" "$(cat "$build/$name/seconds")"
done | sort -k2,2nr -k1,1 >"$build/test_seconds.$$.new"
cat "$build/test_seconds.$$.new" <(grep -v '^#' "$build/test_seconds.txt" 2>/dev/null) |
  awk '!seen[$1]++' | sort -k2,2nr -k1,1 >"$build/test_seconds.$$.tmp"
mv "$build/test_seconds.$$.tmp" "$build/test_seconds.txt"

# Wall and processor seconds of the longest tests and builds, and the
# processor seconds of all of them
cpu_of() {
  awk '{printf "%.0f", $1 + $2} END {if (NR == 0) printf "-"}' "$1/cpu" 2>/dev/null || printf -- '-'
}
echo "longest tests (wall and processor seconds):"
head -20 "$build/test_seconds.$$.new" | while read -r name seconds; do
  printf '  %6d %6s %s\n' "$seconds" "$(cpu_of "$build/$name")" "$name"
done
echo "longest builds (wall and processor seconds):"
for status in "$build"/obj/*/seconds; do
  [ -f "$status" ] && printf '%.0f %s\n' "$(cat "$status")" "$(basename "$(dirname "$status")")"
done | sort -k1,1nr | head -20 | while read -r seconds key; do
  printf '  %6d %6s %s\n' "$seconds" "$(cpu_of "$build/obj/$key")" "$key"
done
test_cpu=$(for name in $(awk '{print $1}' <<<"$lines"); do cat "$build/$name/cpu" 2>/dev/null; done |
  awk '{sum += $1 + $2} END {printf "%.0f", sum}')
build_cpu=$(awk '{print $2, $3}' <<<"$lines" | sort -u | while read -r top flist; do
  cat "$build/obj/$(echo "$top $flist" | tr '/ ' '__')/cpu" 2>/dev/null
done | awk '{sum += $1 + $2} END {printf "%.0f", sum}')
echo "processor seconds: tests $test_cpu, builds $build_cpu"
rm -f "$build/test_seconds.$$.new"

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
