#!/usr/bin/env bash
# Synthesis at the ASAP7 slow corner with gatesyn: synth.sh FILELIST [TOP...]
set -euo pipefail

if [ $# -lt 1 ]; then
  echo "usage: $0 FILELIST [TOP...]" >&2
  exit 2
fi

list=$1
shift
tops=("$@")
if [ ${#tops[@]} -eq 0 ]; then
  tops=(lpps_top)
fi

platform=${PLATFORM_DIR:-${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7}
libdir=$platform/lib/NLDM
lefdir=$platform/lef
threads=${SYNTH_THREADS:-2}
apart=${SYNTH_APART:-}
boxes=${SYNTH_BLACKBOX:-}
through=${SYNTH_THROUGH:-}
through_paths=${SYNTH_THROUGH_PATHS:-8}
sdc=syn/lpps.sdc
build=${SYNTH_BUILD:-build/synth/$(basename "$list" .f)}

# Standard cells of the slow corner, one threshold voltage
cell_libs=("$libdir"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_nldm_*.lib*)
cell_lefs=("$lefdir"/asap7_tech_1x_*.lef "$lefdir"/asap7sc7p5t_28_R_1x_*.lef)
dont_use='*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*'

# File list
# A source whose module has a Liberty view in the platform is a macro model.
# The macro is read from its .lib and .lef instead, so it stays a cell.
includes=()
defines=()
sources=()
macros=()

read_list() {
  local word
  local -a words
  mapfile -t words < <(sed -e 's#//.*##' -e 's/#.*//' "$1" | tr -s ' \t' '\n\n' | sed '/^$/d')
  local index=0
  while [ $index -lt ${#words[@]} ]; do
    word=${words[$index]}
    case $word in
      -f)
        index=$((index + 1))
        read_list "${words[$index]}"
        ;;
      +incdir+*)
        IFS='+' read -r -a parts <<<"${word#+incdir+}"
        includes+=("${parts[@]}")
        ;;
      +define+*)
        IFS='+' read -r -a parts <<<"${word#+define+}"
        defines+=("${parts[@]}")
        ;;
      *)
        local name
        name=$(basename "${word%.*v}")
        if [ -f "$libdir/$name.lib" ]; then
          macros+=("$name")
        else
          sources+=("$word")
        fi
        ;;
    esac
    index=$((index + 1))
  done
}

read_list "$list"

# Macros last, because the first library sets the units
macro_libs=()
macro_lefs=()
for macro in "${macros[@]}"; do
  macro_libs+=("$libdir/$macro.lib")
  macro_lefs+=("$lefdir/$macro.lef")
done

tcl_list() {
  local item
  printf '{'
  for item in "$@"; do
    printf ' {%s}' "$item"
  done
  printf ' }'
}

summarize() {
  local top=$1
  local dir=$2

  echo
  echo "== $top ($list)"
  grep -h '^Note: \[FLOW-04[026]\]' "$dir/synth.log" | sed 's/^Note: \[[A-Z0-9-]*\] /estimate: /; s/; report_estimate.*//'
  awk '/^cells |^registers |^area /' "$dir/results.txt"

  # Endpoints are grouped by the unit their path starts in and the unit it
  # ends in. A unit is the first instance below the top, with generate
  # indices dropped. Kept modules are joined to their cells by a slash.
  awk -v top="$top" '
    function unit(point, cell, count, parts, i, key) {
      cell = point
      sub(/\/[^\/]*$/, "", cell)
      if (cell == point && point !~ /\$/) {
        return "(port)"
      }
      gsub(/\//, ".", cell)
      count = split(cell, parts, ".")
      key = ""
      for (i = 1; i < count; i++) {
        gsub(/\[[^]]*\]/, "", parts[i])
        key = key (key == "" ? "" : ".") parts[i]
        if (parts[i] !~ /^g_/) {
          return key
        }
      }
      return top
    }
    function word(point, name) {
      name = point
      sub(/\/[^\/]*$/, "", name)
      gsub(/\//, ".", name)
      sub(/\$.*$/, "", name)
      gsub(/\[[^]]*\]/, "", name)
      return name
    }
    /^Endpoint / {
      line = $0
      sub(/^Endpoint /, "", line)
      end_point = line
      sub(/, slack .*/, "", end_point)
      slack = line
      sub(/.*, slack /, "", slack)
      sub(/,.*/, "", slack)
      start_point = line
      if (!sub(/.*, from /, "", start_point)) {
        start_point = "(port)"
      }
      slack += 0

      pair = unit(start_point) SUBSEP unit(end_point)
      if (!(pair in worst) || slack < worst[pair]) {
        worst[pair] = slack
        worst_from[pair] = start_point
        worst_to[pair] = end_point
      }
      count[pair]++
      if (slack < 0) {
        failing[pair]++
      }

      words = word(start_point) " -> " word(end_point)
      if (!(words in word_worst) || slack < word_worst[words]) {
        word_worst[words] = slack
      }
    }
    END {
      width = 5
      for (pair in worst) {
        split(pair, units, SUBSEP)
        width = length(units[1]) > width ? length(units[1]) : width
        width = length(units[2]) > width ? length(units[2]) : width
      }
      print ""
      print "Worst setup slack by unit (ps, ideal clock, before buffering)"
      column = "%-" width "s %-" width "s"
      printf column " %9s %9s %9s  %s\n", "start", "end", "slack", "ends", "failing", "worst path"
      for (pair in worst) {
        split(pair, units, SUBSEP)
        printf column " %9.1f %9d %9d  %s -> %s\n", units[1], units[2], worst[pair], count[pair], failing[pair] + 0, worst_from[pair], worst_to[pair] | "sort -g -k3"
      }
      close("sort -g -k3")
      print ""
      print "Worst register groups"
      for (words in word_worst) {
        printf "%9.1f  %s\n", word_worst[words], words | "sort -g | head -20"
      }
      close("sort -g | head -20")
    }
  ' "$dir/from_ports.txt" "$dir/from_registers.txt"
  echo "netlist and reports: $dir"
}

for top in "${tops[@]}"; do
  dir=$build/$top
  mkdir -p "$dir"

  {
    echo "read_liberty -dont_use {$dont_use} $(tcl_list "${cell_libs[@]}")"
    if [ ${#macros[@]} -gt 0 ]; then
      echo "read_liberty $(tcl_list "${macro_libs[@]}")"
    fi
    echo "read_lef $(tcl_list "${cell_lefs[@]}" "${macro_lefs[@]}")"
  } >"$dir/synth.tcl"

  # Registers keep their polarity so that the netlist can be proved against
  # the RTL. Buffer trees to register and macro data pins are built here
  # rather than left to layout, because the path reports below would else be
  # ruled by the unbuffered write buses of the RAM macros.
  if [ -n "$apart" ]; then
    echo "set_keep_hierarchy -ports {$apart}" >>"$dir/synth.tcl"
  fi
  cat >>"$dir/synth.tcl" <<EOF
read_rtl -top $top $(for d in "${includes[@]}"; do printf -- '-include {%s} ' "$d"; done)$(for m in $boxes; do printf -- '-blackbox %s ' "$m"; done)$(for d in "${defines[@]}"; do printf -- '-define {%s} ' "$d"; done)$(tcl_list "${sources[@]}")
set_thread_count $threads
set_reset_inputs rst_n
set_design_rules -same_polarity
set_layout_estimate -figures {pin_trees 4}
read_sdc $sdc
synthesize
report_results > $dir/results.txt
report_estimate -path_count 4 > $dir/estimate.txt
report_cell_usage > $dir/cells.txt
report_checks -path_count 50 > $dir/paths.txt
report_checks -from [all_inputs -no_clocks] -path_count 100000000 -format end > $dir/from_ports.txt
report_checks -from [all_registers -clock_pins] -path_count 100000000 -format end > $dir/from_registers.txt
EOF

  # Port times that the run gave each kept unit, as shares of the period
  if [ -n "$apart" ]; then
    echo "report_borders > $dir/borders.txt" >>"$dir/synth.tcl"
  fi

  # Whole paths through chosen pins, such as the ports of one kept unit
  if [ -n "$through" ]; then
    echo "report_checks -through {$through} -path_count $through_paths > $dir/through.txt" >>"$dir/synth.tcl"
  fi
  echo "write_netlist $dir/$top.v" >>"$dir/synth.tcl"

  echo "synthesis: $top of $list, log in $dir/synth.log"
  gatesyn "$dir/synth.tcl" >"$dir/synth.log" 2>&1 || {
    tail -20 "$dir/synth.log" >&2
    exit 1
  }
  summarize "$top" "$dir" | tee "$dir/summary.txt"
done
