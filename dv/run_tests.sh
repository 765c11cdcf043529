#!/usr/bin/env bash
# Runs the tests of dv/tests.list in parallel and prints the closing count.
# Usage: run_tests.sh SIM_RUN [NAME_PATTERN] [TIER]
# TIER landing runs the per-landing tier, all (the default) every test.
set -u
sim_run=$1
pattern=${2:-.}
tier=${3:-all}
list=dv/tests.list
known=dv/known_failures.list
outdir=build/test
mkdir -p "$outdir"
run=$(mktemp -d "$outdir/run.XXXXXX")
results=$run/results.txt

# One simulator thread per test and a test per core. A top-level test took up
# to twice the CPU time at four threads as at one (doc/verification.rst, CI
# cost), and the longest test still ends well inside the CI limit at one.
cores=$(nproc)
threads=${SIM_THREADS:-1}
jobs=${JOBS:-$((cores / threads > 0 ? cores / threads : 1))}

# A full-build top-level test takes up to about 2.2 GB, and the checks that
# CI runs beside the tests need about 9 GB at their peak, so the memory can
# bound the tests at a time below the cores.
mem_gb=$(awk '/^MemTotal:/ { printf "%.1f", $2 / 1048576 }' /proc/meminfo)
mem_jobs=$(awk -v gb="$mem_gb" 'BEGIN { n = int((gb - 9) / 2.2); print (n > 1 ? n : 1) }')
if [ -z "${JOBS:-}" ] && [ "$jobs" -gt "$mem_jobs" ]; then
  jobs=$mem_jobs
fi
export SIM_THREADS=$threads
echo "test: tier $tier, $jobs at a time with SIM_THREADS=$threads on $cores cores and ${mem_gb} GB, results in $results"

# Last times, newest first: this tree's last runs, then the committed list
times_new=$outdir/times.txt
times_old=dv/test_times.txt
last_times() {
  cat "$times_new" "$times_old" 2>/dev/null | grep -v '^#' | awk 'NF >= 3 && !seen[$1]++'
}

# A build is a top, its file lists and the words for the simulator itself
# (those that begin with --), and its tests share one compile. The shortest
# test of a build compiles it while the others wait, because a test that
# starts during the compile would compile again. Then the longest tests
# start first, by their last CPU time, which at one thread is close to the
# wall time and moves less with the load of the machine. A test with no time
# yet counts as ten minutes.
# Each line starts with its tier, landing or regress, which is dropped here
case $tier in
  landing) tiers=landing ;;
  all) tiers='landing|regress' ;;
  *) echo "test: unknown tier $tier"; exit 1 ;;
esac
if grep -v '^\s*#' "$list" | grep -v '^\s*$' | grep -vqE '^(landing|regress)\s'; then
  echo "test: a line of $list has no tier"
  exit 1
fi
# EXCLUDE, a pattern of whole test names, leaves tests out of the run
exclude=${EXCLUDE:-}
grep -v '^\s*#' "$list" | grep -v '^\s*$' | grep -E "^($tiers)\s+\S*($pattern)\S*\s" \
  | { if [ -n "$exclude" ]; then grep -vE "^\S+\s+($exclude)\s"; else cat; fi; } \
  | cut -d' ' -f2- >"$run/selected.txt"
awk 'FILENAME == ARGV[1] { cpu[$1] = $3; next }
  {
    build = $2 " " $4
    for (i = 5; i <= NF; i++) if ($i ~ /^--/) build = build " " $i
    cost = ($1 in cpu) ? cpu[$1] : 600
    key[NR] = build; line[NR] = $0; c[NR] = cost
    if (!(build in first) || cost < c[first[build]]) first[build] = NR
    if (cost > longest[build]) longest[build] = cost
    count[build]++
  }
  END {
    n = 0
    for (b in first) if (count[b] > 1) id[b] = ++n
    for (r in line) {
      b = key[r]
      if (count[b] > 1 && first[b] == r) printf "0 %012.1f lead%d -  %s\n", longest[b], id[b], line[r]
      else printf "1 %012.1f -  %s %s\n", c[r], (count[b] > 1) ? "lead" id[b] : "-", line[r]
    }
  }' <(last_times) "$run/selected.txt" \
  | sort -s -k1,1n -k2,2r | cut -d' ' -f3- >"$run/queue.txt"

run_one() {
  local sim_run=$1 run=$2 lead=$3 wait_for=$4 name=$5 top=$6 seed=$7 lists=$8
  shift 8
  local log=build/test/$name.log verdict=FAIL
  while [ "$wait_for" != - ] && [ ! -e "$run/$wait_for.done" ]; do
    sleep 2
  done
  if /usr/bin/time -f '%e %U %S' -o "$run/$name.time" \
      timeout "${TEST_TIMEOUT:-2400}" "$sim_run" "$log" "$top" "$seed" "$lists" "$@" \
      && grep -q "TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log"; then
    verdict=PASS
  fi
  [ "$lead" != - ] && touch "$run/$lead.done"
  awk -v v=$verdict -v n="$name" '/^[0-9.]+ [0-9.]+ [0-9.]+$/ { w = $1; c = $2 + $3 }
    END { printf "%s %s %.1f %.1f\n", v, n, w, c }' "$run/$name.time"
}
export -f run_one

# A top-level test of a full-size 32-port build takes about 9 GB, so these
# run after the others, HEAVY_JOBS at a time (one unless set), while the
# checks that CI runs beside the tests take the cores that are left.
awk -v heavy="$run/heavy.txt" -v light="$run/light.txt" '
  { print >(($4 == "lpps_tb" && $6 ~ /(^|,)rtl\/lpps_32(_no[a-z]+)?\.f(,|$)/) ? heavy : light) }
' "$run/queue.txt"
touch "$run/heavy.txt" "$run/light.txt"
{
  xargs -r -P "$jobs" -L 1 bash -c 'run_one "$0" "$@"' "$sim_run" "$run" <"$run/light.txt"
  xargs -r -P "${HEAVY_JOBS:-1}" -L 1 bash -c 'run_one "$0" "$@"' "$sim_run" "$run" <"$run/heavy.txt"
} | sort >"$results"

# Times of this run over the last ones
{
  echo "# Wall and CPU seconds of each test in its last run, written by dv/run_tests.sh"
  echo "# at SIM_THREADS=$threads; the runner starts the longest tests first."
  { awk '{ print $2, $3, $4 }' "$results"; last_times; } | awk '!seen[$1]++' | sort -k3,3nr -k1,1
} >"$run/times.txt"
mv "$run/times.txt" "$times_new"

pass=0
fail=0
xfail=0
while read -r verdict name wall cpu; do
  if [ "$verdict" = PASS ]; then
    pass=$((pass + 1))
    echo "PASS  $name ($wall s wall, $cpu s CPU)"
  elif grep -qE "^$name(\s|$)" "$known" 2>/dev/null; then
    xfail=$((xfail + 1))
    echo "KNOWN $name ($wall s wall, $cpu s CPU, failing, listed in $known)"
  else
    fail=$((fail + 1))
    echo "FAIL  $name ($wall s wall, $cpu s CPU, log: $outdir/$name.log)"
  fi
done <"$results"

if [ $((pass + fail + xfail)) -eq 0 ]; then
  echo "no test matched"
  fail=1
fi
awk '{ wall += $3; cpu += $4 } END { printf "test: %.0f s of test wall time and %.0f s of CPU time in all\n", wall, cpu }' "$results"
[ "$xfail" -gt 0 ] && echo "$xfail known failing tests were run and are not counted below"
echo "test: $pass passed, $fail failed"
[ "$fail" -eq 0 ]
