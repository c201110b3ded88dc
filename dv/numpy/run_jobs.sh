# shellcheck shell=bash
# sourced by run_accuracy.sh and run_stage_swap.sh

# run_jobs JOBS FUNCTION: FUNCTION once for every line of the standard input,
# with the line's words as its arguments, at most JOBS at once, then waits
run_jobs() {
    local jobs=$1 function=$2 line running=0
    while read -r line; do
        [ -z "$line" ] && continue
        # shellcheck disable=SC2086
        "$function" $line &
        running=$((running + 1))
        if [ "$running" -ge "$jobs" ]; then
            wait -n
            running=$((running - 1))
        fi
    done
    wait
}
