#!/usr/bin/env bash
# Lays out one unit with the stock ORFS flow, from synthesis to the routed chip
set -uo pipefail
unit=$1
out=$2
params=${3:-}
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the ORFS flow directory}"
limit_gb=${PNR_LIMIT_GB:-16}
minutes=${PNR_MINUTES:-180}

# A run past the limit fails in its own process instead of starving the machine
ulimit -v $((limit_gb * 1024 * 1024))
export MALLOC_ARENA_MAX=2
export NUM_CORES=${NUM_CORES:-2}

# A reduced run keeps its own directory beside the full-size one
name=$unit
if [[ -n $params ]]; then
  name=$unit.reduced
fi
mkdir -p "$out/$name"
work=$(cd "$out/$name" && pwd)
logs=$work/logs/asap7/$unit/base

# PNR_RESUME=1 keeps the stages a stopped run finished and goes on from there
if [[ ${PNR_RESUME:-0} == 1 && -d $logs ]]; then
  done_stages=$(ls "$work/results/asap7/$unit/base" 2>/dev/null | grep -v error | sed -n 's/^\([0-9]_[a-z0-9_]*\)\.odb$/\1/p' | sort | tail -1)
  echo "resumed after ${done_stages:-no stage}, from: $(cat "$work/status" 2>/dev/null || echo "a stopped run")" >"$work/note"
  rm -rf "$work/status" "$work/layout.rpt"
else
  rm -rf "$work/status" "$work/results" "$work/objects" "$work/logs" "$work/reports" "$work/layout.rpt" "$work/note"
fi
printf '%s\n' "$params" >"$work/params"

# The revision is the last commit of the RTL or of a file that sets the results
inputs=(rtl syn/config.mk syn/constraint.sdc syn/repair_hook.tcl syn/pnr.sh syn/pnr_sta.tcl)
revision=$(git -C "$root" log -1 --format=%h -- "${inputs[@]}")
if [[ -n $(git -C "$root" status --porcelain -- "${inputs[@]}") ]]; then
  revision="$revision with uncommitted changes"
fi
echo "$revision" >"$work/revision"

flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" BMJ_ROOT="$root"
  BMJ_UNIT="$unit" BMJ_PARAMS="$params" BMJ_LAYOUT=1 WORK_HOME="$work")

# Full flow
start=$(date +%s)
timeout "${minutes}m" "${flow[@]}" finish >"$work/flow.log" 2>&1
code=$?
echo $((($(date +%s) - start) / 60)) >"$work/minutes"
if ((code != 0)); then
  reason="exit $code"
  if ((code == 124)); then
    reason="time-out after $minutes minutes"
  elif grep -q -i -E "bad_alloc|out of memory|cannot allocate|memory exhausted" "$work/flow.log" "$logs"/*.log 2>/dev/null; then
    reason="memory limit of $limit_gb GB"
  fi
  last=$(ls -t "$logs" 2>/dev/null | head -1)
  echo "failed in ${last%%.*}, $reason" >"$work/status"
  echo "FAIL $name, ${last%%.*}, $reason (see $work/flow.log)"
  exit 1
fi

# Routed figures at every corner
timeout 20m "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr_sta.tcl" RUN_LOG_NAME_STEM=7_bmj_sta \
  BMJ_LAYOUT_STAGE=6_final BMJ_LAYOUT_REPORT="$work/layout.rpt" >"$work/sta.log" 2>&1
if (($? != 0)) || [[ ! -s $work/layout.rpt ]]; then
  echo "routed, corner timing failed" >"$work/status"
  echo "FAIL $name, corner timing (see $work/sta.log)"
  exit 1
fi

# Reset of the routed netlist from all-X flops, at gate level in Icarus. The
# platform's macro models do not compile there, so the repository's are used.
models=$FLOW_HOME/platforms/asap7/verilog
"$root/syn/gate_reset.py" "$unit" "$work/results/asap7/$unit/base/6_final.v" "$work/gate_reset" \
  "$models"/stdcell/asap7sc7p5t_*_RVT_TT_*.v "$root"/rtl/common/macros/fakeregfile_*.sv >"$work/gate_reset.log" 2>&1
if (($? != 0)); then
  echo "routed, reset check failed" >"$work/status"
  echo "FAIL $name, reset check (see $work/gate_reset.log)"
  exit 1
fi

echo done >"$work/status"
echo "done $name"
