#!/usr/bin/env bash
# Run every test of one group of dv/tests.txt, JOBS at a time
set -uo pipefail

group=$1
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
count=$(awk -v g="$group" '$1 == g' dv/tests.txt | wc -l)
echo "== $count tests in group $group, ${JOBS:-4} at a time"
# Print no trailing blank: xargs -L would join the next line to it
awk -v g="$group" '$1 == g {line = $2 " " $3 " " $4; if ($5 != "") line = line " " $5; print line}' dv/tests.txt |
    xargs -P "${JOBS:-4}" -L 1 bash scripts/run_test.sh
