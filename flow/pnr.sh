#!/usr/bin/env bash
# Layout of units of the 4-port builds: flow/pnr.sh UNIT...
set -uo pipefail

: "${PNR_SYNTH:?}" "${PNR_FLOW:?}" "${PNR_EQUIV:?}"
root=$(pwd)
status=0

for unit in "$@"; do
  dir=$root/build/pnr/$unit
  rm -rf "$dir" "$root"/build/pnr/{logs,objects,reports,results}/asap7/lpps_layout/"$unit"
  mkdir -p "$dir"
  echo "layout: $unit, logs in $dir"

  # Synthesis
  if ! eval "$PNR_SYNTH LAYOUT_UNIT=$unit" >"$dir/synth.log" 2>&1; then
    echo "layout: $unit synthesis FAILED"
    tail -5 "$dir/synth.log"
    status=1
    continue
  fi

  # Place and route
  if ! eval "$PNR_FLOW LAYOUT_UNIT=$unit SYNTH_NETLIST_FILES=$dir/netlist.v finish" >"$dir/flow.log" 2>&1; then
    echo "layout: $unit flow FAILED"
    grep -m 3 '^\[ERROR\|^Error' "$dir/flow.log"
    status=1
    continue
  fi

  python3 flow/check.py "$unit" || status=1

  # Equivalence of the routed netlist
  if ! $PNR_EQUIV "$unit" >"$dir/equiv.log" 2>&1; then
    echo "layout: $unit equivalence FAILED"
    tail -5 "$dir/equiv.log"
    status=1
  fi
done

python3 flow/check.py --table "$@"
exit $status
