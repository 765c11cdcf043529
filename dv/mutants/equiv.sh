#!/usr/bin/env bash
# Proves a surviving mutant equal to its unit under the unit's input contract,
# with a miter of dv/mutants/equiv/<unit>_miter.sv. Usage: equiv.sh ID
set -u
id=$1
root=$(pwd)
IFS=$'\t' read -r _ path line _ unit old new _ < <(grep -P "^$id\t" dv/mutants/mutants.tsv)
miter=$root/dv/mutants/equiv/${unit}_miter.sv
dir=$root/build/mutants/$id/equiv
rm -rf "$dir"
mkdir -p "$dir"
cp "$root/$path" "$dir/mutant.v"
python3 "$root/dv/mutants/apply.py" "$dir/mutant.v" "$line" "$old" "$new" || exit 1
sed -i "s/^module $unit\b/module ${unit}_mutant/" "$dir/mutant.v"
cat >"$dir/equiv.sby" <<SBY
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . --top ${unit}_miter $(basename "$path") mutant.v $(basename "$miter")
prep -top ${unit}_miter
flatten
memory_map
opt -fast

[files]
$root/rtl/lpps_defs.vh
$root/$path
$dir/mutant.v
$miter
SBY
cd "$dir" && timeout "${EQUIV_TIMEOUT:-600}" sby -f equiv.sby >sby.log 2>&1 && grep -q "DONE (PASS" sby.log
