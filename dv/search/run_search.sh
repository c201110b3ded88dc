#!/usr/bin/env bash
# cell-search trials on the large build and the directed cases named in CASES: one line per
# trial, the rate, then "N passed, M failed"
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD_DIR:-$root/build/search}
sim=${SIM_RUN:-$root/tools/sim_run.sh}
trials=${N:-200}
first=${FIRST_SEED:-1}
seeds=${SEEDS-$(seq "$first" $((first + trials - 1)))}
jobs=${JOBS:-8}
limit=${LIMIT_MINUTES:-0}
required=95
trial_timeout=${TRIAL_TIMEOUT:-3600}

# directed cases, run when named in CASES: name, seed, plusargs
case_table="
cfo_high  41  +cfo=7400 +snr=10 +halfframes=1 +threshold=128
cfo_low   42  +cfo=-7400 +snr=10 +halfframes=1 +threshold=128 +searches=2
restart   43  +snr=10 +halfframes=1 +threshold=128 +abort_in_sss
no_cell   44  +snr=-20 +halfframes=1 +threshold=255 +expect_none
tdd       45  +cfo=3000 +snr=10 +halfframes=1 +threshold=128 +tdd
cp_ext    46  +cfo=-3000 +snr=10 +halfframes=1 +threshold=128 +cp_ext
tdd_cp_ext 47 +snr=10 +halfframes=1 +threshold=128 +tdd +cp_ext
"
cases=${CASES:-}

# the limit of a run through the job pool leaves out its wait for a slot
run_limit=(timeout "$trial_timeout")
if [ "$(basename "$sim")" = job_pool.sh ]; then
    run_limit=()
    export POOL_TIMEOUT=$trial_timeout
fi

tx_sources="$root/dv/tx/mqr_tx.c $root/dv/tx/mqr_tx_phy.c $root/dv/tx/mqr_tx_dpi.c"
model_sources=$(ls "$root"/dv/model/mqr_model_*.c | grep -v selftest)
mkdir -p "$build"
rm -f "$build"/trial_*.log "$build"/trial_*.line "$build"/trial_*.cpu "$build"/case_*.log "$build"/case_*.line "$build"/case_*.cpu

# one trial: name of its log, seed, then more plusargs
run_one() {
    local name=$1 seed=$2
    shift 2
    local log="$build/$name.log"
    local line rc=0 cpu TIMEFORMAT='%U %S'
    # shellcheck disable=SC2086
    { time "${run_limit[@]}" "$sim" "$log" "$root/dv/search/tb_search.f" tb_search "$seed" $tx_sources \
        $model_sources --threads 1 "+seed=$seed" "$@" ${SEARCH_ARGS:-} 2>&3 || rc=$?; } 3>&2 2>"$build/$name.cpu"
    cpu=$(awk 'NF == 2 { printf "%.0f", $1 + $2 }' "$build/$name.cpu")
    line=$(grep -m1 "^TRIAL " "$log")
    # a trial without its result line crashed or hung, and counts as failed
    if [ -z "$line" ]; then
        line="TRIAL seed=$seed result=FAIL reason=no-result-line,exit=$rc"
    elif [ "$rc" -ne 0 ] || grep -q "^ERROR" "$log"; then
        # an assertion, a model mismatch or a testbench error fails the trial whatever the search found
        line="${line/result=PASS/result=FAIL} errors-in-log,exit=$rc"
    fi
    [[ $name == case_* ]] && line="${line/TRIAL /TRIAL ${name} }"
    echo "$line" >"$build/$name.line"
    echo "$line processor=${cpu:-?}s"
}

for name in $cases; do
    if ! echo "$case_table" | awk -v name="$name" '$1 == name { found = 1 } END { exit !found }'; then
        echo "unknown case $name"
        echo "0 passed, 1 failed"
        exit 1
    fi
done

start=$(date +%s)
running=0
planned=0
launched=0
# the directed cases go first, so a time limit never drops them
jobs_list=$(for name in $cases; do echo "$case_table" | awk -v name="$name" '$1 == name { $1 = "case_" $1; print }'; done
    for seed in $seeds; do echo "trial_$seed $seed"; done)
while read -r name seed args; do
    [ -z "$name" ] && continue
    [[ $name == trial_* ]] && planned=$((planned + 1))
    if [[ $name == trial_* ]] && [ "$limit" -gt 0 ] && [ $(($(date +%s) - start)) -ge $((limit * 60)) ]; then
        continue
    fi
    # shellcheck disable=SC2086
    run_one "$name" "$seed" $args &
    launched=$((launched + 1))
    running=$((running + 1))
    if [ "$running" -ge "$jobs" ]; then
        wait -n
        running=$((running - 1))
    fi
done <<<"$jobs_list"
wait
elapsed=$(($(date +%s) - start))

passed=$(cat "$build"/trial_*.line 2>/dev/null | grep -c "result=PASS")
ran=$(cat "$build"/trial_*.line 2>/dev/null | grep -c "^TRIAL ")
failed=$((ran - passed))
case_passed=$(cat "$build"/case_*.line 2>/dev/null | grep -c "result=PASS")
case_ran=$(cat "$build"/case_*.line 2>/dev/null | grep -c "^TRIAL ")
status=0

echo "trials run: $ran of $planned, wall clock ${elapsed} s, $jobs in parallel"
if [ "$ran" -gt 0 ]; then
    awk -v p="$passed" -v n="$ran" 'BEGIN { printf "search rate: %d of %d correct, %.1f %%\n", p, n, 100 * p / n }'
fi
if [ "$ran" -lt "$planned" ]; then
    echo "not every planned trial ran: the time limit of $limit minutes stopped the launch"
    status=1
fi
if [ "$planned" -gt 0 ] && { [ "$ran" -eq 0 ] || [ $((100 * passed)) -lt $((required * ran)) ]; }; then
    echo "search rate below $required %"
    status=1
fi
ncases=$(echo "$cases" | wc -w)
if [ "$ncases" -gt 0 ]; then
    echo "directed cases: $case_passed of $ncases passed"
    [ "$case_passed" -eq "$ncases" ] || status=1
fi
echo "$((passed + case_passed)) passed, $((failed + ncases - case_passed)) failed"
exit $status
