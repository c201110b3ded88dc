#!/usr/bin/env bash
# usage: dv/mutants/run.sh [ID...]
# runs the rows of dv/mutants/mutants.tsv, each on its own copy of the sources,
# one line per row, then "N passed, M failed" (passed = killed)
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
out=${BUILD_DIR:-$root/build}/mutants
sim=${SIM_RUN:-$root/tools/sim_run.sh}
sim_tb=${SIM_TB:-$root/tools/sim_tb.sh}
jobs=${JOBS:-4}
only=" $* "

# units whose own tests pass and whose rows are all killed or waived; rows of
# every other unit are listed, not run
units_run="ctrl fft pss arbiter demapper equalizer interp crs_est frontend tracking sss re_buffer"

# unit testbenches: name, the test of dv/run_tests.sh with the same words and
# seed, seed, file list, top, unit top for the build check, wall-clock limit in
# seconds, then the rest of the simulator words (@models: the C model sources)
unit_tests="
tb_ctrl  ctrl_large  1 dv/ctrl/ctrl.f   tb_ctrl  mqr_ctrl        300  -
tb_fft   fft_unit    1 dv/fft/tb_fft.f  tb_fft   mqr_fft         900  dv/fft/fft_ref.c dv/model/mqr_model_fft.c -Idv/model +define+MQR_FFT_BITEXACT
tb_pss   pss_unit    1 dv/pss/tb_pss.f  tb_pss   mqr_pss_search  900  dv/pss/tb_pss.c dv/model/mqr_model_pss.c +seed=1
tb_interp interp_unit 1 dv/interp/tb_interp.f tb_interp mqr_interp  300  dv/interp/tb_interp.c dv/model/mqr_model_interp.c dv/model/mqr_model_rb.c -Idv/model
tb_rb_gate rb_gate_unit 1 dv/rb/tb_rb_gate.f tb_rb_gate mqr_re_buffer 300 -
tb_eq_rate eq_rate_unit 1 dv/eq_rate/tb_eq_rate.f tb_eq_rate mqr_equalizer 300 -
tb_eq_solve_small eq_solve_unit_small 2 dv/eq/tb_eq_solve.f tb_eq_solve mqr_eq_solve 900 dv/eq/tb_eq_solve.c @models -Idv/model -G MAX_LAYERS=2 --two-state=random:2 --two-state-module mqr_eq_solve
tb_sss   sss_unit    1 dv/sss/tb_sss.f  tb_sss   mqr_sss_detect  900  dv/tx/mqr_tx.c dv/tx/mqr_tx_phy.c dv/tx/mqr_tx_dpi.c @models +seed=1
tb_crs   crs_unit_large 1 dv/crs/tb_crs.f tb_crs mqr_crs_est     300  @models -Idv/model
tb_eq    eq_unit     1 dv/eq/tb_eq.f    tb_eq    mqr_equalizer   300  @models -Idv/model +seed=1
"
model_sources=$(cd "$root" && ls dv/model/mqr_model_*.c | grep -v selftest | tr '\n' ' ')
top_limit=3600

mkdir -p "$out"

test_line() {
    echo "$unit_tests" | awk -v name="$1" '$1 == name'
}

# a list holds a file when it or a list it takes with -F names it
in_filelist() {
    local list=$1 name=$2 nested
    grep -q "/$name\$" "$list" && return 0
    for nested in $(awk '$1 == "-F" { print $2 }' "$list"); do
        in_filelist "$(dirname "$list")/$nested" "$name" && return 0
    done
    return 1
}

# last "N passed, M failed" of a log is a clean pass
clean_pass() {
    tail -n 20 "$1" | awk '/^[0-9]+ passed, [0-9]+ failed$/ { p = $1; f = $3 } END { exit !(p > 0 && f == 0) }'
}

# shellcheck source=dv/mutants/apply.sh
. "$root/dv/mutants/apply.sh"

# result of a test on a copy: pass, fail or timeout
run_test() {
    local copy=$1 test=$2 log=$3
    local spec name filelist top unit_top limit rc
    spec=$(test_line "$test")
    if [ -n "$spec" ]; then
        read -r name _ seed filelist top unit_top limit words <<<"$spec"
        [ "$words" = "-" ] && words=""
        words=${words//@models/$model_sources}
        # shellcheck disable=SC2086
        (cd "$copy" && timeout "$limit" "$sim" "$log" "$filelist" "$top" "$seed" $words)
        rc=$?
        if [ "$rc" = 124 ]; then
            echo timeout
        elif [ "$rc" = 0 ] && clean_pass "$log"; then
            echo pass
        else
            echo fail
        fi
    else
        BUILD_DIR=$copy/build/tb TESTS=$test JOBS=1 SIM_TB=$sim_tb timeout "$top_limit" \
            "$copy/dv/run_tests.sh" >"$log" 2>&1
        rc=$?
        if [ "$rc" = 124 ]; then
            echo timeout
        elif [ "$(cat "$copy/build/tb/$test.status" 2>/dev/null)" = 0 ]; then
            echo pass
        else
            echo fail
        fi
    fi
}

# the build check elaborates the unit (or the build of a top-level test) alone
build_ok() {
    local copy=$1 test=$2 log=$3
    local spec name filelist top unit_top limit kind
    spec=$(test_line "$test")
    if [ -n "$spec" ]; then
        read -r name _ _ filelist top unit_top limit _ <<<"$spec"
    else
        kind=$(awk -v name="$test" '$1 == name && NF == 4 { print $2 }' "$copy/dv/run_tests.sh")
        [ -n "$kind" ] || return 1
        filelist=dv/tb/tb_$kind.f
        unit_top=mqr_rx_$kind
    fi
    (cd "$copy" && timeout 300 "$sim" "$log" "$filelist" "$unit_top" 1)
}

fresh_copy() {
    rm -rf "$1"
    mkdir -p "$1"
    cp -r "$root/rtl" "$root/dv" "$1/"
}

run_row() {
    local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
    local copy=$out/$id note verdict filelist
    fresh_copy "$copy"
    if ! note=$(apply_fault "$copy/$file" "$line" "$old" "$new"); then
        echo "line gone" >"$out/$id.result"
        return
    fi
    filelist=$(test_line "$test" | awk '{ print $4 }')
    if [ -n "$filelist" ] && ! in_filelist "$copy/$filelist" "$(basename "$file")"; then
        echo "not in the file list of $test" >"$out/$id.result"
        return
    fi
    if ! build_ok "$copy" "$test" "$out/$id.build.log"; then
        echo "build error, log $out/$id.build.log" >"$out/$id.result"
        return
    fi
    # the first error ends the run, because any error already fails it
    verdict=$(SIM_STOP_AFTER_ERRORS=1 run_test "$copy" "$test" "$out/$id.log")
    case $verdict in
    fail) echo "killed${note:+ ($note)}" >"$out/$id.result" ;;
    pass) echo "survived${note:+ ($note)}, log $out/$id.log" >"$out/$id.result" ;;
    *) echo "timeout, no kill, log $out/$id.log" >"$out/$id.result" ;;
    esac
}

# a row proved equivalent or waived is not simulated unless it is named, and
# the run checks only that its old text still applies
apply_row() {
    local id=$1 file=$2 line=$3 old=$4 new=$5
    local copy=$out/$id note
    rm -rf "$copy"
    mkdir -p "$copy/$(dirname "$file")"
    cp "$root/$file" "$copy/$file"
    if note=$(apply_fault "$copy/$file" "$line" "$old" "$new"); then
        echo "applies${note:+ ($note)}, not simulated" >"$out/$id.result"
    else
        echo "line gone" >"$out/$id.result"
    fi
}

simulated() {
    [[ $1 != equivalent* && $1 != waived* ]] || [[ $only == *" $2 "* ]]
}

rows=$(grep -v '^#' "$table" | awk -F'\t' 'NR > 1 && NF == 10')
waived=$(echo "$rows" | awk -F'\t' '$10 ~ /^waived/' | wc -l)
selected=$(echo "$rows" | awk -F'\t' -v units=" $units_run " -v only="$only" \
    'index(units, " " $2 " ") && (only == "  " || index(only, " " $1 " "))')

# the tests of the simulated rows must pass on the unmodified sources
needed=$(while IFS=$'\t' read -r id _ _ _ _ _ _ _ test status; do
    [ -n "$id" ] && simulated "$status" "$id" && echo "$test"
done <<<"$selected" | sort -u)

# make check runs the same tests on the same sources, seeds and budgets, so their results there, in
# SUITE_DIR, stand for the baselines. A result counts only when it was written after this run started,
# and none within the limit fails the baseline
suite_limit=${SUITE_WAIT_LIMIT:-7200}
: >"$out/started"

# name of a test in dv/run_tests.sh, for a unit bench the suite's run of it
suite_name() {
    local spec
    spec=$(test_line "$1")
    if [ -n "$spec" ]; then
        echo "$spec" | awk '{ print $2 }'
    else
        echo "$1"
    fi
}

from_suite() {
    [ -n "${SUITE_DIR:-}" ] && [ "$(suite_name "$1")" != - ]
}

suite_result() {
    local test=$1 file waited=0
    file=${SUITE_DIR:-}/$(suite_name "$test").status
    while ! [ "$file" -nt "$out/started" ]; do
        if [ "$waited" -ge "$suite_limit" ]; then
            echo "no result of $test in $(dirname "$file") within $suite_limit s" >"$out/base_$test.result"
            return
        fi
        sleep 10
        waited=$((waited + 10))
    done
    if [ "$(cat "$file")" = 0 ]; then
        echo pass >"$out/base_$test.result"
    else
        echo "fail in the suite's run, $file" >"$out/base_$test.result"
    fi
    echo "$file" >"$out/base_$test.source"
}

run_base() {
    local test=$1
    fresh_copy "$out/base_$test"
    if build_ok "$out/base_$test" "$test" "$out/base_$test.build.log"; then
        run_test "$out/base_$test" "$test" "$out/base_$test.log" >"$out/base_$test.result"
    else
        echo "build error" >"$out/base_$test.result"
    fi
}

# wall and processor seconds of a baseline run or a row, in NAME.time and NAME.cpu
timed() {
    local name=$1 start=$SECONDS TIMEFORMAT='%U %S'
    shift
    { time "$@" 2>&3; } 3>&2 2>"$out/$name.cpu"
    echo "$((SECONDS - start))" >"$out/$name.time"
}

processor() {
    awk 'NF == 2 { printf "%.0f", $1 + $2 }' "$out/$1.cpu" 2>/dev/null
}

# length estimate of a test: the cycle budget of a top-level test, or the
# wall-clock limit of a unit bench, which puts the unit benches last
estimate() {
    local spec
    spec=$(test_line "$1")
    if [ -n "$spec" ]; then
        echo "$spec" | awk '{ print $7 }'
    else
        awk -v name="$1" '$1 == name && NF == 4 { print $4 * ($2 == "large" ? 2 : 1) }' "$root/dv/run_tests.sh"
    fi
}

rm -f "$out"/base_*.result "$out"/base_*.source "$out"/base_*.time "$out"/base_*.cpu
while IFS=$'\t' read -r id _; do
    [ -n "$id" ] && rm -f "$out/$id.result" "$out/$id.time" "$out/$id.cpu"
done <<<"$rows"

# the baselines not taken from the suite and the simulated rows share the jobs,
# longest first, and no row waits for its baseline
jobs_list=$(
    for test in $needed; do
        from_suite "$test" || printf '%s\tbase\t%s\n' "$(estimate "$test")" "$test"
    done
    while IFS=$'\t' read -r id unit file line class operator old new test status; do
        [ -z "$id" ] && continue
        simulated "$status" "$id" || continue
        printf '%s\trow\t%s\t%s\t%s\t%s\t%s\t%s\n' "$(estimate "$test")" "$id" "$file" "$line" "$old" "$new" "$test"
    done <<<"$selected"
)
jobs_list=$(echo "$jobs_list" | sort -t$'\t' -k1,1rn -s | cut -f2-)

while IFS=$'\t' read -r id unit file line class operator old new test status; do
    [ -z "$id" ] && continue
    simulated "$status" "$id" || apply_row "$id" "$file" "$line" "$old" "$new"
done <<<"$selected"

running=0
while IFS=$'\t' read -r kind name file line old new test; do
    [ -z "$kind" ] && continue
    if [ "$kind" = base ]; then
        timed "base_$name" run_base "$name" &
    else
        timed "$name" run_row "$name" "$file" "$line" "$old" "$new" "$test" &
    fi
    running=$((running + 1))
    if [ "$running" -ge "$jobs" ]; then
        wait -n
        running=$((running - 1))
    fi
done <<<"$jobs_list"
wait

# the waits for the suite's results take no job
for test in $needed; do
    from_suite "$test" && suite_result "$test" &
done
wait

declare -A baseline
for test in $needed; do
    baseline[$test]=$(cat "$out/base_$test.result" 2>/dev/null || echo "no result")
done

killed=0
failed=0
broken=0
not_run=0
excused=0
while IFS=$'\t' read -r id unit file line class operator old new test status; do
    [ -z "$id" ] && continue
    [ "$only" != "  " ] && [[ $only != *" $id "* ]] && continue
    where="$id $unit $file:$line $operator ($test)"
    if [ ! -f "$out/$id.result" ]; then
        echo "$where: not run: $unit has no passing test yet"
        not_run=$((not_run + 1))
        continue
    fi
    result=$(cat "$out/$id.result")
    case $result in
    applies*)
        result="$result, $status"
        excused=$((excused + 1))
        echo "$where: $result"
        continue
        ;;
    killed*)
        # a kill counts only when the test passes without the fault
        if [ "${baseline[$test]}" = pass ]; then
            killed=$((killed + 1))
        else
            result="$result, no kill: $test fails on the unmodified sources"
            failed=$((failed + 1))
        fi
        ;;
    survived* | timeout*)
        if [[ $status == waived* || $status == equivalent* ]]; then
            result="$result, $status"
            excused=$((excused + 1))
        else
            failed=$((failed + 1))
        fi
        ;;
    *)
        broken=$((broken + 1))
        ;;
    esac
    echo "$where: $result, $(cat "$out/$id.time") s, $(processor "$id") s of processor time"
done <<<"$rows"
for test in $needed; do
    if [ -f "$out/base_$test.source" ]; then
        echo "baseline $test: ${baseline[$test]}, the suite's run, $(cat "$out/base_$test.source")"
    else
        echo "baseline $test: ${baseline[$test]}, $(cat "$out/base_$test.time") s, $(processor "base_$test") s of processor time, log $out/base_$test.log"
    fi
done

echo "build errors, missing lines and rows outside their file list: $broken"
echo "waived or proved equivalent: $excused, not run: $not_run"
if [ "$waived" -gt 2 ]; then
    echo "$waived rows are waived, more than the two allowed"
    broken=$((broken + 1))
fi
echo "$killed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$broken" -eq 0 ]
