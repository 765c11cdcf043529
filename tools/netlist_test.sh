#!/usr/bin/env bash
# Top-level test on the gatesyn netlist of the layout build: netlist_test.sh [PLUSARGS...]
set -euo pipefail

units="lpps_slot_phase lpps_ing lpps_ibuf lpps_disp lpps_isch lpps_plane lpps_ecred lpps_reasm lpps_reseq lpps_csr"
build=build/netlist
netlist=$build/synth/lpps_top/lpps_top.v
log=$build/sim.log
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell
seed=${NETLIST_SEED:-1}
threads=${SIM_THREADS:-1}
plusargs=("$@")
if [ ${#plusargs[@]} -eq 0 ]; then
  plusargs=(+TEST=smoke)
fi

mkdir -p "$build"

# Time and peak memory of a step, from GNU time
measure() {
  local name=$1
  awk -v name="$name" -F': ' '
    /Elapsed \(wall clock\)/ { wall = $2 }
    /Maximum resident set size/ { rss = $2 }
    END { printf "%s: %s wall, %.2f GB peak resident\n", name, wall, rss / 1048576 }
  ' "$build/$name.time"
}

# Synthesis with the units kept apart
# NETLIST_SYNTH=0 reuses the netlist of an earlier run.
if [ "${NETLIST_SYNTH:-1}" != 0 ]; then
  rm -f "$netlist"
  if ! (
    ulimit -v 10000000
    SYNTH_BUILD=$build/synth SYNTH_APART=$units \
      /usr/bin/time -v -o "$build/synthesis.time" bash tools/synth.sh rtl/lpps_layout.f
  ) >"$build/synthesis.out" 2>&1; then
    tail -20 "$build/synthesis.out" >&2
    echo "netlist test: synthesis failed" >&2
    exit 1
  fi
  measure synthesis
fi

if [ ! -s "$netlist" ]; then
  echo "netlist test: no netlist at $netlist" >&2
  exit 1
fi
cell_models=("$cells"/*RVT*.v "$cells/empty.v")
for model in "${cell_models[@]}"; do
  if [ ! -s "$model" ]; then
    echo "netlist test: missing cell model $model" >&2
    exit 1
  fi
done

# Simulation from X
# The bound checkers of dv/sva are left out, because they read signals inside the units
# that synthesis renames or removes.
sources=(
  +define+LPPS_LAYOUT
  +define+LPPS_NETLIST
  +incdir+rtl
  +incdir+rtl/lib
  -f rtl/lpps_macros.f
  "${cell_models[@]}"
  "$netlist"
  -f dv/top/tb.f
)
cache=$build/sim_cache
rm -rf "$cache"

status=0
(
  ulimit -v 12000000
  /usr/bin/time -v -o "$build/compile.time" \
    poppy elab --timescale 1ns/1ps -nospecify --cache "$cache" --threads "$threads" "${sources[@]}" --top lpps_tb
) >"$build/compile.log" 2>&1 || status=$?
measure compile
if [ $status -ne 0 ]; then
  tail -20 "$build/compile.log" >&2
  echo "netlist test: compile failed with exit $status" >&2
  exit 1
fi

(
  ulimit -v 12000000
  /usr/bin/time -v -o "$build/run.time" \
    poppy sim --timescale 1ns/1ps -nospecify --cache "$cache" --threads "$threads" "${sources[@]}" --top lpps_tb \
    --seed "$seed" "${plusargs[@]}"
) >"$log" 2>&1 || status=$?
measure run
grep -h '^figure: ' "$log" || true

if [ $status -ne 0 ] || ! grep -q 'TEST PASSED' "$log" || grep -q 'TEST FAILED' "$log"; then
  tail -40 "$log" >&2
  echo "netlist test: FAILED (exit $status, log $log)" >&2
  exit 1
fi
grep -h 'TEST PASSED' "$log"
echo "netlist test: passed, log $log"
