#!/usr/bin/env bash
# eqcheck of a routed unit against its RTL: equiv.sh UNIT
set -euo pipefail

unit=$1
root=$(pwd)
work=$root/build/pnr
dir=$work/$unit/equiv
routed=$work/results/asap7/lpps_layout/$unit/6_final.v
cores=${NUM_CORES:-2}
config() {
  make --no-print-directory -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/flow/config.mk" LAYOUT_UNIT="$unit" "print-$1" | sed -n "s/^$1: //p"
}
libs=$(config WC_LIB_FILES)
top=$(config DESIGN_NAME)

rm -rf "$dir"
mkdir -p "$dir/in"
echo "no answer" >"$work/$unit/equiv.result"

# Reference from the same sources and defines as the layout
make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/flow/config.mk" LAYOUT_UNIT="$unit" \
  NUM_CORES="$cores" YOSYS_EXE="$(command -v gatesyn)" RUN_YOSYS_ARGS="--orfs -ref $dir/in/ref.v" run-yosys

# eqcheck refuses links and inputs in its own folder
cp "$routed" "$dir/in/net.v"
cp -r "$work/$unit/stages" "$dir/in/stages"

{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  printf "'%s', " $libs | sed 's/, $//'
  echo "]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "threads: $cores"
  echo "budget_wall_s: 3600"
  echo "report_json: 'report.json'"
} >"$dir/job.yaml"

cd "$dir"
if eqcheck --config job.yaml; then
  echo "equivalent" >"$work/$unit/equiv.result"
else
  code=$?
  case $code in
    1) echo "not equivalent" >"$work/$unit/equiv.result" ;;
    *) echo "no answer (exit $code)" >"$work/$unit/equiv.result" ;;
  esac
  exit 1
fi
