#!/usr/bin/env bash
# Runs the tests of dv/tests.list in parallel and prints the closing count.
# Usage: run_tests.sh SIM_RUN [NAME_PATTERN]
set -u
sim_run=$1
pattern=${2:-.}
list=dv/tests.list
known=dv/known_failures.list
outdir=build/test
mkdir -p "$outdir"

run_one() {
  local sim_run=$1 name=$2 top=$3 seed=$4 lists=$5
  shift 5
  local log=build/test/$name.log
  if timeout "${TEST_TIMEOUT:-2400}" "$sim_run" "$log" "$top" "$seed" "$lists" "$@" \
      && grep -q "TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log"; then
    echo "PASS $name"
  else
    echo "FAIL $name"
  fi
}
export -f run_one

grep -v '^\s*#' "$list" | grep -v '^\s*$' | grep -E "^\S*($pattern)\S*\s" \
  | xargs -P "${JOBS:-$(nproc)}" -L 1 bash -c 'run_one "$0" "$@"' "$sim_run" \
  | sort >"$outdir/results.txt"

pass=0
fail=0
xfail=0
while read -r verdict name; do
  if [ "$verdict" = PASS ]; then
    pass=$((pass + 1))
    echo "PASS  $name"
  elif grep -qE "^$name(\s|$)" "$known" 2>/dev/null; then
    xfail=$((xfail + 1))
    echo "KNOWN $name (failing, listed in README known issues)"
  else
    fail=$((fail + 1))
    echo "FAIL  $name (log: $outdir/$name.log)"
  fi
done <"$outdir/results.txt"

if [ $((pass + fail + xfail)) -eq 0 ]; then
  echo "no test matched"
  fail=1
fi
[ "$xfail" -gt 0 ] && echo "$xfail known failing tests were run and are not counted below"
echo "test: $pass passed, $fail failed"
[ "$fail" -eq 0 ]
