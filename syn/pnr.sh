#!/usr/bin/env bash
# Layout of every listed design through the OpenROAD flow
set -uo pipefail

work=$1
root=$(cd "$(dirname "$0")/.." && pwd)
flow=${FLOW_HOME:-/opt/orfs/flow}
export TMPDIR=/tmp
mkdir -p "$work"

if [ ! -f "$flow/Makefile" ]; then
    echo "FAIL pnr: no OpenROAD flow scripts under $flow"
    exit 1
fi

# Run two flows at a time, or fewer where the machine has less than 8 GB of
# memory for each, with two cores each
cores=$(nproc)
memory_gb=$(awk '/MemTotal/ {print int($2 / 1000000)}' /proc/meminfo)
jobs=$((cores / 2 < memory_gb / 8 ? cores / 2 : memory_gb / 8))
[ "$jobs" -gt 2 ] && jobs=2
[ "$jobs" -lt 1 ] && jobs=1
jobs=${PNR_JOBS:-$jobs}
export PNR_CORES=${PNR_CORES:-2}

# Name the folder of a design after its parameters. A value longer than 80
# characters is named by the start of its MD5 sum, and quotes are dropped,
# because the flow's shell commands cannot take them.
design_dir() {
    local name=$1 word
    shift
    for word in "$@"; do
        if [ ${#word} -gt 80 ]; then
            word=${word%%=*}=$(printf %s "${word#*=}" | md5sum | cut -c1-8)
        fi
        name=${name}_${word//=/}
    done
    echo "$work/${name//\'/}"
}

# Lay out one design and judge the result
run_design() {
    local design=$1
    shift
    local params="$*"
    local top_params
    top_params=$(echo $params | tr '=' ' ')
    local out
    out=$(design_dir "$design" "$@")
    rm -rf "$out"
    mkdir -p "$out"

    # Give the flow the parameters in a config that includes syn/config.mk.
    # The flow passes its command line on to a shell in single quotes, so a
    # based literal (256'h...) on the command line would break it.
    local config=$out/config.mk
    printf 'include %s\nexport VERILOG_TOP_PARAMS = %s\n' "$root/syn/config.mk" "$top_params" > "$config"

    echo "   $design${params:+ $params}: flow started"
    local start=$SECONDS
    make -C "$flow" DESIGN_CONFIG="$config" WORK_HOME="$out" DESIGN_NAME="$design" \
        NUM_CORES="$PNR_CORES" finish > "$out/flow.log" 2>&1
    local status=$?
    echo "   $design${params:+ $params}: flow finished with status $status in $((SECONDS - start)) s"

    # Time the routed design at both corners
    flow_vars() {
        make -s -C "$flow" DESIGN_CONFIG="$config" WORK_HOME="$out" \
            DESIGN_NAME="$design" "print-$1" |
            sed -n "s/^$1: //p"
    }
    if [ "$status" = 0 ]; then
        WC_LIB_FILES=$(flow_vars WC_LIB_FILES) BC_LIB_FILES=$(flow_vars BC_LIB_FILES) \
            PNR_RESULTS=$(flow_vars RESULTS_DIR) PNR_OUT="$out" \
            openroad -no_splash -exit "$root/syn/pnr_sta.tcl" > "$out/final_sta.log" 2>&1
    fi
    python3 "$root/syn/pnr_summary.py" "$out" "$design" "$status" "$params" | tee "$out/result.txt"
}
export -f run_design design_dir
export work root flow

# Pick the listed designs, all of them unless the extended regular
# expression PNR_PICK matches some lines
pick=${PNR_PICK:-.}
sed -e 's/#.*//' "$root/syn/layout.txt" | awk 'NF' | grep -E -- "$pick" > "$work/selected.txt"
count=$(wc -l < "$work/selected.txt")
if [ "$count" -eq 0 ]; then
    echo "FAIL pnr: no listed design matches PNR_PICK=$pick"
    exit 1
fi

echo "== pnr: designs to run $count, WC and BC, 1.870 ns, $jobs at a time with $PNR_CORES cores each"
xargs -r -d '\n' -n 1 -P "$jobs" bash -c 'run_design $1' _ < "$work/selected.txt" |
    tee "$work/summary.txt"

# Collect the latest result of every listed design
sed -e 's/#.*//' "$root/syn/layout.txt" | awk 'NF' |
    while read -r design params; do
        dir=$(design_dir $design $params)
        if [ -f "$dir/result.txt" ]; then
            cat "$dir/result.txt"
        else
            echo "$design ${params:--}: no result"
        fi
    done > "$work/results.txt"
echo "== results of every listed design in $work/results.txt"

# A design without a verdict counts as failed
finished=$(grep -c -E '^(PASS|FAIL) pnr' "$work/summary.txt")
if [ "$finished" -ne "$count" ]; then
    echo "FAIL pnr: $((count - finished)) of $count designs gave no verdict"
    exit 1
fi
! grep -q '^FAIL' "$work/summary.txt"
