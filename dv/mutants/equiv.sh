#!/usr/bin/env bash
# Proves with eqy that each mutant row marked equivalent does not change its module
#
# The proof is at the module that contains the mutated line, read from the files
# it needs alone, gold from rtl/ and gate from a mutated copy. Every port is
# matched, and eqy cuts the design at the registers and nets whose names match,
# so each partition is a sequential equivalence with its cut points as inputs.
# Memories stay unmapped and are matched like registers. Bits of one signal share
# a partition, which keeps the count near the number of signals and not of bits.
#
# Each side is flattened without opt_merge, because merging two registers that
# compute the same value gives one net two names, which eqy rejects as a
# conflicting match. Names inside submodules are hidden, so the cut points are
# the module's own signals.
#
# Method: sby with abc pdr on every partition, an unbounded proof, so no depth
# limits it. We do not use eqy's sat strategy, because with its -set-def-formal
# it passed a gate that had dropped a pointer advance.
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)
out="${MUTANT_DIR:-build/mutants}/equiv"
table=dv/mutants/mutants.tsv
jobs="${JOBS:-$(nproc)}"
limit="${EQUIV_TIMEOUT:-1200}"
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

  # The last module opened above the line
  top=$(awk -v line="$line" 'NR > line {exit} /^module /{name = $2} END {print name}' "$file")
  if ! files=$(python3 dv/mutants/deps.py "$top"); then
    echo "FAIL $id (no file list for $top)"
    failed=$((failed + 1))
    continue
  fi
  gold=$(for f in $files; do printf '%s ' "$root/$f"; done)
  gate=$(for f in $files; do printf '%s ' "$(cd "$dir/tree" && pwd)/$f"; done)
  cat >"$dir/$id.eqy" <<CONFIG
[gold]
read_slang --top $top -D SYNTHESIS $gold
hierarchy -check -top $top
proc
flatten
opt_clean
memory_collect
rename -hide w:*.*

[gate]
read_slang --top $top -D SYNTHESIS $gate
hierarchy -check -top $top
proc
flatten
opt_clean
memory_collect
rename -hide w:*.*

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
CONFIG
  start=$(date +%s)
  if (cd "$dir" && timeout "$limit" eqy -j "$jobs" -f "$id.eqy" >eqy.log 2>&1) &&
      grep -q "Successfully proved designs equivalent" "$dir/eqy.log"; then
    echo "PASS $id equivalent ($top, $(wc -l <"$dir/$id/partition.list") partitions, $(($(date +%s) - start)) s)"
    proved=$((proved + 1))
  else
    echo "FAIL $id (see $dir/eqy.log, $(($(date +%s) - start)) s)"
    failed=$((failed + 1))
  fi
done < <(grep -v '^#' "$table" | awk -F'\t' 'NR > 1 && NF')

echo "$proved passed, $failed failed"
[ "$failed" -eq 0 ]
