#!/usr/bin/env bash
# Runs the tests of dv/coverage/tests.list in Verilator with line, branch and
# cover-point coverage, merges the data and reports it against the limit.
set -u
outdir=build/coverage
list=${COVERAGE_LIST:-dv/coverage/tests.list}
jobs=${JOBS:-2}
mkdir -p "$outdir/obj" "$outdir/data" "$outdir/logs"
rm -f "$outdir"/data/*.dat

for tool in verilator verilator_coverage python3; do
  command -v "$tool" >/dev/null || { echo "coverage: missing tool $tool"; exit 1; }
done

# A line of the coverage list is either a test name of dv/tests.list or a
# test line of its own in the same format
selected=$outdir/selected.txt
grep -v '^\s*#' "$list" | grep -v '^\s*$' | while read -r name rest; do
  if [ -n "$rest" ]; then
    echo "$name $rest"
  else
    grep -E "^$name\s" dv/tests.list || { echo "coverage: $name is not in dv/tests.list" >&2; exit 1; }
  fi
done >"$selected" || exit 1

# One build per top and file lists. The C++ is compiled with little
# optimization, because compile time dominates every test but the top level.
build_key() {
  echo "$1_$2" | tr -c 'A-Za-z0-9_\n' '_'
}
export -f build_key

build_one() {
  local top=$1 lists=$2
  local key dir args=()
  key=$(build_key "$top" "$lists")
  dir=build/coverage/obj/$key
  IFS=',' read -r -a flist <<<"$lists"
  for f in "${flist[@]}"; do args+=(-f "$f"); done
  if verilator --binary --timing --assert --coverage-line --coverage-user --timescale 1ns/1ps \
      -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
      --top-module "$top" dv/coverage/coverage.vlt "${args[@]}" dv/coverage/lpps_cover_points.sv \
      -Mdir "$dir" -o sim --build-jobs 1 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" >"build/coverage/logs/build_$key.log" 2>&1; then
    echo "built $key"
  else
    echo "BUILD FAILED $key (log: build/coverage/logs/build_$key.log)"
  fi
}
export -f build_one

awk '{ print $2, $4 }' "$selected" | sort -u | xargs -P "$jobs" -L 1 bash -c 'build_one "$0" "$1"' \
  | sort >"$outdir/builds.txt"

# Runs. The simulator's random start state maps to Verilator's random reset.
run_one() {
  local name=$1 top=$2 seed=$3 lists=$4
  shift 4
  local key log=build/coverage/logs/$name.log args=()
  key=$(build_key "$top" "$lists")
  for a in "$@"; do
    case "$a" in
      --two-state=*) args+=(+verilator+rand+reset+2) ;;
      *) args+=("$a") ;;
    esac
  done
  if [ -x "build/coverage/obj/$key/sim" ] \
      && timeout "${TEST_TIMEOUT:-1200}" "build/coverage/obj/$key/sim" "+verilator+seed+$seed" \
        "+verilator+coverage+file+build/coverage/data/$name.dat" "${args[@]}" >"$log" 2>&1 \
      && grep -q "TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log"; then
    echo "PASS $name"
  else
    echo "FAIL $name"
  fi
}
export -f run_one

xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$@"' <"$selected" | sort >"$outdir/results.txt"

failed=0
while read -r verdict name; do
  if [ "$verdict" = PASS ]; then
    echo "PASS  $name"
  elif grep -qE "^$name(\s|$)" dv/known_failures.list; then
    echo "KNOWN $name (failing, listed in README known issues)"
  else
    echo "FAIL  $name (log: $outdir/logs/$name.log)"
    failed=1
  fi
done <"$outdir/results.txt"
grep 'BUILD FAILED' "$outdir/builds.txt" && failed=1

# Merge and report
if ! ls "$outdir"/data/*.dat >/dev/null 2>&1; then
  echo "coverage: no coverage data"
  exit 1
fi
verilator_coverage --write "$outdir/merged.dat" "$outdir"/data/*.dat || exit 1
verilator_coverage --write-info "$outdir/merged.info" "$outdir/merged.dat" || exit 1
verilator_coverage --annotate "$outdir/annotated" --annotate-min 1 "$outdir/merged.dat" >/dev/null || exit 1

python3 dv/coverage/report.py "$outdir/merged.info" "$outdir/merged.dat" dv/coverage/exclusions.txt \
  "${COVERAGE_LIMIT:-90}" rtl/lpps_src.f | tee "$outdir/report.txt"
status=${PIPESTATUS[0]}

[ "$failed" -eq 0 ] && [ "$status" -eq 0 ]
