#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"

units=(lrc_regs lrc_cfg lrc_err lrc_order lrc_dl_rx lrc_axi_in lrc_dl_tx
  lrc_tx_tl lrc_rx_tl lrc_tag_tracker lrc_axi_out)
limit=${LRC_PNR_TIMEOUT:-14400}  # per run of the flow
# Layout memory grows by about 0.3 GB per 1,000 cells, so a larger design
# would exhaust a machine of 24 GB and is refused after its synthesis
max_cells=${LRC_PNR_MAX_CELLS:-60000}
root=$(pwd)
work="$root/build/pnr"
mkdir -p "$work"

# Yosys abc hangs where TERM is unset and TMPDIR is long
export TMPDIR=/tmp
export TERM=${TERM:-dumb}

# The flow's slang reads the whole file list and elaborates the unit alone
sources=$(python3 scripts/filelist.py rtl/lrc.f | tr '\n' ' ')

orfs() {
  local design=$1 home=$2 blocks=$3
  shift 3
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$home" \
    LRC_ROOT="$root" LRC_SOURCES="$sources" LRC_UNIT="$design" LRC_BLOCKS="$blocks" \
    LRC_BLOCK_HOME="$home/blocks" NUM_CORES="${LRC_PNR_CORES:-$(nproc)}" "$@"
}

setting() {
  orfs "$1" "$2" "$3" -s "print-$4" | sed -n "s/^$4: *//p"
}

# FLOORPLAN FROM THE NETLIST
# A design without a fixed die in syn/layout.mk takes a core at 40 %
# utilization, unless its ports need more die edge than that core gives. Pins
# sit on M4 and M5 two tracks apart, about 10 per um of die edge, so such a
# design gets a square die sized for its port bits with 15 % to spare, in
# whole rows (0.27 um). The port bits and the area come from the flow's own
# synthesis of the design (1_2_yosys.v and synth_stat.txt), which also gives
# the cell count.
die_side() {
  local design=$1 home=$2 blocks=$3 results reports margin
  results=$(setting "$design" "$home" "$blocks" RESULTS_DIR)
  reports=$(setting "$design" "$home" "$blocks" REPORTS_DIR)
  margin=$(setting "$design" "$home" "$blocks" CORE_MARGIN)
  python3 - "$design" "$results/1_2_yosys.v" "$reports/synth_stat.txt" "${margin:-1.0}" <<'PY'
import math, re, sys
design, netlist, stat, margin = sys.argv[1], sys.argv[2], sys.argv[3], float(sys.argv[4])
bits, inside = 0, False
with open(netlist) as lines:
    for line in lines:
        if re.match(r"module \\?%s\(" % re.escape(design), line):
            inside = True
        elif inside and line.startswith("endmodule"):
            break
        elif inside:
            port = re.match(r"\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?\S+;", line)
            if port:
                bits += abs(int(port[2]) - int(port[3])) + 1 if port[2] else 1
area = None
cells = None
for line in open(stat):
    count = re.match(r"\s*(\d+)\s+\S+\s+cells$", line)
    if count:
        cells = int(count[1])
    found = re.search(r"Chip area for (?:top module|module '\\%s')[^:]*: *([0-9.]+)" % re.escape(design), line)
    if found:
        area = float(found[1])
if bits == 0 or area is None or cells is None:
    sys.exit("pnr: no port bits, area or cell count of %s in its synthesis" % design)
row = 0.27
from_pins = math.ceil(bits * 1.15 / 40 / row) * row
from_area = math.sqrt(area / 0.40) + 2 * margin
print("%d %.1f %d %s" % (bits, area, cells, "%.2f" % from_pins if from_pins > from_area else "-"))
PY
}

# One run of the flow, with its own time limit. The die is fixed after the
# flow's synthesis where the ports need it.
flow_run() {
  local design=$1 home=$2 blocks=$3 target=$4 sizes side
  timeout -k 60 "$limit" bash -c 'orfs "$@"' orfs "$design" "$home" "$blocks" synth || return $?
  sizes=$(die_side "$design" "$home" "$blocks") || return $?
  # A unit with blocks keeps the utilization, because its own synthesis has
  # the blocks as black boxes and its area leaves them out
  [ -z "$blocks" ] || sizes="${sizes% *} -"
  echo "$sizes" >"$home/die.txt"
  side=${sizes##* }
  cells=$(cut -d' ' -f3 <<<"$sizes")
  echo "pnr: $design, $(cut -d' ' -f1 <<<"$sizes") port bits, $cells cells, die ${side/-/from utilization}"
  if [ "$cells" -gt "$max_cells" ]; then
    echo "pnr: $design has $cells cells, more than one run of the flow takes ($max_cells)"
    return 4
  fi
  if [ "$side" = - ]; then
    timeout -k 60 "$limit" bash -c 'orfs "$@"' orfs "$design" "$home" "$blocks" "$target"
  else
    timeout -k 60 "$limit" bash -c 'orfs "$@"' orfs "$design" "$home" "$blocks" "$target" \
      LRC_DIE_SIDE="$side"
  fi
}

# A large unit first lays out each of its blocks (syn/layout.mk) and writes
# their abstracts, then places and routes its own logic around them. Every
# block runs even when one before it failed, and the unit's own level runs
# only once all of them are routed.
layout() {
  local design=$1 dir=$2 blocks=$3 block code failed=""
  for block in $blocks; do
    echo "pnr: block $block"
    mkdir -p "$dir/blocks/$block"
    code=0
    flow_run "$block" "$dir/blocks/$block" "" generate_abstract \
      >"$dir/blocks/$block/pnr.log" 2>&1 || code=$?
    result "$code" "$dir/blocks/$block" "$block" >"$dir/blocks/$block/result.txt"
    [ $code = 0 ] || failed="$failed $block"
  done
  if [ -n "$failed" ]; then
    echo "pnr: unit level of $design not run, blocks not routed:$failed"
    return 3
  fi
  echo "pnr: unit $design"
  flow_run "$design" "$dir" "$blocks" finish
}

# status line of a run from its exit code
result() {
  local code=$1 dir=$2 name=$3 step
  case $code in
    0) echo "status routed" ;;
    124 | 137) echo "status timed out after $limit s" ;;
    4) echo "status not run, $(cut -d' ' -f3 "$dir/die.txt") cells is more than one run takes ($max_cells)" ;;
    *)
      step=$(find "$dir" -path "*/logs/asap7/$name/*" -name '*.log' -printf '%T@ %f\n' | sort -n |
        tail -1 | cut -d' ' -f2)
      echo "status flow stopped in ${step:-synthesis}, see ${dir#"$work"/}/pnr.log" ;;
  esac
}

# DRY RUN
# Prints the floorplan and the flow steps of every block and of the unit, and
# checks that the unit reads exactly the abstracts that the blocks write
dry_run() {
  local design=$1 dir=$2 blocks=$3 block home results corner name stage printed status=0
  for block in $blocks ""; do
    if [ -n "$block" ]; then
      home="$dir/blocks/$block"
      echo "pnr: block $block"
      set -- "$block" "$home" "" do-generate_abstract
    else
      echo "pnr: unit $design"
      set -- "$design" "$dir" "$blocks"
    fi
    for name in DIE_AREA CORE_AREA CORE_UTILIZATION PLACE_DENSITY; do
      echo "  $name: $(setting "$1" "$2" "$3" "$name")"
    done
    for stage in synth do-floorplan do-place do-cts do-route do-finish ${4:-}; do
      if ! printed=$(orfs "$1" "$2" "$3" -n -s "$stage" 2>&1); then
        # the unit's synthesis needs the abstracts, which a dry run does not make
        if [ -n "$3" ] && grep -q "No rule to make target .*/blocks/.*'" <<<"$printed"; then
          echo "  $stage: waits for the block abstracts"
          continue
        fi
        echo "$printed" >&2
        echo "  $stage: the flow stopped" >&2
        status=1
      elif ! grep -oE "\\\$@' -- .*|[a-z_]+\.tcl -metrics" <<<"$printed" | sed "s/.* -- //; s/ -metrics//" |
        tr '\n' ' ' | sed "s/^/  $stage: /; s/ $//" | grep -v ': $'; then
        echo "  $stage: the flow printed no step" >&2
        status=1
      fi
    done
    [ -n "$block" ] || continue

    results=$(setting "$block" "$home" "" RESULTS_DIR)
    unit_lists ADDITIONAL_LEFS "$results/$block.lef" ||
      { echo "  $results/$block.lef is not a LEF of the unit" >&2; status=1; }
    for corner in $(setting "$block" "$home" "" CORNERS); do
      unit_lists "${corner}_LIB_FILES" "$results/${block}_$corner.lib" ||
        { echo "  $results/${block}_$corner.lib is not read at $corner" >&2; status=1; }
    done
    unit_lists SYNTH_BLACKBOXES "$block" ||
      { echo "  $block is not a black box in the unit's synthesis" >&2; status=1; }
    echo "  abstracts: $block.lef, ${block}_*.lib"
  done
  return $status
}

unit_lists() {
  tr ' ' '\n' <<<"$(setting "$design" "$dir" "$blocks" "$1")" | grep -qxF "$2"
}

# UNITS
export -f orfs
export root sources
status=0
# LRC_PNR_TABLE=1 lays out nothing and prints the table of the last runs
selected=${LRC_PNR_ONLY:-${units[*]}}
[ "${LRC_PNR_TABLE:-0}" = 0 ] || selected=""
for design in $selected; do
  grep -qxF "$design" <(printf '%s\n' "${units[@]}") || { echo "pnr: $design is not a unit" >&2; exit 1; }
  dir="$work/$design"
  blocks=$(setting "$design" "$dir" "" LRC_UNIT_BLOCKS)
  if [ "${LRC_PNR_DRY_RUN:-0}" = 1 ]; then
    echo "pnr: $design, blocks: ${blocks:-none}"
    dry_run "$design" "$work/dry/$design" "$blocks" || status=1
    continue
  fi

  # LRC_PNR_KEEP=1 resumes after the last finished step of the flow
  [ "${LRC_PNR_KEEP:-0}" = 1 ] || rm -rf "$dir"
  mkdir -p "$dir"
  echo "pnr: $design" >&2
  code=0
  layout "$design" "$dir" "$blocks" >"$dir/pnr.log" 2>&1 || code=$?
  if [ $code = 3 ]; then
    echo "status not run, a block was not routed"
  else
    result "$code" "$dir" "$design"
  fi >"$dir/result.txt"
  echo "blocks $blocks" >>"$dir/result.txt"
done
[ "${LRC_PNR_DRY_RUN:-0}" = 0 ] || exit $status

# FIGURES
# From the report of syn/layout_report.tcl, the route metrics and DRC report,
# and the flow's own sum of run time and peak memory over every step
figures() {
  local design=$1 dir=$2 block logs reports="$2/reports/asap7/$1/base"
  cat "$dir/result.txt"
  grep -q '^status routed$' "$dir/result.txt" || return 0
  cat "$reports/lrc_port_delays.rpt" "$reports/6_lrc_layout.rpt" | grep -E '^[a-z_]+ [^ ]+$'
  python3 -c 'import json, sys; print("drc", json.load(open(sys.argv[1]))["detailedroute__route__drc_errors"])' \
    "$dir/logs/asap7/$design/base/5_2_route.json"
  echo "drc_listed $(grep -c 'violation type' "$reports/5_route_drc.rpt")"
  logs="$dir/logs/asap7/$design/base"
  for block in $(field blocks "$(cat "$dir/result.txt")"); do
    logs="$logs $dir/blocks/$block/logs/asap7/$block/base"
  done
  # shellcheck disable=SC2086
  python3 "$FLOW_HOME/util/genElapsedTime.py" --noHeader -d $logs |
    awk '$1 == "Total" && NF >= 3 { printf "minutes %d\npeak_gb %.1f\n", ($2 + 59) / 60, $3 / 1024 }'
}

field() {
  awk -v key="$1" '$1 == key { sub(/^[^ ]+ /, ""); print; exit }' <<<"$2"
}

negative() {
  awk -v value="$1" 'BEGIN { exit !(value < 0) }'
}

# TABLE
columns=(cells area utilization setup_wns setup_tns hold_ws internal_setup_ws internal_hold_ws
  recovery_ws removal_ws unrouted_nets drc minutes peak_gb)
format='%-24s %7s %9s %6s %8s %10s %8s %8s %8s %8s %8s %8s %5s %7s %6s  %s\n'
# shellcheck disable=SC2059
printf "\n$format" design cells "area um2" "util %" "WNS ps" "TNS ps" "hold ps" "reg WNS" \
  "reg hold" recovery removal unrouted DRC minutes GB result
# One line of the table, failing unless the run is clean
row() {
  local design=$1 dir=$2 label=$3 found="" missing="" status name value values=() reasons=()
  [ ! -f "$dir/result.txt" ] || found=$(figures "$design" "$dir" 2>/dev/null || true)
  for name in "${columns[@]}" setup_ws drc_listed port_delays_moved; do
    value=$(field "$name" "$found")
    # a design without a reset input has no recovery or removal check
    if [[ $name =~ ^(recovery|removal)_ws$ ]] && [ "$(field reset_port "$found")" = none ]; then
      value=""
    elif ! [[ $value =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
      missing="$missing $name"
    fi
    local "$name=$value"
  done
  for name in "${columns[@]}"; do
    values+=("${!name:--}")
  done

  status=$(field status "$found")
  if [ -z "$status" ]; then
    reasons=("not run")
  elif [ "$status" != routed ]; then
    reasons=("$status")
  elif [ -n "$missing" ]; then
    reasons=("no figure for$missing")
  elif [ "$drc" != "$drc_listed" ]; then
    reasons=("route metrics give $drc DRC errors, the report lists $drc_listed")
  else
    [ "$unrouted_nets" -eq 0 ] || reasons+=("unrouted nets")
    [ "$drc" -eq 0 ] || reasons+=("router DRC")
    # A port path is judged again in the full design, so a unit whose
    # registers meet the check is marked as failing at its ports only
    if negative "$setup_ws"; then
      negative "$internal_setup_ws" && reasons+=("setup at WC") || reasons+=("setup at WC, ports only")
    fi
    if negative "$hold_ws"; then
      negative "$internal_hold_ws" && reasons+=("hold at BC") || reasons+=("hold at BC, ports only")
    fi
    ! negative "${recovery_ws:-0}" || reasons+=("recovery at WC")
    ! negative "${removal_ws:-0}" || reasons+=("removal at BC")
  fi
  local verdict=met
  [ ${#reasons[@]} -eq 0 ] || verdict="FAILED ($(printf '%s; ' "${reasons[@]}" | sed 's/; $//'))"
  # shellcheck disable=SC2059
  printf "$format" "$label" "${values[@]}" "$verdict"
  [ ${#reasons[@]} -eq 0 ]
}

failed=0
for design in "${units[@]}"; do
  clean=1
  row "$design" "$work/$design" "$design" || clean=0
  # a two-level unit is followed by a row for each of its blocks, as the
  # config lists them, whether or not the unit was run
  for block in $(setting "$design" "$work/$design" "" LRC_UNIT_BLOCKS); do
    row "$block" "$work/$design/blocks/$block" "  $block" || clean=0
  done
  [ $clean = 1 ] || failed=$((failed + 1))
done

echo
if [ $failed -gt 0 ]; then
  echo "pnr: FAILED ($failed of ${#units[@]} units not laid out clean at 1.876 ns)"
  exit 1
fi
echo "pnr: every unit routed clean, setup and recovery met at WC, hold and removal at BC"
