#!/usr/bin/env bash
# Run the SymbiYosys proofs of dv/formal
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$BUILD/formal
export TMPDIR=${TMPDIR:-/tmp}
mkdir -p "$out"
cd "$root/dv/formal"

# Fail at once when a tool is missing
for tool in sby yosys yosys-abc yosys-smtbmc; do
    if ! command -v $tool > /dev/null; then
        echo "FAIL formal: $tool not found"
        echo "FAIL formal.tools" >> "$BUILD/results.txt"
        exit 1
    fi
done

# Run one proof and print its verdict
prove() {
    local name=$1
    local mode depth status
    mode=$(awk '$1 == "mode" {print $2}' "$name.sby")
    depth=$(awk '$1 == "depth" {print $2}' "$name.sby")
    rm -rf "$out/$name"
    SECONDS=0
    timeout "${FORMAL_TIMEOUT:-600}" sby -f -d "$out/$name" "$name.sby" > "$out/$name.log" 2>&1
    echo $SECONDS > "$out/$name.seconds"
    status=$(awk '{print $1; exit}' "$out/$name/status" 2>/dev/null)
    if [ "$status" = PASS ] && [ "$mode" = prove ]; then
        echo "proved $name"
    elif [ "$status" = PASS ] && [ "$mode" = bmc ]; then
        echo "bounded $name $depth"
    else
        echo "failed $name ${status:-ERROR} (log $out/$name.log)"
    fi
}
export -f prove
export out

# Start the proofs that took longest in the last run first
echo "== formal: $(ls *.sby | wc -l) properties"
for sby in *.sby; do
    name=${sby%.sby}
    echo "$(cat "$out/$name.seconds" 2>/dev/null || echo 0) $name"
done | sort -rn | awk '{print $2}' | xargs -P "${JOBS:-2}" -I NAME bash -c 'prove NAME' | tee "$out/summary.txt"

# Count the verdicts and record them for the summary
proved=$(grep -c '^proved' "$out/summary.txt")
bounded=$(grep -c '^bounded' "$out/summary.txt")
failed=$(grep -c '^failed' "$out/summary.txt")
total=$(ls *.sby | wc -l)
missing=$((total - proved - bounded - failed))
failed=$((failed + missing))
awk '$1 == "failed" {print "FAIL formal." $2; next} {print "PASS formal." $2}' "$out/summary.txt" >> "$BUILD/results.txt"
depths=$(awk '$1 == "bounded" {print $3}' "$out/summary.txt" | sort -n | uniq | paste -sd / -)
echo "== formal: $total properties, $proved proved, $bounded bounded${depths:+ to depth $depths}, $failed failed"
[ "$failed" -eq 0 ]
