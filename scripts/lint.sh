#!/usr/bin/env bash
# Lint both builds with Verilator and slang
#
# Verilator reads the reduced build whole. At full width it needs more than
# the machine's memory for the whole design, so each unit is linted on its own.
# rk_sync at full width needs about 3 GB and 7 minutes.
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
status=0

python3 scripts/gen_regs.py --check || status=1
python3 scripts/gen_frame.py --check || status=1
for generator in gen_twiddle gen_sync_tab gen_cpr_tab gen_tr_farrow gen_upd_hest_fit; do
    python3 "scripts/$generator.py" --check || status=1
done
python3 scripts/gen_upd_hest_tab.py --out "$BUILD/rk_upd_hest_tab.vh" > /dev/null &&
    cmp -s "$BUILD/rk_upd_hest_tab.vh" rtl/rk_upd_hest_tab.vh &&
    echo "H path rotation table matches scripts/gen_upd_hest_tab.py" || status=1
mkdir -p "$BUILD"
python3 scripts/gen_recip_seed.py --out "$BUILD/rk_recip_seed.vh" > /dev/null &&
    cmp -s "$BUILD/rk_recip_seed.vh" rtl/rk_recip_seed.vh &&
    echo "reciprocal seed table matches scripts/gen_recip_seed.py" || status=1

for build in "16 4" "160 1"; do
    set -- $build
    echo "== slang rk_rx LANE_SAMPLES=$1"
    begin=$SECONDS
    slang --quiet -Irtl -f rtl/rk_rx.f --top rk_rx -G LANE_SAMPLES=$1 -G BLOCK_BEATS=$2 || status=1
    echo "slang took $((SECONDS - begin)) s"
done

lint_one() {
    local top=$1 lanes=$2 beats=$3 begin=$SECONDS
    if verilator --lint-only -Wall -Irtl rtl/rk_lint.vlt -f rtl/rk_rx.f --top-module "$top" \
        -GLANE_SAMPLES="$lanes" -GBLOCK_BEATS="$beats" > "$BUILD/lint_${top}_$lanes.log" 2>&1; then
        echo "PASS lint $top LANE_SAMPLES=$lanes ($((SECONDS - begin)) s)"
    else
        grep -m 10 -E '^%' "$BUILD/lint_${top}_$lanes.log"
        echo "FAIL lint $top LANE_SAMPLES=$lanes ($((SECONDS - begin)) s)"
    fi
}
export -f lint_one
mkdir -p "$BUILD"

units="sync ingest tr cdc mimo upd cdiv cpr demap ctl"
echo "== verilator rk_rx at LANE_SAMPLES=16, then every unit at LANE_SAMPLES=160"
{
    echo "rk_rx 16 4"
    for unit in $units; do
        echo "rk_$unit 160 1"
    done
} | xargs -P "${JOBS:-4}" -L 1 bash -c 'lint_one "$@"' _ | tee "$BUILD/lint_summary.txt"
grep -q '^FAIL' "$BUILD/lint_summary.txt" && status=1

# Count the passes too, so a lint run that was stopped does not pass
passed=$(grep -c '^PASS' "$BUILD/lint_summary.txt")
expected=$(($(echo $units | wc -w) + 1))
if [ "$passed" -ne "$expected" ]; then
    echo "FAIL lint: $passed of $expected Verilator runs passed"
    status=1
fi
[ "$status" -eq 0 ] && echo "lint clean"
exit $status
