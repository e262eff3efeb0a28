#!/usr/bin/env bash
# Synthesizes, places and times one unit with the stock ORFS flow
set -uo pipefail
unit=$1
out=$2
params=${3:-}
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the ORFS flow directory}"
limit_gb=${SYNTH_LIMIT_GB:-7}
step_minutes=${SYNTH_STEP_MINUTES:-40}
place_minutes=${SYNTH_PLACE_MINUTES:-90}
resume=${SYNTH_RESUME:-0}
place=${SYNTH_PLACE:-1}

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
# A resumed run keeps its synthesis and redoes placement onward
if ((resume)); then
  if [[ ! -f $work/timing.rpt ]]; then
    echo "FAIL $name, no synthesized run to resume"
    exit 1
  fi
  if [[ $(cat "$work/status" 2>/dev/null) != "synthesized, placement not run" ]]; then
    echo "placement resumed after: $(cat "$work/status" 2>/dev/null || echo "a stopped run")" >"$work/note"
  fi
else
  rm -rf "$work/status" "$work/results" "$work/objects" "$work/logs" "$work/reports"
  printf '%s\n' "$params" >"$work/params"
  # The revision is the last commit of the RTL or of a file that sets the results
  inputs=(rtl syn/config.mk syn/constraint.sdc syn/ram_list.sh syn/sta.tcl syn/sta_placed.tcl)
  revision=$(git -C "$root" log -1 --format=%h -- "${inputs[@]}")
  if [[ -n $(git -C "$root" status --porcelain -- "${inputs[@]}") ]]; then
    revision="$revision with uncommitted changes"
  fi
  echo "$revision" >"$work/revision"
  rm -f "$work/note"
fi
flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" BMJ_ROOT="$root"
  BMJ_UNIT="$unit" BMJ_PARAMS="$params" WORK_HOME="$work")

# Runs one step and records why it stopped
step() {
  local label=$1 log=$2 minutes=$step_minutes
  shift 2
  if [[ $label == placement ]]; then
    minutes=$place_minutes
  fi
  timeout "${minutes}m" "$@" >"$log" 2>&1
  local code=$?
  if ((code == 0)); then
    return 0
  fi
  local reason="exit $code"
  if ((code == 124)); then
    reason="time-out after $minutes minutes"
  elif grep -q -i -E "bad_alloc|out of memory|cannot allocate|memory exhausted" "$log"; then
    reason="memory limit of $limit_gb GB"
  fi
  echo "$label failed, $reason" >"$work/status"
  echo "FAIL $name $label, $reason (see $log)"
  return 1
}

if ((!resume)); then
  step "RAM list" "$work/ram_list.log" "$root/syn/ram_list.sh" "$unit" "$params" || exit 1
  grep '^ram ' "$work/ram_list.log" >"$work/rams.txt" || true
  step synthesis "$work/synth.log" "${flow[@]}" synth || exit 1
  step timing "$work/sta.log" env BMJ_ROOT="$root" BMJ_UNIT="$unit" WORK_HOME="$work" \
    sta -no_init -exit "$root/syn/sta.tcl" || exit 1
fi
# A synthesis-only run stops before the floorplan and can be resumed later
if ((!place)); then
  echo "synthesized, placement not run" >"$work/status"
  echo "synthesized $name"
  exit 0
fi
step placement "$work/place.log" "${flow[@]}" 3_4_place_resized || exit 1
step "placed timing" "$work/sta_placed.log" env BMJ_ROOT="$root" BMJ_UNIT="$unit" WORK_HOME="$work" \
  openroad -no_init -no_splash -exit "$root/syn/sta_placed.tcl" || exit 1

echo done >"$work/status"
echo "done $name"
