#!/usr/bin/env bash
# Layout of one unit through the OpenROAD flow
set -uo pipefail

work=$1
root=$(cd "$(dirname "$0")/.." && pwd)
flow=${FLOW_HOME:-/opt/orfs/flow}
design=${PNR_DESIGN:-rk_recip}
export TMPDIR=/tmp

if [ ! -f "$flow/Makefile" ]; then
    echo "FAIL pnr $design: no OpenROAD flow scripts under $flow"
    exit 1
fi

# Take the parameters from PNR_PARAMS, or else from the first line of the unit
# in the synthesis list, whose own options are left out
if [ -n "${PNR_PARAMS+set}" ]; then
    params=$PNR_PARAMS
else
    if ! grep -q "^$design\b" "$root/syn/units.txt"; then
        echo "FAIL pnr $design: not listed in syn/units.txt"
        exit 1
    fi
    params=$(sed -e 's/#.*//' "$root/syn/units.txt" |
        awk -v top="$design" '$1 == top {for (i = 2; i <= NF; i++) if ($i ~ /^[A-Z_0-9]+=/) printf " %s", $i; exit}')
fi
top_params=$(echo $params | tr '=' ' ')

# Give each design and parameter set its own folder
name=$design
for word in $params; do
    name=${name}_${word//=/}
done
work=$work/$name

# Run the flow to the routed and finished design
echo "== pnr: $design ${params:-(no parameters)}, OpenROAD flow to the finished layout"
mkdir -p "$work"
start=$SECONDS
make -C "$flow" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" \
    DESIGN_NAME="$design" VERILOG_TOP_PARAMS="$top_params" \
    NUM_CORES="${SYN_JOBS:-1}" finish > "$work/flow.log" 2>&1
status=$?
echo "   flow finished with status $status in $((SECONDS - start)) s (log $work/flow.log)"

# Time the routed design at both corners
flow_vars() {
    make -s -C "$flow" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" \
        DESIGN_NAME="$design" VERILOG_TOP_PARAMS="$top_params" "print-$1" |
        sed -n "s/^$1: //p"
}
if [ "$status" = 0 ]; then
    echo "   timing the routed design at WC and BC"
    WC_LIB_FILES=$(flow_vars WC_LIB_FILES) BC_LIB_FILES=$(flow_vars BC_LIB_FILES) \
        PNR_RESULTS=$(flow_vars RESULTS_DIR) PNR_OUT="$work" \
        openroad -no_splash -exit "$root/syn/pnr_sta.tcl" > "$work/final_sta.log" 2>&1
fi
python3 "$root/syn/pnr_summary.py" "$work" "$design" "$status"
