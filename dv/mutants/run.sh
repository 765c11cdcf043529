#!/usr/bin/env bash
# Applies each mutant of the table to a copy of rtl/ and runs its tests.
# Usage: run.sh SIM_RUN [UNIT_PATTERN]
# A mutant is killed when one of its tests fails in the simulator (a check,
# an assertion or the testbench's cycle watchdog). A build error or a
# wall-clock time-out is not a kill.
set -u
sim_run=$1
pattern=${2:-.}
table=dv/mutants/mutants.tsv
root=$(pwd)
work=build/mutants
mkdir -p "$work"

run_mutant() {
  local root=$1 sim_run=$2 id=$3 path=$4 line=$5 unit=$6 old=$7 new=$8 tests=$9
  local dir=$root/build/mutants/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/rtl"
  ln -s "$root/dv" "$dir/dv"
  ln -s "$root/tools" "$dir/tools"
  if ! python3 "$root/dv/mutants/apply.py" "$dir/$path" "$line" "$old" "$new"; then
    echo "STALE    $id $path:$line no longer holds the drawn text"
    return
  fi
  local test spec top seed lists extra log rc
  for test in ${tests//,/ }; do
    spec=$(grep -E "^\S+\s+$test\s" "$root/dv/tests.list" | head -1 | cut -d' ' -f2-)
    if [ -z "$spec" ]; then
      echo "NOTEST   $id $unit ($test is not in dv/tests.list)"
      return
    fi
    read -r _ top seed lists extra <<<"$spec"
    log=$dir/$test.log
    (cd "$dir" && SIM_CACHE=$dir/cache timeout "${MUTANT_TIMEOUT:-900}" "$root/$sim_run" "$log" "$top" "$seed" "$lists" $extra)
    rc=$?
    if [ "$rc" -eq 124 ]; then
      echo "TIMEOUT  $id $unit ($test, wall clock, not a kill)"
      return
    fi
    # Only the testbench's own verdict counts: a failed check, an assertion
    # or its cycle watchdog, with the simulator's exit of 0 or 1. A build
    # error, a crash or a killed simulator is no verdict at all. The first
    # kill ends the row, so its later tests are not run.
    if [ "$rc" -le 1 ] && grep -qE "TEST FAILED|^(ERROR|FATAL): " "$log"; then
      echo "KILLED   $id $unit ($test)"
      rm -rf "$dir/rtl" "$dir/cache"
      return
    fi
    if grep -qiE "syntax error|is not declared|elaboration error|cannot find|unknown module|: error: " "$log"; then
      echo "NOBUILD  $id $unit"
      return
    fi
    if ! grep -q "TEST PASSED" "$log" || [ "$rc" -ne 0 ]; then
      echo "NOVERDICT $id $unit ($test, exit $rc)"
      return
    fi
  done
  if grep -qE "^$id\s" "$root/dv/mutants/equivalent.txt" 2>/dev/null; then
    if (cd "$root" && bash dv/mutants/equiv.sh "$id"); then
      echo "EQUIV    $id $unit (proved equal under its input contract)"
    else
      echo "SURVIVED $id $unit ($tests; equivalence proof failed)"
    fi
  elif grep -qE "^$id\s" "$root/dv/mutants/waivers.txt" 2>/dev/null; then
    echo "WAIVED   $id $unit"
  else
    echo "SURVIVED $id $unit ($tests)"
  fi
}
export -f run_mutant

# Each verdict with the seconds its mutant took
run_timed() {
  local start=$SECONDS verdict
  verdict=$(run_mutant "$@")
  echo "$verdict, $((SECONDS - start)) s"
}
export -f run_timed

# One simulator thread per mutant, and a mutant per core
export SIM_THREADS=${SIM_THREADS:-1}
jobs=${JOBS:-$(($(nproc) / SIM_THREADS > 0 ? $(nproc) / SIM_THREADS : 1))}

grep -E '^M[0-9]' "$table" | awk -F'\t' -v p="$pattern" '$5 ~ p' \
  | while IFS=$'\t' read -r id path line kind unit old new tests; do
      printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$root" "$sim_run" "$id" "$path" "$line" "$unit" "$old" "$new" "$tests" ""
    done \
  | xargs -0 -n 10 -P "$jobs" bash -c 'run_timed "$0" "$@"' \
  | sort -k2 >"$work/results.txt"

cat "$work/results.txt"
killed=$(grep -c '^KILLED' "$work/results.txt")
waived=$(grep -c '^WAIVED' "$work/results.txt")
equal=$(grep -c '^EQUIV' "$work/results.txt")
other=$(grep -vcE '^(KILLED|WAIVED|EQUIV)' "$work/results.txt")
total=$((killed + waived + equal + other))
echo "mutants: $total run, $killed killed, $equal proved equivalent, $waived waived, $other not killed"
[ "$total" -gt 0 ] && [ "$other" -eq 0 ]
