#!/usr/bin/env bash
# Checks that every array on tiles fills at least half of its tiles' bits
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
params=${TILE_FILL_PARAMS:-}
if (($# == 0)); then
  echo "usage: [TILE_FILL_PARAMS=\"PARAM VALUE ...\"] syn/tile_fill.sh UNIT..." >&2
  exit 2
fi
status=0
for unit in "$@"; do
  list=$("$root/syn/ram_list.sh" "$unit" "$params")
  if [[ -z $list ]]; then
    echo "$unit: no array over 4,096 bits"
    continue
  fi
  # Fields: ram NAME DEPTH x WIDTH bits, TILES tiles of ROWS x COLUMNS, ...
  if ! awk -v unit="$unit" '
    $1 != "ram" { print unit ": unparsed line: " $0; bad = 1; next }
    {
      name = $2; bits = $3 * $5; tiles = $7; tile_bits = $10 * $12
      if ($0 ~ /flops$/) { printf "%s: %s, %d bits in flops\n", unit, name, bits; next }
      fill = bits / (tiles * tile_bits)
      verdict = fill >= 0.5 ? "ok" : "UNDER HALF"
      printf "%s: %s, %d x %d on %d tiles of %d x %d, fill %.2f %s\n", unit, name, $3, $5, tiles, $10, $12, fill, verdict
      if (fill < 0.5) bad = 1
    }
    END { exit bad }' <<<"$list"; then
    status=1
  fi
done
exit $status
