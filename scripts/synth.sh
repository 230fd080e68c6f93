#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"

units=(lrc_axi_in lrc_dl_tx lrc_tx_tl lrc_rx_tl lrc_tag_tracker lrc_axi_out
  lrc_dl_rx lrc_order lrc_err lrc_regs lrc_cfg)
jobs=${LRC_SYNTH_JOBS:-2}
limit=${LRC_SYNTH_TIMEOUT:-7200}

root=$(pwd)
work="$root/build/syn"
mkdir -p "$work"

all_sources=$(python3 scripts/filelist.py rtl/lrc.f | tr '\n' ' ')

# A unit reads only the files that its own hierarchy uses, as slang lists
# them, so that its netlist is reused until one of those changes. The glue
# reads everything.
sources_of() {
  if [ "$1" = lrc_top ]; then
    echo "$all_sources"
    return
  fi
  # shellcheck disable=SC2086
  slang -q --top "$1" -DSYNTHESIS syn/lrc_macros_bb.sv $all_sources \
    --Mmodule "$work/$1.deps" --depfile-trim >"$work/$1.deps.log" 2>&1 || {
    echo "synth: slang could not list the sources of $1" >&2
    return 1
  }
  # Keep the order of the file list, packages first
  tr ' ' '\n' <<<"$all_sources" |
    grep -xF -f <(sed "s|^\([^/]\)|$root/\1|" "$work/$1.deps") | tr '\n' ' '
}

# Yosys abc hangs where TERM is unset and TMPDIR is long
export TMPDIR=/tmp
export TERM=${TERM:-dumb}

orfs() {
  local design=$1
  shift
  make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" \
    WORK_HOME="$work/$design" \
    LRC_ROOT="$root" \
    LRC_SOURCES="$(sources_of "$design")" \
    LRC_UNIT="$design" \
    NUM_CORES=1 \
    "$@"
}

netlist() {
  echo "$work/$1/results/asap7/$1/base/1_2_yosys.v"
}

# Timing of one netlist, or of the top-level glue linked to the unit netlists
timing() {
  local design=$1
  shift
  local libs
  libs=$(orfs "$design" -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
  LRC_LIBS="$libs" LRC_UNIT="$design" LRC_NETLISTS="$*" \
    LRC_SDC="$root/syn/constraint.sdc" \
    timeout -k 60 "$limit" sta -no_init -no_splash -exit "$root/syn/timing.tcl" \
    >"$work/$design/timing.log" 2>&1 || true
  sed -n 's/^lrc_timing //p; s/^lrc_\(path\|internal\) /\1 /p' "$work/$design/timing.log" \
    >>"$work/$design/result.txt"
}

# The glue alone, with the units as black boxes, is timed up to their rst_n pins
glue_timing() {
  local libs log="$work/lrc_top/glue_timing.log"
  libs=$(orfs lrc_top -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
  LRC_LIBS="$libs" LRC_UNIT=lrc_top LRC_NETLISTS="$(netlist lrc_top)" \
    LRC_SDC="$root/syn/constraint.sdc" \
    timeout -k 60 "$limit" sta -no_init -no_splash -exit "$root/syn/timing.tcl" \
    >"$log" 2>&1 || true
  sed -n 's/^lrc_timing \(reset_release\(_path\)\{0,1\}\) /\1 /p' "$log" \
    >>"$work/lrc_top/result.txt"
}

# Synthesis of a unit, or of the top-level glue with the units as black boxes
synthesize() {
  local design=$1
  local dir="$work/$design"
  local status=failed
  local extra=(synth)
  if [ "$design" = lrc_top ]; then
    # Black boxes have no LEF, so the glue stops at the netlist
    extra=("LRC_BLACKBOXES=${units[*]}" "$(netlist lrc_top)")
  fi
  mkdir -p "$dir"
  rm -f "$dir/result.txt" "$dir/timing.log"

  local start=$SECONDS
  local code=0
  timeout -k 60 "$limit" bash -c 'orfs "$@"' orfs "$design" "${extra[@]}" \
    >"$dir/synth.log" 2>&1 || code=$?
  case $code in
    0) status=synthesized ;;
    124 | 137) status="timed out" ;;
  esac
  echo "minutes $(((SECONDS - start + 59) / 60))" >"$dir/result.txt"
  echo "status $status" >>"$dir/result.txt"
  [ "$status" = synthesized ] || return 0

  local stat="$dir/reports/asap7/$design/base/synth_stat.txt"
  # A netlist with kept hierarchy is counted from its hierarchy summary
  if grep -q '^=== design hierarchy ===' "$stat"; then
    awk -v top="$design" '/^=== design hierarchy ===/ { seen = 1 }
      seen && $3 == top { print "cells", $1; exit }' "$stat" >>"$dir/result.txt"
    awk '/^ *Chip area for top module/ { printf "area %.1f\n", $NF; exit }' "$stat" >>"$dir/result.txt"
  else
    awk '$3 == "cells" { print "cells", $1; exit }' "$stat" >>"$dir/result.txt"
    awk '/^ *Chip area for module/ { printf "area %.1f\n", $NF; exit }' "$stat" >>"$dir/result.txt"
  fi
  if [ "$design" != lrc_top ]; then
    timing "$design" "$(netlist "$design")"
  else
    glue_timing
  fi
}

field() {
  awk -v key="$1" '$1 == key { sub(/^[^ ]+ /, ""); print; exit }' "$work/$2/result.txt" \
    2>/dev/null || true
}

# UNITS AND GLUE
export -f orfs netlist timing glue_timing synthesize
export root work limit all_sources
export -f sources_of
export LRC_UNITS="${units[*]}"
# LRC_SYNTH_ONLY names a subset to bring up to date; the table still covers all
printf '%s\n' "${units[@]}" lrc_top |
  { if [ -n "${LRC_SYNTH_ONLY:-}" ]; then grep -xF -f <(tr ' ' '\n' <<<"$LRC_SYNTH_ONLY"); else cat; fi; } |
  xargs -P "$jobs" -I{} bash -c 'units=($LRC_UNITS); synthesize {}'

# FULL DESIGN
all_synthesized=1
for design in "${units[@]}" lrc_top; do
  [ "$(field status "$design")" = synthesized ] || all_synthesized=0
done
if [ $all_synthesized -eq 0 ]; then
  mkdir -p "$work/lrc_top"
  echo "status not timed, a run failed" >"$work/lrc_top/result.txt"
else
  netlists=$(netlist lrc_top)
  for unit in "${units[@]}"; do
    netlists="$netlists $(netlist "$unit")"
  done
  # A run that leaves out the glue keeps its result file, so drop its old timing
  sed -i '/^\(wns\|tns\|endpoints_failing\|internal_wns\|recovery_wns\|path\|internal\) /d' \
    "$work/lrc_top/result.txt"
  timing lrc_top "$netlists"

  # A unit netlist that does not match the glue would leave paths untimed
  if grep -q 'not found' "$work/lrc_top/timing.log"; then
    sed -i 's/^status .*/status netlists do not link/' "$work/lrc_top/result.txt"
  fi
fi

# TABLE
negative() {
  awk -v slack="$1" 'BEGIN { exit !(slack < 0) }'
}

failed=0
missed=0
total_cells=0
total_area=0
printf '\n%-16s %8s %10s %9s %11s %9s %9s %8s  %s\n' design cells "area um2" "WNS ps" \
  "TNS ps" endpoints "reg WNS" minutes result
for design in "${units[@]}" lrc_top; do
  status=$(field status "$design")
  cells=$(field cells "$design")
  area=$(field area "$design")
  wns=$(field wns "$design")
  tns=$(field tns "$design")
  ends=$(field endpoints_failing "$design")
  internal=$(field internal_wns "$design")
  minutes=$(field minutes "$design")
  name=$design
  if [ "$design" = lrc_top ]; then
    name="lrc_top (all)"
    if [ -n "$cells" ] && [ -n "$area" ]; then
      # The glue's own count includes one cell per unit instance
      cells=$((total_cells + cells - ${#units[@]}))
      area=$(awk -v a="$total_area" -v b="$area" 'BEGIN { printf "%.1f", a + b }')
    fi
  else
    total_cells=$((total_cells + ${cells:-0}))
    total_area=$(awk -v a="$total_area" -v b="${area:-0}" 'BEGIN { print a + b }')
  fi
  if [ "$status" != synthesized ]; then
    verdict="FAILED (${status:-not run})"
    failed=$((failed + 1))
  elif [ -z "$cells" ] || [ -z "$area" ] || [ -z "$wns" ] || [ -z "$tns" ] || [ -z "$ends" ]; then
    verdict="FAILED (no timing, see $design/timing.log)"
    failed=$((failed + 1))
  elif [ "$design" != lrc_top ] && [ -z "$(field recovery_wns "$design")" ]; then
    verdict="FAILED (no recovery check from rst_n, see $design/timing.log)"
    failed=$((failed + 1))
  elif ! negative "$wns"; then
    verdict=met
  elif [ "$design" != lrc_top ] && [ -n "$internal" ] && ! negative "$internal"; then
    # A unit's ports carry the block's half-cycle budgets, which leave nothing
    # for a path from a unit input to a unit output. Such paths are judged in
    # the full design.
    verdict="ports only"
  else
    verdict=missed
    missed=$((missed + 1))
  fi
  printf '%-16s %8s %10s %9s %11s %9s %9s %8s  %s\n' "$name" "${cells:--}" "${area:--}" \
    "${wns:--}" "${tns:--}" "${ends:--}" "${internal:--}" "${minutes:--}" "$verdict"
done

# RESET RELEASE
# The glue's share of the release, from lrc_rst_sync to the unit rst_n pins
release=$(field reset_release lrc_top)
if [ "$(field status lrc_top)" = synthesized ]; then
  if ! [[ $release =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
    printf '\nlrc_top reset release: FAILED (no figure, see lrc_top/glue_timing.log)\n'
    failed=$((failed + 1))
  else
    printf '\nlrc_top reset release to the unit rst_n pins: %s ps (%s)\n' "$release" \
      "$(field reset_release_path lrc_top)"
    if negative "$release"; then
      missed=$((missed + 1))
    fi
  fi
fi

# WORST PATHS
for design in "${units[@]}" lrc_top; do
  result="$work/$design/result.txt"
  if grep -q '^path ' "$result" 2>/dev/null; then
    printf '\n%s, worst paths (slack ps, levels, start, end)\n' "$design"
    sed -n 's/^path /  /p' "$result"
    printf '%s, worst register-to-register paths\n' "$design"
    sed -n 's/^internal /  /p' "$result"
  fi
done

echo
if [ $failed -gt 0 ] || [ $missed -gt 0 ]; then
  echo "synth: FAILED ($failed runs did not finish, $missed miss 1.876 ns)"
  exit 1
fi
echo "synth: every unit and the full design meet 1.876 ns at the slow corner"
