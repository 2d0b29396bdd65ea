#!/usr/bin/env bash
# Build and run one testbench in one build
#
# usage: run_test.sh DIR LANE_SAMPLES BLOCK_BEATS [CASE]
# DIR holds tb_*.sv, files.f (RTL files, one per line, relative to the
# repository root) and optionally gen.py (writes the vectors) and check.py
# (compares the simulation's output files).  The result line goes to
# $BUILD/results.txt and the wall and CPU seconds of each step to
# $BUILD/times.txt.
# SIM_ARGS adds plusargs to the simulation, for example +dump_units in dv/top.
# BUILD_ONLY=1 only builds, and VECTORS_ONLY=1 only writes the vectors, as the
# jobs of run_list.sh do. COVERAGE=1 builds with line and user coverage and
# keeps the run's coverage.dat in its output folder.
set -uo pipefail

dir=$1
lanes=$2
beats=$3
name=${4:-}
root=$(cd "$(dirname "$0")/.." && pwd)
rtl=${RTL_DIR:-$root/rtl}
build=${BUILD:-$root/build}
test=$(basename "$dir")${name:+.$name}
[ -n "${BUILD_ONLY:-}" ] && test=$(basename "$dir").build
out=$build/$test/$lanes
mkdir -p "$out"
[ -n "${VECTORS_ONLY:-}" ] || rm -f "$out/coverage.dat"
log=$out/run.log
label="$test@$lanes"
gen_seconds=0
build_seconds=0
run_seconds=0
gen_cpu=0
build_cpu=0
run_cpu=0

# Read the CPU seconds of the finished child processes. The builtin times
# writes to a file, because in a command substitution it would report a
# fresh subshell.
cpu_seconds() {
    times > "$out/cpu.txt"
    cpu_now=$(awk 'NR == 2 {
        for (i = 1; i <= 2; i++) { split($i, part, "m"); total += part[1] * 60 + part[2] }
        printf "%d\n", total + 0.5
    }' "$out/cpu.txt")
}

# Start a step (gen, build or run), and close it with its wall and CPU seconds
start_step() {
    step=$1
    step_start=$SECONDS
    cpu_seconds
    cpu_start=$cpu_now
}

end_step() {
    cpu_seconds
    printf -v "${step}_seconds" %d $((SECONDS - step_start))
    printf -v "${step}_cpu" %d $((cpu_now - cpu_start))
}

# Name a failed step that the out-of-memory killer or a failed allocation ended,
# because such a failure says nothing about the design (a mutant run must not
# count it as a kill or as a build error)
memory_failure() {
    [ "$1" -eq 137 ] || grep -qE "$memory_pattern" "$2" 2> /dev/null
}
memory_pattern='Killed signal terminated|internal compiler error: Killed|[Oo]ut of memory|bad_alloc|virtual memory exhausted|Cannot allocate memory'

# A vector job leaves the verdict to the test run, which writes the vectors
# again after a failure. A build job leaves it to the cases.
finish() {
    end_step
    echo "${2:-none}" > "$out/failure"
    if [ -n "${VECTORS_ONLY:-}" ]; then
        echo "vectors of $label failed, the test run writes them again"
        exit 0
    fi
    [ -n "${BUILD_ONLY:-}" ] || echo "$1 $label" >> "$build/results.txt"
    echo "$label $gen_seconds $build_seconds $run_seconds $gen_cpu $build_cpu $run_cpu" >> "$build/times.txt"
    echo "time $label: vectors $gen_seconds s, build $build_seconds s, run $run_seconds s" \
        "(CPU $gen_cpu s, $build_cpu s, $run_cpu s)"
    echo "$1 $label${BUILD_ONLY:+ (build only, the cases give the verdict)}"
    exit 0
}

echo "== $label: LANE_SAMPLES=$lanes BLOCK_BEATS=$beats${BUILD_ONLY:+, build only}${VECTORS_ONLY:+, vectors only}"

# Keep the generators and checks on one BLAS thread. OpenBLAS otherwise starts a thread
# per core, and they spin after every small product, which doubles the CPU seconds of
# merely importing numpy and scipy.
export OPENBLAS_NUM_THREADS=${OPENBLAS_NUM_THREADS:-1}

# Vectors from the model. Top-level cases with the same model run share it
# through a cache in the build folder. A vector job of the same queue
# (VECTORS_ONLY, with the same RUN_STAMP) may have written them already.
start_step gen
export VECTOR_CACHE=${VECTOR_CACHE:-$build/model_runs}
gen_args="--lane-samples $lanes --block-beats $beats${name:+ --case $name}"
done_file=$out/vectors.done
if [ -n "${BUILD_ONLY:-}" ]; then
    :
elif [ -z "${VECTORS_ONLY:-}" ] && [ -n "${RUN_STAMP:-}" ] && [ -s "$done_file" ] &&
    [ "$(head -1 "$done_file")" = "$RUN_STAMP $gen_args" ]; then
    read -r gen_seconds gen_cpu < <(tail -1 "$done_file")
    vectors_ready=1
    echo "vectors written by the vector job of this run"
elif [ -f "$root/$dir/gen.py" ]; then
    rm -f "$done_file"
    # Copy the vectors from VECTORS_FROM, the output folder of an earlier run of
    # the same case, once its generator has finished and listed them
    source_list=${VECTORS_FROM:+$VECTORS_FROM/vectors.txt}
    if [ -n "$source_list" ] && [ -s "$source_list" ] && [ "$(head -1 "$source_list")" = "$gen_args" ]; then
        echo "vectors copied from $VECTORS_FROM"
        tail -n +2 "$source_list" | while read -r file; do
            cp -p "$VECTORS_FROM/$file" "$out/$file"
        done
    else
        # List the files that the generator wrote, for later runs of the same case
        rm -f "$out/vectors.txt"
        touch "$out/gen.stamp"
        if ! python3 "$root/$dir/gen.py" --out "$out" $gen_args > "$out/gen.log" 2>&1; then
            tail -20 "$out/gen.log"
            finish FAIL gen
        fi
        {
            echo "$gen_args"
            find "$out" -maxdepth 1 -type f -newer "$out/gen.stamp" ! -name gen.log ! -name cpu.txt ! -name vectors.tmp -printf '%f\n'
        } > "$out/vectors.tmp"
        mv "$out/vectors.tmp" "$out/vectors.txt"
    fi
fi
if [ -n "${VECTORS_ONLY:-}" ]; then
    end_step
    printf '%s\n%s %s\n' "${RUN_STAMP:-} $gen_args" "$gen_seconds" "$gen_cpu" > "$done_file"
    echo "time $label vectors: $gen_seconds s (CPU $gen_cpu s)"
    exit 0
fi
[ -n "${vectors_ready:-}" ] || end_step

# File list: one path per line, "-f LIST" includes another list
list_files() {
    sed -e 's/#.*//' "$1" | while read -r first second; do
        if [ "$first" = "-f" ]; then
            list_files "$root/$second"
        elif [ "${first#rtl/}" != "$first" ]; then
            echo "$rtl_name/${first#rtl/}"
        elif [ -n "$first" ]; then
            echo "$root/$first"
        fi
    done
}
rtl_name=$(basename "$rtl")

# True when the obj folder $1 holds the same headers as this build
same_headers() {
    local own header
    own=$(cd "$obj" && ls -- *.h) || return 1
    [ "$own" = "$(cd "$1" 2> /dev/null && ls -- *.h)" ] || return 1
    for header in $own; do
        cmp -s "$obj/$header" "$1/$header" || return 1
    done
}
srcs=$(list_files "$root/$dir/files.f")

# Build the testbench once per build, shared by the cases. A Verilator
# configuration file (sim.vlt) in the testbench folder goes in first.
start_step build
tb=$(cd "$root/$dir" && ls tb_*.sv | head -1)
config=
[ -f "$root/$dir/sim.vlt" ] && config=$root/$dir/sim.vlt
top=${tb%.sv}
obj=$build/$(basename "$dir")/obj_$lanes
mkdir -p "$obj"
exec 9> "$obj.lock"
flock 9
newer=$(find "$root/$dir" "$rtl" "$root/dv/common" "$root/dv/checkers" -newer "$obj/V$top" \
    -name '*.*v*' 2> /dev/null | head -1)

# Rebuild when the coverage switch differs from the binary's own
coverage_flags=
[ -n "${COVERAGE:-}" ] && coverage_flags="--coverage-line --coverage-user"
[ "$(cat "$obj/coverage_flags" 2> /dev/null)" = "$coverage_flags" ] || newer=flags
if [ ! -x "$obj/V$top" ] || [ -n "$newer" ]; then
    # Compile the run-once code at -O0 and split long functions, because gcc at
    # -O1 slows down faster than a function grows. The per-cycle code is built
    # at -O1 only where the cases simulate long enough to repay the compile.
    # Put a unit build into 4 groups, because each compile loads the
    # precompiled header (about 0.4 CPU-s) and a mutant shifts the split
    # functions of most per-cycle files anyway. The top level gets more jobs
    # and 12 groups.
    jobs=${VL_JOBS:-2}
    groups=4
    case $dir in
        dv/top | dv/unit/cpr | dv/unit/sync) opt_fast=-O1 ;;
        *) opt_fast=-O0 ;;
    esac
    opt_fast=${VL_OPT_FAST:-$opt_fast}
    if [ "$dir" = dv/top ]; then
        jobs=${VL_TOP_JOBS:-6}
        groups=12
    fi
    make_flags="OPT_SLOW=-O0 OPT_FAST=$opt_fast OPT_GLOBAL=$opt_fast"

    # Verilate, then compile in a second step
    mode="--main --exe --cc"
    # Name the RTL by a relative path, so a mutant copy of rtl/ writes the same
    # C++ as the original apart from its own change and ccache can reuse the rest
    (cd "$(dirname "$rtl")" && verilator $mode --timing --assert -j "$jobs" \
        -Wno-fatal -Wno-lint -Wno-style \
        --x-assign unique --x-initial unique \
        -O2 --output-groups "$groups" --output-split-cfuncs 2000 \
        -MAKEFLAGS "$make_flags" ${VL_CFLAGS:+-CFLAGS "$VL_CFLAGS"} \
        -I"$rtl_name" -I"$root/dv/common" \
        -GLANE_SAMPLES="$lanes" -GBLOCK_BEATS="$beats" $coverage_flags \
        --top-module "$top" --Mdir "$obj" \
        $config $srcs "$root/$dir/$tb") > "$out/build.log" 2>&1
    build_status=$?
    if [ "$build_status" -ne 0 ]; then
        grep -m 20 -E '%Error' "$out/build.log"
        rm -f "$obj/V$top"
        flock -u 9
        memory_failure "$build_status" "$out/build.log" && finish FAIL build-oom
        finish FAIL build
    fi

    # A mutant build (PCH_FROM names the obj folder of its unit's own build)
    # takes the precompiled headers of that build when every header is the
    # same. gcc writes a different .gch on every run, and ccache hashes the
    # .gch into every compile that uses it, so a fresh one misses on every file.
    # While that build runs, wait for its Verilator step to end, and for its
    # compile only when the headers match, because otherwise nothing is reused.
    if [ -n "${PCH_FROM:-}" ]; then
        reference=$PCH_FROM/V$top
        mkdir -p "$(dirname "$PCH_FROM")"
        exec 8> "$PCH_FROM.lock"
        until flock -n 8 || { [ -e "${reference}__ver.d" ] &&
            { [ ! -e "$reference" ] || [ "${reference}__ver.d" -nt "$reference" ]; }; }; do
            sleep 5
        done
        flock -u 8
        if same_headers "$PCH_FROM"; then
            flock 8
            flock -u 8
        fi
        if same_headers "$PCH_FROM" && ls "$PCH_FROM"/*.gch > /dev/null 2>&1; then
            cp "$PCH_FROM"/*.gch "$obj/"
            echo "precompiled headers copied from $PCH_FROM" | tee -a "$out/build.log"
        else
            # Nothing of the unit's compile is reused then, and the mutant runs
            # one case, so the per-cycle code is compiled at -O0
            make_flags="OPT_SLOW=-O0 OPT_FAST=${VL_OPT_FAST:--O0} OPT_GLOBAL=$opt_fast"
            echo "the headers differ from $PCH_FROM or it has no precompiled headers, so they are rebuilt" \
                "and the per-cycle code is compiled at ${VL_OPT_FAST:--O0}" | tee -a "$out/build.log"
        fi
    fi

    # Precompile the headers once when both kinds of code are built at -O0,
    # because the two headers are then the same and each costs several
    # CPU-seconds. gcc takes the copy, since its options match.
    if [[ $make_flags == "OPT_SLOW=-O0 OPT_FAST=-O0 "* ]]; then
        pch=$obj/V${top}__pch.h
        make -C "$obj" -f "V$top.mk" $make_flags "$(basename "$pch").fast.gch" >> "$out/build.log" 2>&1 &&
            cp -p "$pch.fast.gch" "$pch.slow.gch"
    fi

    # Compile
    make -C "$obj" -f "V$top.mk" -j "$jobs" $make_flags >> "$out/build.log" 2>&1
    build_status=$?
    if [ "$build_status" -ne 0 ]; then
        grep -m 20 -E 'error' "$out/build.log"
        rm -f "$obj/V$top"
        flock -u 9
        memory_failure "$build_status" "$out/build.log" && finish FAIL build-oom
        finish FAIL build
    fi
    echo "$coverage_flags" > "$obj/coverage_flags"
fi
flock -u 9
end_step
[ -n "${BUILD_ONLY:-}" ] && finish PASS

# Simulate
start_step run
seed=${SEED:-1}
timeout "${SIM_TIMEOUT:-1200}" "$obj/V$top" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" +out="$out" ${name:+"+case=$name"} ${SIM_ARGS:-} \
    ${COVERAGE:+"+verilator+coverage+file+$out/coverage.dat"} > "$log" 2>&1
sim_status=$?
if [ "$sim_status" -eq 124 ]; then
    tail -5 "$log"
    echo "wall-clock time-out after ${SIM_TIMEOUT:-1200} s"
    finish FAIL timeout
elif [ "$sim_status" -ne 0 ] && memory_failure "$sim_status" "$log"; then
    tail -5 "$log"
    echo "simulation stopped by the out-of-memory killer or a failed allocation (exit $sim_status)"
    finish FAIL sim-oom
elif [ "$sim_status" -ne 0 ]; then
    tail -20 "$log"
    finish FAIL sim
fi
tail -5 "$log"
if ! grep -q '^PASS' "$log"; then
    finish FAIL sim
fi

# Compare outside the simulator
if [ -f "$root/$dir/check.py" ]; then
    if ! python3 "$root/$dir/check.py" --out "$out" --lane-samples "$lanes" \
        --block-beats "$beats" ${name:+--case "$name"}; then
        finish FAIL check
    fi
fi
finish PASS
