#!/usr/bin/env bash
# Proves a surviving mutant equal to its unit under the unit's input contract,
# with a miter of dv/mutants/equiv/<unit>_miter.sv. Usage: equiv.sh ID
set -u
id=$1
root=$(pwd)
IFS=$'\t' read -r _ path line _ unit old new _ < <(grep -P "^$id\t" dv/mutants/mutants.tsv)
miter=$root/dv/mutants/equiv/${unit}_miter.sv
# Engine and depth, abc pdr unless the unit names its own (k-induction
# closes faster where both copies carry a wide CRC)
engine="abc pdr"
depth=20
if [ -f "$root/dv/mutants/equiv/$unit.engine" ]; then
  read -r depth engine <"$root/dv/mutants/equiv/$unit.engine"
fi
# Submodules of the unit, one RTL path a line, when it has any
deps=()
if [ -f "$root/dv/mutants/equiv/$unit.deps" ]; then
  mapfile -t deps < <(grep -v '^\s*$' "$root/dv/mutants/equiv/$unit.deps")
fi
dep_names=""
dep_files=""
for dep in "${deps[@]}"; do
  [ -f "$root/$dep" ] || { echo "equiv: missing $dep" >&2; exit 1; }
  dep_names="$dep_names $(basename "$dep")"
  dep_files="$dep_files
$root/$dep"
done
dir=$root/build/mutants/$id/equiv
rm -rf "$dir"
mkdir -p "$dir"
cp "$root/$path" "$dir/mutant.v"
python3 "$root/dv/mutants/apply.py" "$dir/mutant.v" "$line" "$old" "$new" || exit 1
sed -i "s/^module $unit\b/module ${unit}_mutant/" "$dir/mutant.v"
cat >"$dir/equiv.sby" <<SBY
[options]
mode prove
depth $depth

[engines]
$engine

[script]
read_slang -I . --top ${unit}_miter$dep_names $(basename "$path") mutant.v $(basename "$miter")
prep -top ${unit}_miter
flatten
memory_map
opt -fast

[files]
$root/rtl/lpps_defs.vh$dep_files
$root/$path
$dir/mutant.v
$miter
SBY
cd "$dir" && timeout "${EQUIV_TIMEOUT:-600}" sby -f equiv.sby >sby.log 2>&1 && grep -q "DONE (PASS" sby.log
