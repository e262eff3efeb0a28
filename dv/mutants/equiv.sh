#!/usr/bin/env bash
# Proves with eqy that each mutant row marked equivalent does not change its module
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)
out="${MUTANT_DIR:-build/mutants}/equiv"
table=dv/mutants/mutants.tsv
jobs="${JOBS:-$(nproc)}"
files=$(grep -v '^-' rtl/bmj_files.f)
mkdir -p "$out"

proved=0
failed=0
while IFS=$'\t' read -r id file line unit class old new test status reason; do
  [ "$status" = equivalent ] || continue
  dir="$out/$id"
  rm -rf "$dir"
  mkdir -p "$dir/tree"
  cp -r rtl "$dir/tree/"
  if ! python3 dv/mutants/apply.py "$dir/tree" "$id"; then
    echo "FAIL $id (mutant does not apply)"
    failed=$((failed + 1))
    continue
  fi
  top=$(awk '/^module /{print $2; exit}' "$file")
  gold=$(for f in $files; do printf '%s ' "$root/$f"; done)
  gate=$(for f in $files; do printf '%s ' "$(cd "$dir/tree" && pwd)/$f"; done)
  cat >"$dir/$id.eqy" <<CONFIG
[gold]
read_slang --top $top -D SYNTHESIS $gold
prep -top $top

[gate]
read_slang --top $top -D SYNTHESIS $gate
prep -top $top

[strategy sat]
use sat
depth 5
CONFIG
  start=$(date +%s)
  if (cd "$dir" && timeout 1200 eqy -j "$jobs" -f "$id.eqy" >eqy.log 2>&1) &&
      grep -q "Successfully proved designs equivalent" "$dir/eqy.log"; then
    echo "PASS $id equivalent ($top, $(($(date +%s) - start)) s)"
    proved=$((proved + 1))
  else
    echo "FAIL $id (see $dir/eqy.log, $(($(date +%s) - start)) s)"
    failed=$((failed + 1))
  fi
done < <(grep -v '^#' "$table" | awk -F'\t' 'NR > 1 && NF')

echo "$proved passed, $failed failed"
[ "$failed" -eq 0 ]
