#!/usr/bin/env bash
# usage: job_pool.sh WORDS...   (as a runner's SIM_RUN or SIM_TB)
# runs $POOL_COMMAND WORDS... on one of $POOL_SLOTS slots shared by every
# runner that names the same $POOL_DIR; without POOL_DIR it runs at once.
# POOL_TIMEOUT limits the run in seconds, the wait for a slot not counted, and
# a run stopped by it exits with 124
set -uo pipefail

command=${POOL_COMMAND:?POOL_COMMAND must name the simulator command}
limit=()
[ -n "${POOL_TIMEOUT:-}" ] && limit=(timeout "$POOL_TIMEOUT")
if [ -z "${POOL_DIR:-}" ]; then
    exec "${limit[@]}" "$command" "$@"
fi
pool=$POOL_DIR
slots=${POOL_SLOTS:-$(nproc)}
mkdir -p "$pool/queue"

# length estimate from the cycle budget, doubled on the large build. The
# search runs are the longest single runs, so they go first
estimate=1000000
large=1
for word in "$@"; do
    case $word in
    +budget=*) estimate=${word#+budget=} ;;
    */tb_large.f) large=2 ;;
    esac
done
estimate=$((estimate * large * ${POOL_WEIGHT:-1}))
case " $* " in
*/tb_search.f*) estimate=999999999999 ;;
esac

# queue ticket, longest estimate first, then earliest arrival
ticket=$(printf '%015d.%s.%d' $((999999999999999 - estimate)) "$(date +%s%N)" $$)
: >"$pool/queue/$ticket"
trap 'rm -f "$pool/queue/$ticket"' EXIT
trap 'exit 143' TERM
trap 'exit 130' INT

# a ticket whose process is gone, or whose number now belongs to another
# process, was left by a killed run and is dropped
arrival=$SECONDS
while :; do
    exec 8>"$pool/lock"
    flock 8
    first=""
    for entry in $(ls "$pool/queue"); do
        if grep -qs job_pool "/proc/${entry##*.}/cmdline"; then
            first=$entry
            break
        fi
        rm -f "$pool/queue/$entry"
    done
    if [ "$first" = "$ticket" ]; then
        for ((slot = 0; slot < slots; slot++)); do
            exec 9>"$pool/slot.$slot"
            if flock -n 9; then
                rm -f "$pool/queue/$ticket"
                trap - EXIT
                exec 8>&-
                # the runners time a run from before this wait, so the wait is written beside its log
                case $1 in
                *.log) echo "$((SECONDS - arrival))" >"${1%.log}.wait" ;;
                esac

                # this shell holds the slot and the command gets no copy of its lock, so
                # that a process the command leaves behind cannot keep the slot
                POOL_DIR="" "${limit[@]}" "$command" "$@" 9>&- &
                child=$!
                trap 'kill -TERM "$child" 2>/dev/null' TERM INT
                while :; do
                    wait "$child"
                    status=$?
                    kill -0 "$child" 2>/dev/null || break
                done
                exit "$status"
            fi
            exec 9>&-
        done
    fi
    exec 8>&-
    sleep 2
done
