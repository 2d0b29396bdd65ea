#!/usr/bin/env bash
# Reset of a unit netlist in Icarus from unknown values
set -uo pipefail

folder=$1
controls=$2
root=$(cd "$(dirname "$0")/.." && pwd)
cells=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell

# Check the tools, the cell models and the netlist
for tool in iverilog vvp; do
    if ! command -v $tool > /dev/null; then
        echo "FAIL netlist: $tool not found"
        exit 1
    fi
done
if [ ! -f "$cells/empty.v" ] || [ ! -f "$folder/netlist.v" ] || [ ! -f "$folder/top.txt" ]; then
    echo "FAIL netlist: no cell models in $cells or no netlist in $folder"
    exit 1
fi
top=$(cat "$folder/top.txt")
if grep -q "^(\* blackbox \*)\|^module .*_shared" "$folder/netlist.v"; then
    echo "FAIL netlist $top: the netlist holds black boxes"
    exit 1
fi

# Write the testbench and compile it with the RVT cell models
echo "== netlist: $top from $folder, controls $controls"
python3 "$root/syn/netlist_tb.py" "$folder/netlist.v" "$top" "$controls" > "$folder/netlist_tb.v" || exit 1
start=$SECONDS
if ! iverilog -g2012 -o "$folder/netlist.vvp" "$folder/netlist_tb.v" "$folder/netlist.v" \
    "$cells"/asap7sc7p5t_*_RVT_TT_*.v "$cells/empty.v" > "$folder/netlist_build.log" 2>&1; then
    echo "FAIL netlist $top: iverilog failed (log $folder/netlist_build.log)"
    exit 1
fi
echo "   compiled in $((SECONDS - start)) s"

# Run it and take its verdict
vvp -n "$folder/netlist.vvp" > "$folder/netlist_run.log" 2>&1
status=$?
cat "$folder/netlist_run.log"
if [ $status -ne 0 ] || ! grep -q "^PASS netlist reset" "$folder/netlist_run.log"; then
    echo "FAIL netlist $top: see $folder/netlist_run.log"
    exit 1
fi
