#!/usr/bin/env bash
# Run the OpenROAD flow on the reduced build: synth stops after synthesis
set -euo pipefail

step=$1
work=$2
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$work"
cd "$work"

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
    echo "FLOW_HOME does not point to the OpenROAD flow scripts"
    exit 1
fi

target=$([ "$step" = synth ] && echo synth || echo finish)
echo "== OpenROAD flow: $target, LANE_SAMPLES=${LANE_SAMPLES:-16}"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    WORK_HOME="$work" NUM_CORES="$(nproc)" "$target"
