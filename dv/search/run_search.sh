#!/usr/bin/env bash
# cell-search trials on the large build: one line per trial, the rate, then "N passed, M failed"
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD_DIR:-$root/build/search}
sim=${SIM_RUN:-$root/tools/sim_run.sh}
trials=${N:-200}
first=${FIRST_SEED:-1}
seeds=${SEEDS:-$(seq "$first" $((first + trials - 1)))}
jobs=${JOBS:-8}
limit=${LIMIT_MINUTES:-0}
required=95
trial_timeout=${TRIAL_TIMEOUT:-3600}

tx_sources="$root/dv/tx/mqr_tx.c $root/dv/tx/mqr_tx_phy.c $root/dv/tx/mqr_tx_dpi.c"
mkdir -p "$build"
rm -f "$build"/trial_*.log "$build"/trial_*.line

run_one() {
    local seed=$1
    local log="$build/trial_$seed.log"
    local line rc=0
    timeout "$trial_timeout" "$sim" "$log" "$root/dv/search/tb_search.f" tb_search "$seed" $tx_sources \
        --threads 1 "+seed=$seed" ${SEARCH_ARGS:-} || rc=$?
    line=$(grep -m1 "^TRIAL " "$log")
    # a trial without its result line crashed or hung, and counts as failed
    if [ -z "$line" ]; then
        line="TRIAL seed=$seed result=FAIL reason=no-result-line,exit=$rc"
    elif [ "$rc" -ne 0 ] || grep -q "^ERROR" "$log"; then
        # an assertion or a testbench error fails the trial whatever the search found
        line="${line/result=PASS/result=FAIL} errors-in-log,exit=$rc"
    fi
    echo "$line" >"$build/trial_$seed.line"
    echo "$line"
}

start=$(date +%s)
running=0
planned=0
launched=0
for seed in $seeds; do
    planned=$((planned + 1))
    if [ "$limit" -gt 0 ] && [ $(($(date +%s) - start)) -ge $((limit * 60)) ]; then
        continue
    fi
    run_one "$seed" &
    launched=$((launched + 1))
    running=$((running + 1))
    if [ "$running" -ge "$jobs" ]; then
        wait -n
        running=$((running - 1))
    fi
done
wait
elapsed=$(($(date +%s) - start))

passed=$(cat "$build"/trial_*.line 2>/dev/null | grep -c "result=PASS")
ran=$(cat "$build"/trial_*.line 2>/dev/null | grep -c "^TRIAL ")
failed=$((ran - passed))
status=0

echo "trials run: $ran of $planned, wall clock ${elapsed} s, $jobs in parallel"
if [ "$ran" -gt 0 ]; then
    awk -v p="$passed" -v n="$ran" 'BEGIN { printf "search rate: %d of %d correct, %.1f %%\n", p, n, 100 * p / n }'
fi
if [ "$ran" -lt "$planned" ]; then
    echo "not every planned trial ran: the time limit of $limit minutes stopped the launch"
    status=1
fi
if [ "$ran" -eq 0 ] || [ $((100 * passed)) -lt $((required * ran)) ]; then
    echo "search rate below $required %"
    status=1
fi
echo "$passed passed, $failed failed"
exit $status
