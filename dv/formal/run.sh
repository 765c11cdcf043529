#!/usr/bin/env bash
# Runs every task of dv/formal/*/*.sby and prints one verdict line per task.
# Usage: run.sh [NAME_PATTERN]
set -u
pattern=${1:-.}
outdir=build/formal
mkdir -p "$outdir"

for tool in sby yosys yosys-abc bitwuzla; do
  command -v "$tool" >/dev/null || { echo "formal: missing tool $tool"; exit 1; }
done

# Tasks of one .sby file, from its [tasks] section
tasks_of() {
  awk '/^\[tasks\]/ { on = 1; next } /^\[/ { on = 0 } on && NF { print $1 }' "$1"
}

run_one() {
  local file=$1 task=$2
  local name start=$SECONDS
  name=$(basename "$file" .sby)_$task
  # Paths in a .sby file are relative to its own folder
  (cd "$(dirname "$file")" && timeout "${FORMAL_TIMEOUT:-1800}" sby -f "$(basename "$file")" "$task" -d "$OLDPWD/build/formal/$name") \
    >"build/formal/$name.log" 2>&1
  local status=$? seconds=$((SECONDS - start))
  if [ $status -eq 0 ]; then
    echo "PASS $name ($seconds s)"
  elif [ $status -eq 124 ]; then
    echo "FAIL $name TIMEOUT after $seconds s"
  else
    echo "FAIL $name $(grep -o 'DONE ([A-Z]*' "build/formal/$name.log" | tail -1 | cut -c7-) ($seconds s)"
  fi
}
export -f run_one

for file in dv/formal/*/*.sby; do
  for task in $(tasks_of "$file"); do
    name=$(basename "$file" .sby)_$task
    if [[ $name =~ $pattern ]]; then
      echo "$file $task"
    fi
  done
done | xargs -P "${JOBS:-2}" -L 1 bash -c 'run_one "$0" "$1"' \
  | sort >"$outdir/results.txt"

pass=$(grep -c '^PASS' "$outdir/results.txt")
fail=$(grep -c -v '^PASS' "$outdir/results.txt")
cat "$outdir/results.txt"
if [ $((pass + fail)) -eq 0 ]; then
  echo "formal: no task matched"
  exit 1
fi
echo "formal: $pass passed, $fail failed"
[ "$fail" -eq 0 ]
