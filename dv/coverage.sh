#!/usr/bin/env bash
# line and branch coverage of rtl/ and the covergroup bins, over every test of
# the suite under Verilator: the tests of dv/run_tests.sh and the search cases
# of search-ci; prints the tables of dv/coverage_report.py
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=${BUILD_DIR:-$root/build}/coverage
jobs=${JOBS:-$(nproc)}
start=$(date +%s)

rm -rf "$out/tb" "$out/search" "$out/annotated" "$out/merged.dat"
mkdir -p "$out/search"
export VERILATOR_DIR=${VERILATOR_DIR:-${BUILD_DIR:-$root/build}/verilator_models} SIM_RUN=${COVERAGE_SIM:-$root/dv/verilator.sh}

# the search runs of search-ci, and the cases of the other duplex mode and CP type, which run here only
search_seeds="1 2 3"
search_cases="cfo_high cfo_low restart no_cell tdd cp_ext tdd_cp_ext"

# COVERAGE_TESTS names a part of the suite, run without the search runs; the
# units outside it have no counts, so such a run always fails the report
subset=${COVERAGE_TESTS:-}
if [ -n "$subset" ]; then
    search_seeds=""
    search_cases=""
fi
search_runs=$(for seed in $search_seeds; do echo "trial_$seed"; done
    for name in $search_cases; do echo "case_$name"; done)

# both runners share the job count, a quarter of it for the search cases
search_jobs=$(((jobs + 3) / 4))
TESTS="$subset" BUILD_DIR=$out/tb JOBS=$((jobs - search_jobs > 0 ? jobs - search_jobs : 1)) SIM_TB=${COVERAGE_SIM:-$root/dv/verilator.sh} \
    "$root/dv/run_tests.sh" >"$out/tests.txt" 2>&1 &
tests=$!
# a search run under Verilator took over an hour of wall time on a loaded machine, and the runner's own
# limit of an hour left it without counts, so here the testbench's cycle watchdog alone bounds it
if [ -n "$subset" ]; then
    : >"$out/search.txt"
    true &
else
    BUILD_DIR=$out/search SEEDS="$search_seeds" CASES="$search_cases" JOBS=$search_jobs TRIAL_TIMEOUT=${TRIAL_TIMEOUT:-86400} \
        "$root/dv/search/run_search.sh" >"$out/search.txt" 2>&1 &
fi
search=$!
status=0
wait "$tests" || status=1
wait "$search" || status=1
cat "$out/tests.txt" "$out/search.txt"
[ "$status" = 0 ] || echo "ERROR a test failed under Verilator, so coverage fails as well"

mapfile -t data < <(find "$out/tb" "$out/search" -name '*.dat')
if [ "${#data[@]}" -eq 0 ]; then
    echo "ERROR no coverage data was written"
    exit 1
fi

# every simulation of the suite must leave its counts, known issues included
# the suite's list only, because the runs outside it are not run here
suite_list='/^tests="/ { on = 1; next } /^"/ { on = 0 } on && NF == 4'
[ -n "$subset" ] && suite_list="$suite_list"' && index(" '"$subset"' ", " " $1 " ")'
mapfile -t runs < <(awk "$suite_list"' && ($2 == "small" || $2 == "large" || $2 == "unit") { print $1 }' \
    "$root/dv/run_tests.sh" | sed "s|.*|$out/tb/&|"
    [ -n "$search_runs" ] && echo "$search_runs" | sed "s|.*|$out/search/&|")
for run in "${runs[@]}"; do
    if [ ! -s "$run.dat" ]; then
        echo "ERROR $run.dat is missing, so that run's coverage was not counted"
        status=1
    fi
done
verilator_coverage --write "$out/merged.dat" "${data[@]}" || status=1
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" >/dev/null || status=1

# every top-level test and search run binds the covergroups
mapfile -t bound < <(awk "$suite_list"' && ($2 == "small" || $2 == "large") { print $1 }' "$root/dv/run_tests.sh" |
    sed "s|.*|$out/tb/&.dat|"
    [ -n "$search_runs" ] && echo "$search_runs" | sed "s|.*|$out/search/&.dat|")
for run in "${bound[@]}"; do
    if [ -s "$run" ] && ! grep -qa "covergroup" "$run"; then
        echo "ERROR $run holds no covergroup bins"
        status=1
    fi
done
python3 "$root/dv/coverage_report.py" "$out/merged.dat" "$root/dv/coverage_waivers.txt" \
    "$root/dv/tb/mqr_coverage.sv" || status=1
echo "coverage run took $(($(date +%s) - start)) s, annotated sources in $out/annotated"
exit "$status"
