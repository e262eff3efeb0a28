#!/usr/bin/env bash
# Tells whether one unit elaborates to the same netlist at two revisions
set -euo pipefail
if (($# < 3)); then
  echo "usage: syn/same_logic.sh UNIT REVISION REVISION [\"PARAM VALUE ...\"]" >&2
  exit 2
fi
unit=$1
first=$2
second=$3
params=${4:-}
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the ORFS flow directory}"
libs=$FLOW_HOME/platforms/asap7/lib/NLDM
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Top parameters as synth.sh passes them
args=()
read -r -a pairs <<<"$params"
for ((index = 0; index + 1 < ${#pairs[@]}; index += 2)); do
  args+=(-G "${pairs[index]}=${pairs[index + 1]}")
done

# Read as the ORFS slang front end does, with the tiles as black boxes
for revision in "$first" "$second"; do
  tree=$work/$revision
  mkdir -p "$tree"
  git -C "$root" archive "$revision" rtl | tar -x -C "$tree"
  mapfile -t files < <(grep -v '^-' "$tree/rtl/bmj_files.f" | sed "s|^|$tree/|")
  blackboxes=()
  for size in 128x64 64x64 32x46; do
    blackboxes+=(--blackboxed-module "fakeregfile_$size")
  done
  (cd "$tree" && yosys -q -l "$work/$revision.log" -p "
    read_liberty -lib $libs/fakeregfile_128x64.lib $libs/fakeregfile_64x64.lib $libs/fakeregfile_32x46.lib
    read_slang -D SYNTHESIS -D BMJ_RAM_MACROS --compat=vcs --ignore-assertions --top $unit ${args[*]} ${blackboxes[*]} ${files[*]}
    setattr -unset init
    hierarchy -check -top $unit
    flatten -noscopeinfo
    proc
    memory_collect
    opt_clean -purge
    setattr -unset src
    setattr -mod -unset src
    tee -q -o $work/$revision.stat stat -width
    write_json $work/$revision.json
  ") >/dev/null || {
    echo "FAIL $unit, elaboration at $revision failed (log follows)"
    tail -20 "$work/$revision.log"
    exit 1
  }
done

# Cell counts by type and width, for the reader
sed -n '/Number of cells/,$p' "$work/$first.stat" >"$work/first.cells"
sed -n '/Number of cells/,$p' "$work/$second.stat" >"$work/second.cells"
if ! diff -u "$work/first.cells" "$work/second.cells" >"$work/cells.diff"; then
  echo "cell counts differ between $first and $second:"
  cat "$work/cells.diff"
fi

python3 "$root/syn/netlist_compare.py" "$unit" "$work/$first.json" "$work/$second.json" "$first" "$second"
