#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"

units=(lrc_regs lrc_cfg lrc_err lrc_order lrc_dl_rx lrc_axi_in lrc_dl_tx
  lrc_tx_tl lrc_rx_tl lrc_tag_tracker lrc_axi_out)
limit=${LRC_PNR_TIMEOUT:-10800}
cores=${LRC_PNR_CORES:-4}

root=$(pwd)
work="$root/build/pnr"
mkdir -p "$work"

all_sources=$(python3 scripts/filelist.py rtl/lrc.f | tr '\n' ' ')

# Sources of one unit, as slang lists them (the same list as in make synth)
sources_of() {
  # shellcheck disable=SC2086
  slang -q --top "$1" -DSYNTHESIS syn/lrc_macros_bb.sv $all_sources \
    --Mmodule "$work/$1.deps" --depfile-trim >"$work/$1.deps.log" 2>&1 || {
    echo "pnr: slang could not list the sources of $1" >&2
    return 1
  }
  tr ' ' '\n' <<<"$all_sources" |
    grep -xF -f <(sed "s|^\([^/]\)|$root/\1|" "$work/$1.deps") | tr '\n' ' '
}

# Yosys abc hangs where TERM is unset and TMPDIR is long
export TMPDIR=/tmp
export TERM=${TERM:-dumb}

# One flow run, in the work folder of a unit or of one of its blocks
orfs() {
  local design=$1 home=$2 blocks=$3
  shift 3
  make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" \
    WORK_HOME="$home" \
    LRC_ROOT="$root" \
    LRC_SOURCES="$(sources_of "$design")" \
    LRC_UNIT="$design" \
    LRC_BLOCKS="$blocks" \
    LRC_BLOCK_HOME="$home/blocks" \
    NUM_CORES="$cores" \
    "$@"
}

# Submodules that a large unit takes as laid-out blocks (syn/layout.mk)
blocks_of() {
  make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    LRC_ROOT="$root" LRC_UNIT="$1" LRC_SOURCES=none print-LRC_UNIT_BLOCKS |
    sed -n 's/^LRC_UNIT_BLOCKS: *//p'
}

base() {
  echo "$1/$3/asap7/$2/base"
}

# Layout of one unit. A large unit first lays out each of its blocks and
# writes their abstracts (LEF and a timing model per corner), then places
# and routes its own logic with the blocks as macros.
flow_steps() {
  local design=$1 dir=$2 blocks=$3
  for block in $blocks; do
    echo "pnr: block $block"
    orfs "$block" "$dir/blocks/$block" "" generate_abstract
  done
  echo "pnr: unit $design"
  orfs "$design" "$dir" "$blocks" finish
}

layout() {
  local design=$1
  local dir="$work/$design"
  # LRC_PNR_KEEP=1 resumes the flow after its last finished step, for a
  # change that touches only later steps
  if [ "${LRC_PNR_KEEP:-0}" = 0 ]; then
    rm -rf "$dir"
  fi
  mkdir -p "$dir"

  local blocks
  blocks=$(blocks_of "$design")
  local start=$SECONDS
  local code=0
  # timeout ends the whole process group of the flow
  timeout -k 60 "$limit" bash -c 'set -e; flow_steps "$@"' flow_steps "$design" "$dir" "$blocks" \
    >"$dir/pnr.log" 2>&1 || code=$?

  local result="$dir/result.txt"
  echo "wall_minutes $(((SECONDS - start + 59) / 60))" >"$result"
  case $code in
    0) echo "status routed" >>"$result" ;;
    124 | 137) echo "status timed out" >>"$result" ;;
    *)
      local step
      step=$(find "$dir" -path '*/logs/*' -name '*.log' -printf '%T@ %f\n' 2>/dev/null |
        sort -n | tail -1 | sed 's/^[^ ]* //; s/\(\.tmp\)\?\.log$//')
      echo "status flow stopped in ${step:-synthesis}, see $design/pnr.log" >>"$result"
      ;;
  esac
}

field() {
  cat "$work/$2/result.txt" "$work/$2/figures.txt" 2>/dev/null |
    awk -v key="$1" '$1 == key { sub(/^[^ ]+ /, ""); print; exit }' || true
}

# Figures of one unit from the flow's logs and reports, read again each time
# the table is printed
collect() {
  local design=$1
  local dir="$work/$design"
  local result="$dir/figures.txt"
  [ -d "$dir" ] || return 0
  : >"$result"

  # Run time of the flow steps and peak memory of any of them, blocks included
  find "$dir" -path '*/logs/*' -name '*.log' ! -name '*.tmp.log' -exec cat {} + 2>/dev/null |
    awk '/^Elapsed time: [0-9:.]+\[h:\]min:sec/ {
        split($3, part, "[[]"); count = split(part[1], field, ":"); seconds = 0
        for (i = 1; i <= count; i++) seconds = seconds * 60 + field[i]
        total += seconds }
      /Peak memory: [0-9]+KB/ { value = $0; sub(/.*Peak memory: /, "", value); sub(/KB.*/, "", value)
        if (value + 0 > peak) peak = value + 0 }
      END { if (total > 0) printf "minutes %d\n", (total + 59) / 60
        if (peak > 0) printf "peak_gb %.1f\n", peak / 1048576 }' >>"$result"

  [ "$(field status "$design")" = routed ] || return 0
  local reports
  reports=$(base "$dir" "$design" reports)
  local report
  for report in 4_lrc_port_delays.rpt 6_lrc_layout.rpt; do
    if [ -f "$reports/$report" ]; then
      cat "$reports/$report" >>"$result"
    fi
  done

  # Router DRC count, from the route metrics and the last DRC report
  local logs
  logs=$(base "$dir" "$design" logs)
  python3 - "$logs/5_2_route.json" >>"$result" <<'EOF' || true
import json, sys
metrics = json.load(open(sys.argv[1]))
print("drc", int(metrics["detailedroute__route__drc_errors"]))
EOF
  if [ -f "$reports/5_route_drc.rpt" ]; then
    echo "drc_listed $(grep -c 'violation type' "$reports/5_route_drc.rpt" || true)" >>"$result"
  fi
}

number() {
  [[ $1 =~ ^-?[0-9]+(\.[0-9]+)?$ ]]
}

negative() {
  awk -v value="$1" 'BEGIN { exit !(value < 0) }'
}

# DRY RUN
# LRC_PNR_DRY_RUN=1 runs no tool of the flow. For each named unit it prints
# the floorplan settings and the flow steps of its blocks and of the unit, and
# fails unless the unit's config reads exactly the abstracts that the block
# runs write.
setting() {
  local design=$1 home=$2 blocks=$3 name=$4
  orfs "$design" "$home" "$blocks" -s "print-$name" | sed -n "s/^$name: *//p"
}

steps() {
  local design=$1 home=$2 blocks=$3 stage
  local printed targets
  for stage in synth do-floorplan do-place do-cts do-route do-finish; do
    # A unit's synthesis depends on the abstracts of its blocks, which a dry
    # run does not make, so make stops there and names the first one
    if ! printed=$(orfs "$design" "$home" "$blocks" -n -s "$stage" 2>&1); then
      if [ -n "$blocks" ] && grep -q "No rule to make target .*/blocks/.*\.lef'" <<<"$printed"; then
        echo "  $stage: waits for the block abstracts"
        continue
      fi
      echo "$printed" >&2
      echo "  $stage: the flow stopped" >&2
      return 1
    fi
    targets=$(sed -n "s/.*\\\$@' -- //p" <<<"$printed" | tr '\n' ' ')
    if [ -z "$targets" ]; then
      echo "  $stage: the flow printed no step" >&2
      return 1
    fi
    echo "  $stage: $targets"
  done
}

floorplan() {
  local design=$1 home=$2 blocks=$3 name
  for name in DIE_AREA CORE_AREA CORE_UTILIZATION PLACE_DENSITY; do
    echo "  $name: $(setting "$design" "$home" "$blocks" "$name")"
  done
}

dry_run() {
  local design=$1
  local dir="$work/dry/$design"
  local blocks block home results corners corner file list status=0
  blocks=$(blocks_of "$design")
  echo "pnr: $design, blocks: ${blocks:-none}"
  for block in $blocks; do
    home="$dir/blocks/$block"
    echo "pnr: block $block"
    floorplan "$block" "$home" ""
    steps "$block" "$home" "" || status=1
    if ! orfs "$block" "$home" "" -n -s do-generate_abstract |
      grep -o '[^ ]*openroad .*generate_abstract.tcl' | sed 's/^/  do-generate_abstract: /' | grep .; then
      echo "  do-generate_abstract: the flow printed no step" >&2
      status=1
    fi

    # abstracts written by the block run, read by the unit run
    results=$(setting "$block" "$home" "" RESULTS_DIR)
    file="$results/$block.lef"
    list=$(setting "$design" "$dir" "$blocks" ADDITIONAL_LEFS)
    if grep -qxF "$file" <(tr ' ' '\n' <<<"$list"); then
      echo "  abstract $file: read as a LEF"
    else
      echo "  abstract $file: not in the unit's ADDITIONAL_LEFS" >&2
      status=1
    fi
    corners=$(setting "$block" "$home" "" CORNERS)
    if [ -z "$corners" ]; then
      echo "  $block has no corners to write a timing model for" >&2
      status=1
    fi
    for corner in $corners; do
      file="$results/${block}_$corner.lib"
      list=$(setting "$design" "$dir" "$blocks" "${corner}_LIB_FILES")
      if grep -qxF "$file" <(tr ' ' '\n' <<<"$list"); then
        echo "  abstract $file: read at $corner"
      else
        echo "  abstract $file: not in the unit's ${corner}_LIB_FILES" >&2
        status=1
      fi
    done
    if ! grep -qxF "$block" <(setting "$design" "$dir" "$blocks" SYNTH_BLACKBOXES | tr ' ' '\n'); then
      echo "  $block is not a black box in the unit's synthesis" >&2
      status=1
    fi
  done
  echo "pnr: unit $design"
  floorplan "$design" "$dir" "$blocks"
  steps "$design" "$dir" "$blocks" || status=1
  return $status
}

if [ "${LRC_PNR_DRY_RUN:-0}" = 1 ]; then
  status=0
  for design in ${LRC_PNR_ONLY:-${units[*]}}; do
    dry_run "$design" || status=1
  done
  exit $status
fi

# UNITS
export -f orfs sources_of flow_steps base
export root work all_sources cores
# One at a time, because a large unit takes most of the machine's memory.
# LRC_PNR_ONLY names a subset to run; the table still covers every unit.
for design in "${units[@]}"; do
  if [ -n "${LRC_PNR_ONLY:-}" ] && ! grep -qxF "$design" <(tr ' ' '\n' <<<"$LRC_PNR_ONLY"); then
    continue
  fi
  echo "pnr: $design" >&2
  layout "$design"
done

# TABLE
failed=0
printf '\n%-16s %7s %9s %6s %8s %10s %8s %8s %8s %8s %5s %7s %6s  %s\n' design cells \
  "area um2" "util %" "WNS ps" "TNS ps" "hold ps" "reg WNS" "reg hold" unrouted DRC minutes "GB" \
  result
for design in "${units[@]}"; do
  collect "$design"
  status=$(field status "$design")
  cells=$(field cells "$design")
  area=$(field area "$design")
  utilization=$(field utilization "$design")
  wns=$(field setup_wns "$design")
  worst=$(field setup_ws "$design")
  tns=$(field setup_tns "$design")
  hold=$(field hold_ws "$design")
  internal_setup=$(field internal_setup_ws "$design")
  internal_hold=$(field internal_hold_ws "$design")
  unrouted=$(field unrouted_nets "$design")
  drc=$(field drc "$design")
  listed=$(field drc_listed "$design")
  minutes=$(field minutes "$design")
  peak=$(field peak_gb "$design")

  verdict=met
  missing=""
  for value in cells area utilization wns worst tns hold internal_setup internal_hold unrouted drc \
    listed minutes peak; do
    number "${!value}" || missing="$missing $value"
  done
  if [ -z "$status" ]; then
    verdict="FAILED (not run)"
  elif [ "$status" != routed ]; then
    verdict="FAILED ($status)"
  elif [ -n "$missing" ]; then
    verdict="FAILED (no figure for$missing, see $design/pnr.log)"
  elif [ "$drc" != "$listed" ]; then
    verdict="FAILED (route metrics give $drc DRC errors, the report lists $listed)"
  else
    reasons=()
    [ "$unrouted" -eq 0 ] || reasons+=("unrouted nets")
    [ "$drc" -eq 0 ] || reasons+=("router DRC")
    # Paths between ports are judged in the full design as well, so a unit
    # whose registers meet both checks is marked as failing at its ports only
    if negative "$worst" && ! negative "$internal_setup"; then
      reasons+=("setup at WC, ports only")
    elif negative "$worst"; then
      reasons+=("setup at WC")
    fi
    if negative "$hold" && ! negative "$internal_hold"; then
      reasons+=("hold at BC, ports only")
    elif negative "$hold"; then
      reasons+=("hold at BC")
    fi
    if [ ${#reasons[@]} -gt 0 ]; then
      verdict="FAILED ($(IFS=';'; echo "${reasons[*]}" | sed 's/;/; /g'))"
    fi
  fi
  [ "$verdict" = met ] || failed=$((failed + 1))
  printf '%-16s %7s %9s %6s %8s %10s %8s %8s %8s %8s %5s %7s %6s  %s\n' "$design" \
    "${cells:--}" "${area:--}" "${utilization:--}" "${wns:--}" "${tns:--}" "${hold:--}" \
    "${internal_setup:--}" "${internal_hold:--}" "${unrouted:--}" "${drc:--}" "${minutes:--}" \
    "${peak:--}" "$verdict"
done

echo
if [ $failed -gt 0 ]; then
  echo "pnr: FAILED ($failed of ${#units[@]} units not laid out clean at 1.876 ns)"
  exit 1
fi
echo "pnr: every unit routed clean, setup met at WC and hold at BC"
