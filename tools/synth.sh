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

# summarize TOP DIR [LOG]
summarize() {
  local top=$1
  local dir=$2
  local log=$dir/${3:-synth}.log

  echo
  echo "== $top ($list)"
  if [ "${3:-}" = buffer ]; then
    echo "units as synthesized alone, buffer trees on the nets of the top"
  fi
  grep -h '^Note: \[FLOW-04[026]\]' "$log" | sed 's/^Note: \[[A-Z0-9-]*\] /estimate: /; s/; report_estimate.*//'
  awk '/^cells |^registers |^area |^cpu |^peak /' "$dir/results.txt"

  # Endpoints are grouped by the unit their path starts in and the unit it
  # ends in. A unit is the first instance below the top, with generate
  # indices dropped. Kept modules are joined to their cells by a slash, and
  # a cell inside one belongs to the instance path before the slash.
  awk -v top="$top" '
    function unit(point, cell, count, parts, i, key) {
      cell = point
      sub(/\/[^\/]*$/, "", cell)
      if (cell == point && point !~ /\$/) {
        return "(port)"
      }
      if (cell ~ /\//) {
        sub(/\/.*$/, "", cell)
        gsub(/\[[^]]*\]/, "", cell)
        return cell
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
      print "Worst setup slack by unit (ps, ideal clock, wires by fan-out)"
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

library_lines() {
  echo "read_liberty -dont_use {$dont_use} $(tcl_list "${cell_libs[@]}")"
  if [ ${#macros[@]} -gt 0 ]; then
    echo "read_liberty $(tcl_list "${macro_libs[@]}")"
  fi
  echo "read_lef $(tcl_list "${cell_lefs[@]}" "${macro_lefs[@]}")"
}

# read_rtl of the file list: TOP [OPTION...]
rtl_line() {
  local top=$1
  shift
  echo "read_rtl -top $top $* $(for d in "${includes[@]}"; do printf -- '-include {%s} ' "$d"; done)$(for m in $boxes; do printf -- '-blackbox %s ' "$m"; done)$(for d in "${defines[@]}"; do printf -- '-define {%s} ' "$d"; done)$(tcl_list "${sources[@]}")"
}

# Registers keep their polarity so that the netlist can be proved against
# the RTL. Buffer trees to register and macro data pins are built here
# rather than left to layout, because the path reports below would else be
# ruled by the unbuffered write buses of the RAM macros.
map_lines() {
  local dir=$1
  cat <<EOF
set_thread_count $threads
set_reset_inputs rst_n
set_design_rules -same_polarity
set_layout_estimate -figures {pin_trees 4}
read_sdc $sdc
synthesize
report_results > $dir/results.txt
report_estimate -path_count 4 > $dir/estimate.txt
report_cell_usage > $dir/cells.txt
EOF
}

check_lines() {
  local dir=$1
  cat <<EOF
report_checks -path_count 50 > $dir/paths.txt
report_checks -from [all_inputs -no_clocks] -path_count 100000000 -format end > $dir/from_ports.txt
report_checks -from [all_registers -clock_pins] -path_count 100000000 -format end > $dir/from_registers.txt
EOF

  # Whole paths through chosen pins, such as the ports of one kept unit
  if [ -n "$through" ]; then
    echo "report_checks -through {$through} -path_count $through_paths > $dir/through.txt"
  fi
}

run_gatesyn() {
  gatesyn "$1" >"$2" 2>&1 || {
    tail -20 "$2" >&2
    exit 1
  }
}

# Bottom-up: each kept unit is mapped alone for every set of parameters
# with which the top places it, against the unit budgets of the SDC. The top
# is mapped around boxes and then buffered and timed with those netlists.
bottom_up() {
  local top=$1
  local dir=$2
  local name module values parameters pair base value netlists unit_dir
  local -a variants

  {
    library_lines
    rtl_line "$top" -boxes_by_parameters $(for m in $apart; do printf -- '-blackbox %s ' "$m"; done)
    map_lines "$dir"
    echo "write_netlist $dir/$top.v"
  } >"$dir/synth.tcl"
  echo "synthesis: $top of $list around boxes, log in $dir/synth.log"
  run_gatesyn "$dir/synth.tcl" "$dir/synth.log"

  # The notes of the run list only the first boxes, so the names and
  # parameters of all of them are taken from the box list of a reference.
  gatesyn ref --top "$top" --boxes-by-parameters \
    $(for m in $apart "${macros[@]}" $boxes; do printf -- '--blackbox %s ' "$m"; done) \
    $(for d in "${includes[@]}"; do printf -- '-I%s ' "$d"; done)$(for d in "${defines[@]}"; do printf -- '-D%s ' "$d"; done) \
    "${sources[@]}" -o "$dir/boxes_ref.v" >"$dir/boxes_ref.log" 2>&1 || {
    tail -20 "$dir/boxes_ref.log" >&2
    exit 1
  }
  mapfile -t variants < <(sed -n 's/^\/\/ \([^ :]*\): \([^ ]*\) #(\(.*\))$/\1 \2 \3/p' "$dir/boxes_ref.v.boxes" | sort -u)
  if [ ${#variants[@]} -eq 0 ]; then
    echo "no kept unit of $apart found in $top" >&2
    exit 1
  fi

  netlists=()
  for line in "${variants[@]}"; do
    read -r name module values <<<"$line"
    parameters=""
    for pair in $(echo "$values" | sed -e "s/\.\([A-Za-z_0-9]*\)([0-9]*'s\{0,1\}\([bdh]\)\([0-9a-fA-F_]*\))/\1=\2\3/g" -e 's/,/ /g'); do
      case ${pair#*=} in
        b*) base=2 ;;
        d*) base=10 ;;
        h*) base=16 ;;
        *)
          echo "unknown parameter value in: $line" >&2
          exit 1
          ;;
      esac
      value=${pair#*=}
      parameters+="-parameter {${pair%%=*}=$((${base}#${value:1}))} "
    done

    unit_dir=$dir/units/$name
    netlists+=("$unit_dir/$name.v")
    if [ "${SYNTH_REUSE_UNITS:-0}" = 1 ] && [ -s "$unit_dir/$name.v" ] && [ -s "$unit_dir/summary.txt" ]; then
      echo "reused: $name from $unit_dir"
      continue
    fi
    mkdir -p "$unit_dir"
    {
      library_lines
      rtl_line "$module" "$parameters"
      map_lines "$unit_dir"
      check_lines "$unit_dir"
      echo "write_netlist $unit_dir/$name.v"
    } >"$unit_dir/synth.tcl"
    echo "synthesis: $name ($module) alone, log in $unit_dir/synth.log"
    run_gatesyn "$unit_dir/synth.tcl" "$unit_dir/synth.log"
    sed -i "s/^module $module(/module $name(/" "$unit_dir/$name.v"
    summarize "$name" "$unit_dir" >"$unit_dir/summary.txt"
    grep -h '^estimate: .*clock' "$unit_dir/summary.txt" | sed "s/^/$name: /"
  done

  # Top-level buffering around fixed units
  # The unit netlists are read back as sources, kept by their box names and
  # their instances put under dont_touch, so no unit cell is mapped again or
  # resized. Synthesis still adds buffers and inverters on nets inside units.
  # SYNTH_KEEP_UNIT_NETS=1 also puts every net inside a unit under
  # dont_touch, so that only nets of the top and their legs into the units
  # are buffered, at about twice the CPU time.
  local boxes_kept
  boxes_kept=$(for line in "${variants[@]}"; do echo "${line%% *}"; done | tr '\n' ' ')
  {
    library_lines
    echo "read_rtl -top $top $(tcl_list "$dir/$top.v" "${netlists[@]}")"
    echo "set_keep_hierarchy -ports {$boxes_kept}"
    map_lines "$dir" | sed '/^synthesize$/,$d'
    echo "foreach box {$boxes_kept} {"
    echo "  set_dont_touch [get_cells -filter \"ref_name == \$box\" *]"
    echo "}"
    if [ "${SYNTH_KEEP_UNIT_NETS:-0}" = 1 ]; then
      cat <<'EOF'
set unit_nets {}
foreach net [get_nets -hierarchical *] {
  if {[string first / [get_full_name $net]] >= 0} {
    lappend unit_nets $net
  }
}
puts "nets kept inside units: [llength $unit_nets]"
set_dont_touch $unit_nets
EOF
    fi
    map_lines "$dir" | sed '1,/^read_sdc /d'
    check_lines "$dir"
    echo "write_netlist $dir/${top}_buffered.v"
  } >"$dir/buffer.tcl"
  echo "buffering: $top around the unit netlists, log in $dir/buffer.log"
  run_gatesyn "$dir/buffer.tcl" "$dir/buffer.log"
}

for top in "${tops[@]}"; do
  dir=$build/$top
  mkdir -p "$dir"

  if [ "${SYNTH_BOTTOM_UP:-0}" = 1 ] && [ -n "$apart" ]; then
    bottom_up "$top" "$dir"
    summarize "$top" "$dir" buffer | tee "$dir/summary.txt"
    continue
  fi

  {
    library_lines
    if [ -n "$apart" ]; then
      echo "set_keep_hierarchy -ports {$apart}"
    fi
    rtl_line "$top"
    map_lines "$dir"
    check_lines "$dir"

    # Port times that the run gave each kept unit, as shares of the period
    if [ -n "$apart" ]; then
      echo "report_borders > $dir/borders.txt"
    fi
    echo "write_netlist $dir/$top.v"
  } >"$dir/synth.tcl"

  echo "synthesis: $top of $list, log in $dir/synth.log"
  run_gatesyn "$dir/synth.tcl" "$dir/synth.log"
  summarize "$top" "$dir" | tee "$dir/summary.txt"
done
