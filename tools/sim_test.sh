#!/usr/bin/env bash
# Runs one testbench in the simulator: sim_test.sh LOG TOP SEED FILELISTS [PLUSARGS...]
# FILELISTS is a comma-separated list of .f files. Extra words starting with
# --two-state are passed to the simulator for a random start state.
# SIM_THREADS sets the simulator's threads for the test (1 if unset).
set -u
log=$1
top=$2
seed=$3
lists=$4
shift 4

args=()
IFS=',' read -r -a flist <<<"$lists"
for f in "${flist[@]}"; do
  args+=(-f "$f")
done

extra=()
for a in "$@"; do
  case "$a" in
    --two-state=*) extra+=("$a" --two-state-module lpps_top) ;;
    *) extra+=("$a") ;;
  esac
done

mkdir -p "$(dirname "$log")"
cache=${SIM_CACHE:-build/sim_cache}
mkdir -p "$cache"
poppy sim --timescale 1ns/1ps --cache "$cache" --threads "${SIM_THREADS:-1}" "${args[@]}" --top "$top" --seed "$seed" "${extra[@]}" >"$log" 2>&1
