#!/usr/bin/env bash
# Unit synthesis and timing, and layout of one unit
set -uo pipefail

step=$1
work=$2
root=$(cd "$(dirname "$0")/.." && pwd)
jobs=${SYN_JOBS:-$(nproc)}
memory_cap=${SYN_MEMORY:-10000000000}
# Keep under a memory cap that the caller has set already, because prlimit
# cannot raise it and Yosys would then fail at once
hard_cap=$(ulimit -H -v)
if [ "$hard_cap" != unlimited ] && [ $((hard_cap * 1024)) -lt "$memory_cap" ]; then
    memory_cap=$((hard_cap * 1024))
fi
export TMPDIR=/tmp
mkdir -p "$work"

# Check the tools and the platform
for tool in yosys sta; do
    if ! command -v $tool > /dev/null; then
        echo "FAIL $step: $tool not found"
        exit 1
    fi
done
platform=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7
if [ ! -d "$platform/lib/NLDM" ]; then
    echo "FAIL $step: ASAP7 platform not found under $platform"
    exit 1
fi

if [ "$step" = pnr ]; then
    exec bash "$root/syn/pnr.sh" "$work"
fi

# Unpack the slow-corner Liberty files once
lib_dir=$work/lib
if [ ! -f "$lib_dir/done" ]; then
    echo "== unpacking ASAP7 RVT slow-corner libraries"
    mkdir -p "$lib_dir/ss"
    for lib in "$platform"/lib/NLDM/asap7sc7p5t_{AO,OA,SIMPLE}_RVT_SS_nldm_211120.lib.gz \
               "$platform"/lib/NLDM/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz; do
        gunzip -c "$lib" > "$lib_dir/ss/$(basename "$lib" .gz)" || exit 1
    done
    cp "$platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$lib_dir/ss/" || exit 1
    printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' > "$lib_dir/abc.constr"
    touch "$lib_dir/done"
fi

export SYN_ROOT=$root SYN_LIB_DIR=$lib_dir SYN_PERIOD=1870

# Name the folder of a unit after its parameters. A value longer than 80
# characters is named by the start of its MD5 sum, to keep the name short.
unit_dir() {
    local words=() word name
    for word in "$@"; do
        if [ ${#word} -gt 80 ]; then
            word=${word%%=*}=$(printf %s "${word#*=}" | md5sum | cut -c1-8)
        fi
        words+=("$word")
    done
    name=$(IFS=_; echo "${words[*]}")
    echo "$work/${name//=/}"
}

# Synthesize and time one unit
run_unit() {
    local top=$1
    shift
    local params=() share=() registered=() blackbox=() endpoint=() model=0 instance=
    local word
    for word in "$@"; do
        case $word in
            share=*) IFS=, read -r -a share <<< "${word#share=}" ;;
            registered=*) IFS=, read -r -a registered <<< "${word#registered=}" ;;
            blackbox=*) IFS=, read -r -a blackbox <<< "${word#blackbox=}" ;;
            instance=*) instance=${word#instance=} ;;
            endpoint=*) IFS=, read -r -a endpoint <<< "${word#endpoint=}" ;;
            memory=*) ;;
            model) model=1 ;;
            *) params+=("$word") ;;
        esac
    done
    local label="$top${instance:+.$instance}${params[*]:+ ${params[*]}}"
    local cap=${SYN_CAP:-$memory_cap}
    local out
    out=$(unit_dir "$top" "${params[@]}" ${instance:+"${instance//./_}"})
    rm -rf "$out"
    mkdir -p "$out"

    # An instance line maps one copy of a submodule as its parent elaborates
    # it, under the name of its folder
    local cell=$top
    if [ -n "$instance" ]; then
        cell=$(basename "$out")
    fi
    echo "$top" > "$out/module.txt"
    echo "$cell" > "$out/top.txt"

    # Find the timing model of every black box
    local boxes=() models=() entry folder pattern
    for entry in "${blackbox[@]}"; do
        folder=${entry%%:*}
        if [ ! -f "$work/$folder/model.lib" ] || [ ! -f "$work/$folder/module.txt" ]; then
            echo "FAIL synth $label: no timing model in $work/$folder, run its line first"
            return
        fi
        pattern=$(cat "$work/$folder/module.txt")
        [ "$entry" != "$folder" ] && pattern=${entry#*:}
        boxes+=("$pattern=$folder")
        if [[ " ${models[*]} " != *" $work/$folder/model.lib "* ]]; then
            models+=("$work/$folder/model.lib")
        fi
    done

    local start=$SECONDS
    echo "   $label: synthesis started"
    SYN_TOP=$top SYN_OUT=$out SYN_PARAMS="${params[*]}" SYN_SHARE="${share[*]}" \
        SYN_BLACKBOX="${boxes[*]}" SYN_INSTANCE=$instance SYN_CELL=$cell \
        /usr/bin/time -v -o "$out/yosys.time" timeout "${SYN_TIMEOUT:-3600}" \
        prlimit --as="$cap" yosys -c "$root/syn/synth.tcl" -l "$out/yosys.log" > /dev/null 2>&1
    local status=$?
    if [ $status -ne 0 ]; then
        local reason="yosys failed"
        case $status in
            124) reason="yosys timed out" ;;
            137) reason="yosys was killed (signal 9, out of memory on the machine)" ;;
        esac
        if grep -q -i 'bad_alloc\|out of memory\|uncaught exception' "$out/yosys.log" 2> /dev/null; then
            reason="yosys stopped at its memory cap of $cap bytes"
        fi
        peak=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$out/yosys.time" 2> /dev/null)
        reason+="${peak:+ (peak $((peak / 1000000)).$((peak / 100000 % 10)) GB)}"
        echo "FAIL synth $label: $reason after $((SECONDS - start)) s (log $out/yosys.log)"
        return
    fi
    local synth_time=$((SECONDS - start))

    # Check that every black box has the ports of its model
    for entry in "${boxes[@]}"; do
        folder=${entry#*=}
        if ! python3 "$root/syn/ports.py" "$out/blackboxes.v" "$folder" \
            "$work/$folder/netlist.v" "$(cat "$work/$folder/top.txt")"; then
            echo "FAIL synth $label: black box $folder differs from its model"
            return
        fi
    done

    echo "   $label: synthesis done in $synth_time s, timing"
    if ! SYN_TOP=$cell SYN_OUT=$out SYN_REGISTERED="${registered[*]}" SYN_MODELS="${models[*]}" \
        SYN_MODEL=$model SYN_CELL=$(basename "$out") SYN_ENDPOINTS="${endpoint[*]}" \
        /usr/bin/time -v -o "$out/sta.time" \
        timeout "${SYN_TIMEOUT:-3600}" prlimit --as="$cap" sta -no_splash -exit "$root/syn/sta.tcl" \
        > "$out/sta.log" 2>&1 || grep -q '^Error' "$out/sta.log"; then
        echo "FAIL synth $label: sta failed or timed out (log $out/sta.log)"
        return
    fi
    python3 "$root/syn/summary.py" "$top${instance:+.$instance}" "$out" "$synth_time" "${params[*]}" "${share[*]}" \
        "${registered[*]}" "$model" "${blackbox[*]}" "${endpoint[*]}"
}
export -f run_unit unit_dir
export work root memory_cap

# Pick the listed units, all of them unless SYN_UNITS names some or the
# extended regular expression SYN_PICK matches some lines
units=${SYN_UNITS:-}
# A run named by SYN_RUN keeps its own lists, so that runs can share a folder
tag=${SYN_RUN:+.$SYN_RUN}
pick=${SYN_PICK:-.}
sed -e 's/#.*//' "$root/syn/units.txt" | awk 'NF' | grep -E -- "$pick" |
    while read -r top params; do
        if [ -z "$units" ] || [[ " $units " == *" $top "* ]]; then
            echo "$top${params:+ $params}"
        fi
    done > "$work/selected$tag.txt"
count=$(wc -l < "$work/selected$tag.txt")
if [ "$count" -eq 0 ]; then
    echo "FAIL synth: no listed unit matches SYN_UNITS=$units"
    exit 1
fi

# Strip the options of a line, leaving its unit and parameters
line_unit() {
    sed -e 's/ share=[^ ]*//' -e 's/ registered=[^ ]*//' -e 's/ blackbox=[^ ]*//' -e 's/ endpoint=[^ ]*//' \
        -e 's/ memory=[^ ]*//' \
        -e 's/ model\( \|$\)/\1/' -e 's/ instance=\([^ ]*\)/ \1/'
}

# Name the folder of a line, and the folders of the models it uses
line_folder() {
    local top params
    read -r top params <<< "$(line_unit <<< "$1")"
    basename "$(unit_dir $top ${params//./_})"
}
line_models() {
    local word entry
    for word in $1; do
        if [[ $word == blackbox=* ]]; then
            IFS=, read -r -a entries <<< "${word#blackbox=}"
            for entry in "${entries[@]}"; do
                echo "${entry%%:*}"
            done
        fi
    done
}

# List the folder and the models of every line for the schedule
set -f
while read -r line; do
    printf '%s\t%s\t%s\n' "$(line_folder "$line")" "$(line_models "$line" | paste -s -d, -)" "$line"
done < "$work/selected$tag.txt" > "$work/schedule$tag.txt"
set +f

# Share the cores and the free memory of the machine. Each line reserves its
# memory= figure, or SYN_LINE_MEMORY, and is capped there, so the lines that
# run at once never hold more than the memory that was free at the start.
box_jobs=${SYN_BOX_JOBS:-$jobs}
budget=${SYN_MEMORY_TOTAL:-$(awk '/MemAvailable/ {print $2 * 1024}' /proc/meminfo)}
line_memory=${SYN_LINE_MEMORY:-3000000000}
echo "== synth: units to run $count, slow corner, 1.870 ns, up to $jobs at a time in $((budget / 1000000000)).$((budget / 100000000 % 10)) GB"
# Each line is split into words by the shell, because a parameter value can
# hold a quote
python3 "$root/syn/schedule.py" "$work/schedule$tag.txt" "$jobs" "$box_jobs" "$budget" "$line_memory" "$memory_cap" |
    tee "$work/summary$tag.txt"

# Collect the latest result of every listed unit
sed -e 's/#.*//' "$root/syn/units.txt" | line_unit | awk 'NF' |
    while read -r top params; do
        dir=$(unit_dir $top ${params//./_})
        if [ -f "$dir/result.txt" ]; then
            cat "$dir/result.txt"
        else
            echo "$top ${params:--}: no result"
        fi
    done > "$work/results.txt"
echo "== results of every listed unit in $work/results.txt"

# A unit without a verdict counts as failed
finished=$(grep -c -E '^(PASS|FAIL) synth' "$work/summary$tag.txt")
if [ "$finished" -ne "$count" ]; then
    echo "FAIL synth: $((count - finished)) of $count units gave no verdict"
    exit 1
fi
! grep -q '^FAIL' "$work/summary$tag.txt"
