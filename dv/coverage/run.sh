#!/usr/bin/env bash
# Coverage run of dv/coverage/tests.list in Verilator
set -u
outdir=${COVERAGE_DIR:-build/coverage}
export outdir
list=${COVERAGE_LIST:-dv/coverage/tests.list}
jobs=${JOBS:-$(($(nproc) / 2))}
build_jobs=${BUILD_JOBS:-$jobs}
mkdir -p "$outdir/obj" "$outdir/data" "$outdir/logs"
rm -f "$outdir"/data/*.dat "$outdir"/merged.* "$outdir"/family_*.info "$outdir/report.txt"

for tool in verilator verilator_coverage python3; do
  command -v "$tool" >/dev/null || { echo "coverage: missing tool $tool"; exit 1; }
done

# Every name of the coverage list must be a per-landing test of dv/tests.list,
# so that coverage measures what CI runs on each landing
selected=$outdir/selected.txt
grep -v '^\s*#' "$list" | grep -v '^\s*$' | while read -r name rest; do
  if [ -n "$rest" ]; then
    echo "coverage: $list gives $name a test line of its own; name a landing test of dv/tests.list" >&2
    exit 1
  fi
  grep -E "^landing\s+$name\s" dv/tests.list | cut -d' ' -f2- | grep . \
    || { echo "coverage: $name is not a landing test of dv/tests.list" >&2; exit 1; }
done >"$selected" || exit 1

build_key() {
  echo "$1_$2" | tr -c 'A-Za-z0-9_\n' '_'
}
export -f build_key

# Modules are kept apart (-fno-inline) so that a unit repeated per port is
# compiled once, and wires are not substituted into their readers (-fno-gate),
# which otherwise copies every SECDED syndrome tree into each corrected bit.
# Short unroll limits keep the testbench's per-bit loops as loops.
# Split output, because otherwise Verilator's makefile compiles a build as one
# translation unit (97 MB for the die-level testbench) that only one compiler
# job can work on.
split=${COVERAGE_SPLIT:-20000}
split_cfuncs=${COVERAGE_SPLIT_CFUNCS:-2000}
opt=${COVERAGE_OPT:-OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0}
export split split_cfuncs opt

build_one() {
  local top=$1 lists=$2
  local key dir args=()
  key=$(build_key "$top" "$lists")
  dir=$outdir/obj/$key
  IFS=',' read -r -a flist <<<"$lists"
  for f in "${flist[@]}"; do args+=(-f "$f"); done
  build_threads=1
  [[ $lists == *dv/top/* || $lists == *dv/die/* ]] && build_threads=${TOP_BUILD_JOBS:-2}
  if /usr/bin/time -f '%e %U %S' -o "$outdir/logs/build_$key.time" \
    verilator --binary --timing --assert --coverage-line --coverage-user --timescale 1ns/1ps \
      -Wno-fatal -Wno-lint -Wno-style --x-assign fast --x-initial unique \
      -fno-inline -fno-gate --unroll-count 4 --unroll-stmts 64 \
      --output-split "$split" --output-split-cfuncs "$split_cfuncs" \
      --top-module "$top" dv/coverage/coverage.vlt "${args[@]}" dv/coverage/lpps_cover_points.sv \
      -Mdir "$dir" -o sim --build-jobs "$build_threads" -MAKEFLAGS "$opt" \
      >"$outdir/logs/build_$key.log" 2>&1; then
    awk -v k="$key" '{ printf "built %s in %.0f s, %.1f CPU minutes\n", k, $1, ($2 + $3) / 60 }' \
      "$outdir/logs/build_$key.time"
    touch "$dir/.built"
  else
    echo "BUILD FAILED $key (log: $outdir/logs/build_$key.log)"
    touch "$dir/.failed"
  fi
}
export -f build_one

# The top-level and die-level builds take longest, so they start first and
# compile with two jobs each. The tests of a build start as soon as it is
# built, while the other builds go on.
order=$outdir/build_order.txt
awk '{ print $2, $4 }' "$selected" | sort -u | awk '{ print ($2 ~ /dv\/(top|die)\//) ? 0 : 1, $0 }' \
  | sort -k1,1n -k2 | cut -d' ' -f2- >"$order"
while read -r top lists; do
  rm -f "$outdir/obj/$(build_key "$top" "$lists")"/.{built,failed}
done <"$order"
xargs -P "$build_jobs" -L 1 bash -c 'build_one "$0" "$1"' <"$order" >"$outdir/builds.txt" &
builder=$!
export builder

# Runs. The simulator's random start state maps to Verilator's random reset.
# A failing test's data is dropped, known failures included, so that nothing
# counts as covered by a run that did not pass.
run_one() {
  local name=$1 top=$2 seed=$3 lists=$4
  shift 4
  local key log=$outdir/logs/$name.log args=() start
  key=$(build_key "$top" "$lists")
  for a in "$@"; do
    case "$a" in
      --two-state=*) args+=(+verilator+rand+reset+2) ;;
      *) args+=("$a") ;;
    esac
  done
  # Wait for the build, and give up if the builds ended without it
  until [ -e "$outdir/obj/$key/.built" ] || [ -e "$outdir/obj/$key/.failed" ]; do
    kill -0 "$builder" 2>/dev/null || [ -e "$outdir/obj/$key/.built" ] || break
    sleep 5
  done
  start=$(date +%s)
  rm -f "$outdir/logs/$name.time"
  if [ -e "$outdir/obj/$key/.built" ] && [ -x "$outdir/obj/$key/sim" ] \
      && /usr/bin/time -f '%U %S' -o "$outdir/logs/$name.time" \
        timeout "${TEST_TIMEOUT:-1200}" "$outdir/obj/$key/sim" "+verilator+seed+$seed" \
        "+verilator+coverage+file+$outdir/data/$name.dat" "${args[@]}" >"$log" 2>&1 \
      && grep -q "TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log"; then
    verdict=PASS
  else
    rm -f "$outdir/data/$name.dat"
    verdict=FAIL
  fi
  cpu=$(awk 'NF == 2 && $1 ~ /^[0-9.]+$/ { printf "%.0f", $1 + $2 }' "$outdir/logs/$name.time" 2>/dev/null)
  echo "$verdict $name $(($(date +%s) - start)) ${cpu:-?}"
}
export -f run_one

# Tests in the order in which their builds are expected to finish: the
# top-level build first, then the unit builds in their queue order, and the
# die-level build, the longest, last
awk 'NR == FNR { rank[$1 " " $2] = ($2 ~ /dv\/die\//) ? 1000 : NR; next }
     { print rank[$2 " " $4], $0 }' "$order" "$selected" | sort -s -k1,1n | cut -d' ' -f2- \
  | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$@"' | sort -k2 >"$outdir/results.txt"
wait "$builder"
cat "$outdir/builds.txt"

pass=0
fail=0
while read -r verdict name seconds cpu; do
  if [ "$verdict" = PASS ]; then
    pass=$((pass + 1))
    echo "PASS  $name (${seconds} s, ${cpu} CPU s)"
  elif grep -qE "^$name(\s|$)" dv/known_failures.list; then
    echo "KNOWN $name (failing, listed in dv/known_failures.list)"
  else
    fail=$((fail + 1))
    echo "FAIL  $name (log: $outdir/logs/$name.log)"
  fi
done <"$outdir/results.txt"
grep -q 'BUILD FAILED' "$outdir/builds.txt" && fail=$((fail + 1))
echo "coverage: $pass passed, $fail failed"

# Merge and report
if ! ls "$outdir"/data/*.dat >/dev/null 2>&1; then
  echo "coverage: no coverage data"
  exit 1
fi
verilator_coverage --write "$outdir/merged.dat" "$outdir"/data/*.dat || exit 1
verilator_coverage --write-info "$outdir/merged.info" "$outdir/merged.dat" || exit 1
verilator_coverage --annotate "$outdir/annotated" --annotate-min 1 "$outdir/merged.dat" >/dev/null || exit 1

# The 32-port family on its own, from the tests whose build reads one of its
# file lists, and the rest for the points that only the family's builds have
family_data=()
other_data=()
while read -r name _ _ lists _; do
  [ -f "$outdir/data/$name.dat" ] || continue
  if [[ ,$lists, == *,rtl/lpps_32* ]]; then
    family_data+=("$outdir/data/$name.dat")
  else
    other_data+=("$outdir/data/$name.dat")
  fi
done <"$selected"
family_info=()
if [ ${#family_data[@]} -gt 0 ]; then
  verilator_coverage --write-info "$outdir/family_32.info" "${family_data[@]}" || exit 1
  family_info+=("$outdir/family_32.info")
  if [ ${#other_data[@]} -gt 0 ]; then
    verilator_coverage --write-info "$outdir/family_16.info" "${other_data[@]}" || exit 1
    family_info+=("$outdir/family_16.info")
  fi
fi

python3 dv/coverage/report.py "$outdir/merged.info" "$outdir/data" dv/coverage/exclusions.txt \
  "${COVERAGE_LIMIT:-90}" rtl/lpps_src.f dv/known_failures.list "${family_info[@]}" \
  | tee "$outdir/report.txt"
status=${PIPESTATUS[0]}

[ "$fail" -eq 0 ] && [ "$status" -eq 0 ]
