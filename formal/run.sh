#!/usr/bin/env bash
# Runs every formal/*.sby, then the fault runs of formal/faults.tsv, which must fail
#
# Usage: run.sh [regex]. With a regex only the sby files and fault rows whose
# names match it run. FORMAL_JOBS sby runs go at once (2 by default).
#
# A fault row is: name, sby file, RTL file, text to replace, replacement and the
# assertion that must fail. The fault goes into a copy of the RTL file under the
# build folder, and the prove or bmc task of the sby file runs against it with
# every other assertion removed, so the named one has to fail on its own.
set -uo pipefail
cd "$(dirname "$0")/.."
filter="${1:-.}"
out="${BUILD_DIR:-build/formal}"
mkdir -p "$out"
# sby runs inside formal/, so it gets the folder as an absolute path. Messages
# name the folder as it was given.
out_abs=$(cd "$out" && pwd)
export out out_abs

# One sby file with all its tasks
proof() {
  local name=$1 tasks task status
  tasks=$(awk '/^\[tasks\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print $1}' "formal/$name.sby")
  for task in $tasks; do
    rm -rf "$out_abs/${name}_$task"
  done
  (cd formal && timeout "${FORMAL_TIMEOUT:-1800}" sby -f --prefix "$out_abs/$name" "$name.sby" \
    >"$out_abs/$name.log" 2>&1)
  local rc=$?
  for task in $tasks; do
    status="$out_abs/${name}_$task/status"
    if [ "$rc" = 0 ] && grep -q '^PASS' "$status" 2>/dev/null; then
      echo "PASS ${name}_$task"
    else
      echo "FAIL ${name}_$task ($(head -c 40 "$status" 2>/dev/null || echo no status), see $out/$name.log)"
    fi
  done
}

# One fault row
fault() {
  local name=$1 sby_file=$2 rtl_file=$3 old=$4 new=$5 assertion=$6
  local dir="$out_abs/fault/$name" task=prove
  rm -rf "$dir"
  mkdir -p "$dir"
  local copy
  copy="$dir/$(basename "$rtl_file")"
  if [ "$(grep -cF -- "$old" "$rtl_file")" != 1 ]; then
    echo "FAIL fault $name (text to replace not found exactly once)"
    return
  fi
  OLD=$old NEW=$new perl -pe 's/\Q$ENV{OLD}\E/$ENV{NEW}/' "$rtl_file" >"$copy"
  sed -e "s#^\.\./$rtl_file\$#$copy#" \
    -e "s#^prep -top .*#&\nchformal -assert -remove */* */$assertion %d */*.$assertion %d#" \
    "formal/$sby_file" >"$dir/$sby_file"
  if ! grep -q '^prove$' "formal/$sby_file"; then
    task=bmc
  fi
  (cd formal && timeout "${FORMAL_TIMEOUT:-1800}" sby -f --prefix "$dir/run" "$dir/$sby_file" $task \
    >"$dir/sby.log" 2>&1)
  if grep -q '^FAIL' "$dir/run_$task/status" 2>/dev/null &&
    grep -qE "failed assertion [^ ]*\.$assertion at" "$dir/run_$task/logfile.txt"; then
    echo "PASS fault $name ($assertion fails)"
  else
    echo "FAIL fault $name ($assertion did not fail, see $out/fault/$name/run_$task/logfile.txt)"
  fi
}
export -f proof fault

# Proofs first, longest first, then the faults
jobs_file="$out_abs/jobs.txt"
{
  for sby_file in formal/ctx.sby formal/*.sby; do
    name=$(basename "$sby_file" .sby)
    [[ $name =~ $filter ]] && echo "proof $name"
  done | awk '!seen[$0]++'
  grep -v '^#' formal/faults.tsv | awk -F'\t' 'NF' | while IFS=$'\t' read -r name rest; do
    [[ $name =~ $filter ]] && echo "fault $name"
  done
} >"$jobs_file"

run_job() {
  local kind=$1 name=$2
  if [ "$kind" = proof ]; then
    proof "$name"
  else
    local row
    row=$(awk -F'\t' -v name="$name" '!/^#/ && $1 == name' formal/faults.tsv)
    IFS=$'\t' read -r -a fields <<<"$row"
    fault "${fields[@]}"
  fi
}
export -f run_job

start=$(date +%s)
results=$(xargs -a "$jobs_file" -P "${FORMAL_JOBS:-2}" -L 1 bash -c 'run_job "$@"' _)
echo "$results"

# A job that printed nothing still fails
while read -r kind name; do
  if [ "$kind" = fault ]; then
    pattern="^[A-Z]* fault $name( |$)"
  else
    pattern="^[A-Z]* ${name}_[a-z]+( |$)"
  fi
  grep -qE "$pattern" <<<"$results" || results+=$'\n'"FAIL $kind $name (no result)"
done <"$jobs_file"
if [ ! -s "$jobs_file" ]; then
  results="FAIL nothing selected"
fi

pass=$(grep -c '^PASS' <<<"$results")
fail=$(grep -c '^FAIL' <<<"$results")
echo "formal wall time: $(($(date +%s) - start)) s"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
