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
# Build defines of the proof, when the unit names them
define_opts=""
if [ -f "$root/dv/mutants/equiv/$unit.defines" ]; then
  for define in $(cat "$root/dv/mutants/equiv/$unit.defines"); do
    define_opts="$define_opts -D $define"
  done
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
# A unit whose mutants change only a combinational term can name the method
# struct: the mutated copy is then proved equal to the design gate by gate,
# state matched to state, which holds under any input and needs no miter.
if [ "$(cat "$root/dv/mutants/equiv/$unit.method" 2>/dev/null)" = struct ]; then
  dep_paths=""
  for dep in "${deps[@]}"; do dep_paths="$dep_paths $root/$dep"; done
  # Reads one copy flat and stashes it under NAME: NAME TOP FILE
  stash_copy() {
    echo "read_slang -I $root/rtl -I $root/rtl/lib$define_opts --top $2 $dep_paths $3
      prep -top $2
      flatten
      async2sync
      rename $2 $1
      design -stash $1"
  }
  cd "$dir" && timeout "${EQUIV_TIMEOUT:-600}" yosys -p "
    $(stash_copy design_copy "$unit" "$root/$path")
    $(stash_copy mutant_copy "${unit}_mutant" mutant.v)
    design -copy-from design_copy -as design_copy design_copy
    design -copy-from mutant_copy -as mutant_copy mutant_copy
    equiv_make design_copy mutant_copy equiv
    hierarchy -top equiv
    equiv_simple -undef
    equiv_induct -undef
    equiv_status -assert" >equiv.log 2>&1 && grep -q "are proven and 0 are unproven" equiv.log
  exit
fi
# A part select with a signal index leaves x bits beyond the vector, which
# the prover refuses. They are freed in both copies, which can only make a
# proof harder.
cat >"$dir/equiv.sby" <<SBY
[options]
mode prove
depth $depth

[engines]
$engine

[script]
read_slang -I .$define_opts --top ${unit}_miter$dep_names $(basename "$path") mutant.v $(basename "$miter")
prep -top ${unit}_miter
flatten
memory_map
opt -fast
techmap t:\$shiftx
setundef -anyseq

[files]
$root/rtl/lpps_defs.vh$dep_files
$root/$path
$dir/mutant.v
$miter
SBY
cd "$dir" && timeout "${EQUIV_TIMEOUT:-600}" sby -f equiv.sby >sby.log 2>&1 && grep -q "DONE (PASS" sby.log
