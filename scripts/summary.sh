#!/usr/bin/env bash
# Summarize test results against the known-issues list
set -uo pipefail

results=$1
known=$2
passed=0
failed=0
known_failed=0
unexpected=()

if [ ! -s "$results" ]; then
    echo "no test results in $results"
    echo "0 passed, 1 failed"
    exit 1
fi

while read -r verdict label; do
    if [ "$verdict" = PASS ]; then
        passed=$((passed + 1))
    elif grep -qx "$label" <(sed -e 's/#.*//' -e 's/[[:space:]]*$//' "$known"); then
        known_failed=$((known_failed + 1))
        echo "known issue, still failing: $label"
    else
        failed=$((failed + 1))
        unexpected+=("$label")
    fi
done < "$results"

for label in "${unexpected[@]}"; do
    echo "FAILED: $label"
done
echo "known issues failing: $known_failed (listed in dv/known_issues.txt)"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
