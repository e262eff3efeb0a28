#!/usr/bin/env bash
# Runs the mutants of dv/mutants/mutants.tsv, each on its own copy of rtl/ and dv/
#
# Usage: run.sh [-a] [unit...]. Without -a only active rows run. With -a the
# pending rows of the named units run too, to try a unit before it joins CI.
set -uo pipefail
cd "$(dirname "$0")/../.."

all=0
if [ "${1:-}" = "-a" ]; then
  all=1
  shift
fi
units=" $* "
out="${MUTANT_DIR:-build/mutants}"
jobs="${JOBS:-$(nproc)}"
table=dv/mutants/mutants.tsv

# The timer test alone takes several minutes on a loaded machine
export TEST_TIMEOUT="${TEST_TIMEOUT:-3600}"

rows() {
  grep -v '^#' "$table" | awk -F'\t' 'NR > 1 && NF'
}

# Row selection
selected=()
pending=()
excused=()
known_survivors=" "
waived=0
while IFS=$'\t' read -r id file line unit class old new test status reason; do
  if [ "$units" != "  " ] && [[ "$units" != *" $unit "* ]]; then
    continue
  fi
  case "$status" in
    active) selected+=("$id") ;;
    survivor)
      # A survivor listed in the known issues still runs, and does not fail the target
      selected+=("$id")
      known_survivors+=" $id "
      ;;
    pending)
      if [ "$all" = 1 ] && [ "$test" != "-" ]; then
        selected+=("$id")
      else
        pending+=("$id ($unit)")
      fi
      ;;
    equivalent) excused+=("$id equivalent: $reason") ;;
    waived)
      excused+=("$id waived: $reason")
      waived=$((waived + 1))
      ;;
    *) excused+=("$id unknown status '$status'") ;;
  esac
done < <(rows)

if [ "${#selected[@]}" -eq 0 ]; then
  echo "no mutants selected"
  echo "0 passed, 1 failed"
  exit 1
fi

# Snapshot, so every copy and the baseline see the same tree
rm -rf "$out/snapshot" "$out/baseline"
mkdir -p "$out/snapshot" "$out/baseline"
cp -r rtl dv "$out/snapshot/"
cp -r "$out/snapshot/." "$out/baseline/"

field() {
  awk -F'\t' -v id="$1" -v col="$2" '!/^#/ && $1 == id {print $col}' "$table"
}

# Baseline of every named test
tests=$(for id in "${selected[@]}"; do field "$id" 8; done | sort -u)
pattern="^($(echo "$tests" | paste -sd '|')) "
JOBS="$jobs" BUILD_DIR=build "$out/baseline/dv/run_tests.sh" "$pattern" >"$out/baseline/run.log" 2>&1
baseline_ok=$(awk '$1 == "PASS" {print $2}' "$out/baseline/run.log")

mutate_one() {
  local id=$1 file line test dir log
  file=$(field "$id" 2)
  line=$(field "$id" 3)
  test=$(field "$id" 8)
  dir="$out/$id"

  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$out/snapshot/." "$dir/"
  python3 dv/mutants/apply.py "$dir" "$id"
  case $? in
    0) ;;
    3)
      echo "$id line-gone $file:$line no longer reads as the table says"
      return
      ;;
    *)
      echo "$id no-apply apply.py failed"
      return
      ;;
  esac

  if ! grep -qx "$test" <<<"$baseline_ok"; then
    echo "$id no-baseline $test fails without the mutant, see $out/baseline/run.log"
    return
  fi

  # A kill needs the testbench's own verdict, so a time-out or crash is no kill
  JOBS=1 BUILD_DIR=build "$dir/dv/run_tests.sh" "^$test " >"$dir/run.log" 2>&1
  log="$dir/build/$test/sim.log"
  if grep -q "^PASS $test\$" "$dir/run.log"; then
    echo "$id survived $test passes"
  elif grep -q "^FAIL $test (build" "$dir/run.log"; then
    echo "$id no-build see $dir/build/$test/build.log"
  elif grep -q -m1 -E 'TEST FAILED|%Error|%Fatal' "$log" 2>/dev/null; then
    echo "$id killed $(grep -m1 -E 'TEST FAILED|%Error|%Fatal' "$log" | cut -c1-100)"
  else
    echo "$id no-verdict $test stopped without a verdict (time-out or crash), see $log"
  fi
}
export -f mutate_one field
export out table baseline_ok

results=$(printf '%s\n' "${selected[@]}" | xargs -P "$jobs" -I{} bash -c 'mutate_one {}' | sort)
for id in "${selected[@]}"; do
  if ! grep -q "^$id " <<<"$results"; then
    results+=$'\n'"$id no-result the mutant run printed no verdict"
  fi
done
results=$(grep . <<<"$results" | sort)
echo "$results" >"$out/results.txt"

# Summary
passed=0
failed=0
while read -r id verdict detail; do
  printf '%-4s %-10s %-11s %s:%s %s\n' "$id" "$(field "$id" 4)" "$verdict" "$(field "$id" 2)" \
    "$(field "$id" 3)" "$detail"
  if [ "$verdict" = killed ]; then
    passed=$((passed + 1))
  elif [ "$verdict" = survived ] && [[ "$known_survivors" == *" $id "* ]]; then
    echo "known issue: $id survives"
  else
    failed=$((failed + 1))
  fi
done <<<"$results"
for row in "${excused[@]}"; do echo "not run, $row"; done
if [ "${#pending[@]}" -gt 0 ]; then
  echo "pending, not run: ${pending[*]}"
fi
if [ "$waived" -gt 2 ]; then
  echo "more than two mutants are waived"
  failed=$((failed + 1))
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
