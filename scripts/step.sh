#!/usr/bin/env bash
# Timed step of the test command
#
# usage: step.sh NAME COMMAND...
# Runs COMMAND and writes "NAME wall status cpu" to $BUILD/step_NAME.txt when it
# ends, whatever its exit status. With STEP_LOG set the output goes to
# $BUILD/NAME.log. A step of the same make that waits for this one looks for
# that file.
set -uo pipefail

name=$1
shift
build=${BUILD:-build}
mkdir -p "$build"
begin=$SECONDS

# Run the step
if [ -n "${STEP_LOG:-}" ]; then
    echo "== $name, log in $build/$name.log"
    "$@" > "$build/$name.log" 2>&1
else
    "$@"
fi
status=$?

# Sum the CPU seconds of the step, user and system, from the builtin times
times > "$build/cpu_$name.txt"
cpu=$(awk 'NR == 2 {
    for (i = 1; i <= 2; i++) { split($i, part, "m"); total += part[1] * 60 + part[2] }
    printf "%d\n", total + 0.5
}' "$build/cpu_$name.txt")
echo "$name $((SECONDS - begin)) $status $cpu" > "$build/step_$name.txt.tmp"
mv "$build/step_$name.txt.tmp" "$build/step_$name.txt"
[ -n "${STEP_LOG:-}" ] && echo "== $name ended with status $status after $((SECONDS - begin)) s"
exit "$status"
