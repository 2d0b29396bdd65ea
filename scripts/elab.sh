#!/usr/bin/env bash
# Elaborate in Yosys and check for latches, loops and driver faults
#
# The reduced build is read whole. The full-width build does not fit the
# machine's memory whole, so "full" reads each unit on its own at full width.
# rk_sync at full width needs about 10 GB, so it runs alone after the others.
set -uo pipefail

out=$1
width=${2:-reduced}
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$out"
cd "$root"
files=$(sed -e 's/#.*//' rtl/rk_rx.f | awk 'NF {print $1}' | tr '\n' ' ')

elaborate() {
    local top=$1 lanes=$2 beats=$3
    local log=$out/${top}_$lanes.log
    if timeout 4800 yosys -q -l "$log" -p "
        read_slang -I rtl -G LANE_SAMPLES=$lanes -G BLOCK_BEATS=$beats --top $top $files
        hierarchy -check -top $top
        proc
        select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
        opt_clean
        check -assert
    " > /dev/null 2>&1; then
        echo "PASS elab $top LANE_SAMPLES=$lanes"
    else
        grep -m 5 -E 'ERROR|Warning' "$log"
        echo "FAIL elab $top LANE_SAMPLES=$lanes (log $log)"
    fi
}
export -f elaborate
export out files

if [ "$width" = reduced ]; then
    echo "== elab: rk_rx at LANE_SAMPLES=16"
    elaborate rk_rx 16 4 | tee "$out/summary.txt"
    expected=1
else
    echo "== elab: every unit at LANE_SAMPLES=160"
    units="ingest tr cdc mimo upd cdiv cpr demap ctl"
    for unit in $units; do
        echo "rk_$unit 160 1"
    done | xargs -P "${JOBS:-4}" -L 1 bash -c 'elaborate "$@"' _ | tee "$out/summary.txt"
    elaborate rk_sync 160 1 | tee -a "$out/summary.txt"
    expected=$(($(echo $units | wc -w) + 1))
fi

# Count the passes too, so an elaboration that was stopped does not pass
passed=$(grep -c '^PASS' "$out/summary.txt")
if [ "$passed" -ne "$expected" ]; then
    echo "FAIL elab: $passed of $expected elaborations passed"
    exit 1
fi
