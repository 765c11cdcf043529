#!/usr/bin/env bash
# Runs one 4-port test on a copy of rtl/ with one line replaced, to show
# that a checker fires on it. The product is never changed.
# Usage: dv/sva/plant.sh NAME FILE LINE OLD NEW [PLUSARGS...]
# PLANT_TEST names another test of dv/tests.list (top_random_layout).
set -u
name=$1 file=$2 line=$3 old=$4 new=$5
shift 5
root=$(pwd)
dir=$root/build/planted/$name
rm -rf "$dir"
mkdir -p "$dir"
cp -r "$root/rtl" "$dir/rtl"
ln -s "$root/dv" "$dir/dv"
ln -s "$root/tools" "$dir/tools"
if ! python3 "$root/dv/mutants/apply.py" "$dir/$file" "$line" "$old" "$new"; then
  echo "$name: $file:$line does not hold the given text"
  exit 1
fi
test=${PLANT_TEST:-top_random_layout}
spec=$(grep -E "^\S+\s+$test\s" "$root/dv/tests.list" | cut -d' ' -f3-)
read -r top seed lists extra <<<"$spec"
(cd "$dir" && SIM_CACHE=$dir/cache "$root/tools/sim_test.sh" "$dir/sim.log" "$top" "$seed" "$lists" $extra "$@")
echo "$name: $test exit $?, first messages of the checkers and the testbench:"
grep -m1 -E '^(ERROR|FATAL): dv/sva/' "$dir/sim.log" || echo "$name: no checker fired"
grep -m1 -E '^(ERROR|FATAL): ' "$dir/sim.log" || echo "$name: nothing fired"
