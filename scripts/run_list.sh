#!/usr/bin/env bash
# Run one test group, and with "mutants" the rows of dv/mutants.tsv marked for CI
set -uo pipefail

group=$1
with_mutants=${2:-}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
slots=${JOBS:-$(nproc)}
results=${BUILD:-$root/build}/results.txt
count=$(awk -v g="$group" '$1 == g' dv/tests.txt | wc -l)
rows=
if [ "$with_mutants" = mutants ]; then
    rows=$(awk -F '\t' 'NR > 1 && ($9 == "yes" || $9 == "eqy") {print $1, $8, $9}' dv/mutants.tsv)
    echo "== $count tests in group $group and $(echo "$rows" | grep -c .) mutant rows, $slots at a time"
else
    echo "== $count tests in group $group, $slots at a time"
fi

# Let the test runs of this queue take the vectors that its own vector jobs wrote
export RUN_STAMP="$$.$(date +%s)"

# Job table in order of priority. A job starts once every job it needs has ended.
names=()
needs=()
commands=()
add_job() {
    names+=("$1")
    needs+=("$2")
    commands+=("$3")
}

cases=$(awk -v g="$group" '$1 == g {print $2, $3, $4, $5}' dv/tests.txt)
builds=$(echo "$cases" | awk '!seen[$1 " " $2]++ {print $1, $2, $3}')

# Build every testbench first, in list order, so the longest builds start first.
# A top-level mutant row builds the whole design itself, so it starts beside the
# top-level build rather than after it. It builds without coverage, because it
# reuses nothing of the top-level build and its data is never read.
while read -r dir lanes beats; do
    [ -n "$dir" ] || continue
    add_job "build $dir $lanes" "" "BUILD_ONLY=1 bash scripts/run_test.sh $dir $lanes $beats"
    if [ "$dir" = dv/top ]; then
        while read -r id test kind; do
            [ "$kind" = yes ] && [ "${test%%:*}" = top ] && add_job "mutant $id" "" "COVERAGE= python3 scripts/mutants.py one $id"
        done <<< "$rows"
    fi
done <<< "$builds"

# Write the vectors of the top-level cases while the top-level build runs
while read -r dir lanes beats name; do
    [ "$dir" = dv/top ] && add_job "vectors $dir $lanes $name" "" "VECTORS_ONLY=1 bash scripts/run_test.sh $dir $lanes $beats $name"
done <<< "$cases"

# Prove the equivalent rows, which need no build
while read -r id test kind; do
    [ "$kind" = eqy ] && add_job "mutant $id" "" "python3 scripts/mutants.py one $id"
done <<< "$rows"

# Run the cases once their build and vectors are ready. A full-width top-level
# case also waits for its reduced run, whose LLRs its check compares.
while read -r dir lanes beats name; do
    [ -n "$dir" ] || continue
    need="build $dir $lanes"
    [ "$dir" = dv/top ] && need="$need|vectors $dir $lanes $name"
    [ "$dir" = dv/top ] && [ "$lanes" = 160 ] && need="$need|test $dir 16 $name"
    add_job "test $dir $lanes $name" "$need" "bash scripts/run_test.sh $dir $lanes $beats $name"
done <<< "$cases"

# Run the other mutant rows after the build of their unit, whose compiles they reuse
while read -r id test kind; do
    unit=${test%%:*}
    [ "$kind" = yes ] && [ "$unit" != top ] && add_job "mutant $id" "build dv/unit/$unit 16" "python3 scripts/mutants.py one $id"
done <<< "$rows"

# Start the first ready job whenever a slot is free. A needed job that is not in
# the table counts as ended. Each job leaves a file when it ends, which the queue
# looks for once a second.
marks=$(mktemp -d)
trap 'rm -rf "$marks"' EXIT
declare -A ended=()
declare -A running=()
started=()
total=${#names[@]}
ready() {
    local need
    local -a list
    IFS='|' read -ra list <<< "${needs[$1]}"
    for need in "${list[@]}"; do
        [ -n "${ended[$need]:-}" ] && continue
        printf '%s\n' "${names[@]}" | grep -qxF -- "$need" && return 1
    done
    return 0
}
finished=0
while [ "$finished" -lt "$total" ]; do
    while [ "${#running[@]}" -lt "$slots" ]; do
        next=
        for ((index = 0; index < total; index++)); do
            [ -n "${started[index]:-}" ] && continue
            if ready "$index"; then
                next=$index
                break
            fi
        done
        [ -z "$next" ] && break
        started[next]=1
        (
            bash -c "${commands[next]}"
            touch "$marks/$next"
        ) &
        running[$next]=$!
    done
    if [ "${#running[@]}" -eq 0 ]; then
        echo "no job can start, the queue is stuck"
        break
    fi
    sleep 1

    # Count a job as ended once it left its file or its process is gone
    for index in "${!running[@]}"; do
        if [ -e "$marks/$index" ] || ! kill -0 "${running[$index]}" 2> /dev/null; then
            ended[${names[index]}]=1
            unset "running[$index]"
            finished=$((finished + 1))
        fi
    done
done
wait

# Fail every listed test that left no result, for example after a crash
awk -v g="$group" '$1 == g {print $2, $3, $5}' dv/tests.txt | while read -r dir lanes name; do
    label="$(basename "$dir")${name:+.$name}@$lanes"
    if ! grep -qE "^(PASS|FAIL) $label\$" "$results" 2> /dev/null; then
        echo "no result: $label"
        echo "FAIL $label" >> "$results"
    fi
done
