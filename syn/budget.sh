#!/usr/bin/env bash
# Synthesizes, places and times the reference stages of the timing budget
set -uo pipefail
out=$1
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the ORFS flow directory}"
ulimit -v $((${SYNTH_LIMIT_GB:-7} * 1024 * 1024))
export NUM_CORES=${NUM_CORES:-2}
status=0
for unit in bmj_budget_add bmj_budget_mul; do
  mkdir -p "$out/$unit"
  work=$(cd "$out/$unit" && pwd)
  rm -rf "$work/results" "$work/objects" "$work/logs" "$work/reports"
  if ! timeout 15m make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/budget/config.mk" BMJ_ROOT="$root" \
    BMJ_UNIT="$unit" WORK_HOME="$work" 3_4_place_resized >"$work/flow.log" 2>&1; then
    echo "FAIL $unit, flow stopped (see $work/flow.log)"
    status=1
    continue
  fi
  env BMJ_ROOT="$root" BMJ_UNIT="$unit" WORK_HOME="$work" \
    sta -no_init -exit "$root/syn/sta.tcl" >"$work/sta.log" 2>&1 &&
    env BMJ_ROOT="$root" BMJ_UNIT="$unit" WORK_HOME="$work" \
      openroad -no_init -no_splash -exit "$root/syn/sta_placed.tcl" >"$work/sta_placed.log" 2>&1 || {
    echo "FAIL $unit, timing stopped (see $work)"
    status=1
    continue
  }

  # Worst path of each timing, with its data arrival
  python3 - "$unit" "$work" "$root/syn" <<'PYTHON' || status=1
import re
import sys
from pathlib import Path

sys.path.insert(0, sys.argv[3])
from report import read_timing

unit, work = sys.argv[1], Path(sys.argv[2])
for label, name in (("before placement", "timing.rpt"), ("after repair", "timing_placed.rpt")):
    text = (work / name).read_text()
    slack, paths = read_timing(work / name)
    arrival = re.search(r"^\s*(-?[\d.]+)\s+data arrival time", text, re.M)
    _, cells, buffers, fanout, start, end = paths[0]
    print(f"{unit} {label}: slack {slack:.1f} ps, arrival {float(arrival.group(1)):.1f} ps, "
          f"{cells} cells ({buffers} buffers), fanout {fanout}, {start} to {end}")
PYTHON
done
exit $status
