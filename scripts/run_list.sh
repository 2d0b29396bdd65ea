#!/usr/bin/env bash
# Run one test group, and with "mutants" the rows of dv/mutants.tsv marked for CI
set -uo pipefail

group=$1
with_mutants=${2:-}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
jobs=${JOBS:-$(nproc)}
count=$(awk -v g="$group" '$1 == g' dv/tests.txt | wc -l)
if [ "$with_mutants" = mutants ]; then
    mutant_ids=$(python3 scripts/mutants.py list) || exit 1
    echo "== $count tests in group $group and $(echo $mutant_ids | wc -w) mutant rows, $jobs at a time"
else
    mutant_ids=
    echo "== $count tests in group $group, $jobs at a time"
fi

job() {
    if [ "$1" = mutant ]; then
        python3 scripts/mutants.py one "$2"
    else
        bash scripts/run_test.sh "$@"
    fi
}
export -f job

# Start every build with its first case, in list order, then run the other
# cases and last the mutants, which reuse the compiles of their unit's build.
# A job whose build is still running waits on the build's lock and holds a
# slot, so the waiting jobs go to the end of the queue. Print no trailing
# blank, because xargs -L joins such a line to the next.
{
    awk -v g="$group" '
        $1 != g { next }
        {
            line = $2 " " $3 " " $4
            if ($5 != "") line = line " " $5
        }
        !seen[$2 " " $3]++ { print line; next }
        { rest[++count] = line }
        END { for (i = 1; i <= count; i++) print rest[i] }
    ' dv/tests.txt
    for id in $mutant_ids; do
        echo "mutant $id"
    done
} | xargs -P "$jobs" -L 1 bash -c 'job "$@"' _

# Fail every listed test that left no result, for example after a crash
results=${BUILD:-$root/build}/results.txt
awk -v g="$group" '$1 == g {print $2, $3, $5}' dv/tests.txt | while read -r dir lanes name; do
    label="$(basename "$dir")${name:+.$name}@$lanes"
    if ! grep -qE "^(PASS|FAIL) $label\$" "$results" 2> /dev/null; then
        echo "no result: $label"
        echo "FAIL $label" >> "$results"
    fi
done
