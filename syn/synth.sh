#!/usr/bin/env bash
# Synthesizes one unit with the stock ORFS flow, then times it at the slow corner
set -euo pipefail
unit=$1
out=$2
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the ORFS flow directory}"
mkdir -p "$out/$unit"
work=$(cd "$out/$unit" && pwd)

# A run that needs more than 8 GB fails here instead of starving the machine
ulimit -v $((8 * 1024 * 1024))

rm -f "$work/status"
if ! make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" \
    BMJ_ROOT="$root" BMJ_UNIT="$unit" WORK_HOME="$work" synth \
    >"$work/synth.log" 2>&1; then
  echo "synth failed" >"$work/status"
  echo "FAIL $unit synthesis (see $work/synth.log)"
  exit 1
fi

if ! BMJ_ROOT="$root" BMJ_UNIT="$unit" WORK_HOME="$work" \
    sta -no_init -exit "$root/syn/sta.tcl" >"$work/sta.log" 2>&1; then
  echo "sta failed" >"$work/status"
  echo "FAIL $unit timing (see $work/sta.log)"
  exit 1
fi
echo done >"$work/status"
echo "done $unit"
