#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"

python=${PYTHON:-python3}
limit=${LRC_GATE_TIMEOUT:-86400}
export TMPDIR=/tmp

# LRC_GATE_UNIT checks the reset of one unit netlist alone
args=()
if [ -n "${LRC_GATE_UNIT:-}" ]; then
  args=(--unit "$LRC_GATE_UNIT")
fi

code=0
timeout -k 60 "$limit" "$python" dv/gate/gate_runner.py "${args[@]}" || code=$?
case $code in
  0) ;;
  124 | 137)
    echo "gate: FAILED, no result within $limit s"
    exit 1
    ;;
  *) exit "$code" ;;
esac
