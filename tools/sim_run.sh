#!/usr/bin/env bash
# usage: sim_run.sh LOG FILELIST TOP SEED [more simulator words...]
set -euo pipefail
log=$1
filelist=$2
top=$3
seed=$4
shift 4

# the C sources among the words are built once into a shared library, kept
# under a key of their text and headers, and loaded with -sv_lib; a C source
# on Poppy's command line is compiled again by every run, at -O1
words=()
sources=()
includes=()
for word in "$@"; do
    case $word in
    *.c) sources+=("$word") ;;
    -I*) includes+=("$word"); words+=("$word") ;;
    *) words+=("$word") ;;
    esac
done

if [ ${#sources[@]} -gt 0 ]; then
    cflags=(-O2 -w -shared -fPIC)
    folders=$( (for source in "${sources[@]}"; do dirname "$source"; done
        for include in "${includes[@]}"; do echo "${include#-I}"; done) | sort -u)
    # shellcheck disable=SC2086
    key=$( (echo "${cflags[*]} ${includes[*]} ${sources[*]}"; cat "${sources[@]}"
        find $folders -maxdepth 1 -name '*.h' | sort | xargs cat) | md5sum | cut -c1-16)
    library_dir=${SIM_DPI_DIR:-$(dirname "$log")/dpi}
    library=$library_dir/dpi_$key.so
    mkdir -p "$library_dir"
    (
        flock 9
        if [ ! -f "$library" ]; then
            cc "${cflags[@]}" "${includes[@]}" -o "$library.tmp$$" "${sources[@]}" -lm &&
                mv "$library.tmp$$" "$library"
        fi
    ) 9>"$library_dir/.lock" >"$log" 2>&1 || exit 1
    words+=(-sv_lib "$library")
fi

# one thread a run, for the simulation and for the build, because the runners
# keep every core busy with runs and more threads only cost processor time
# there: the build's own threads added 15 to 35 % to the processor time of
# a top-level test
# SIM_STOP_AFTER_ERRORS ends a run at that many errors
exec poppy sim -F "$filelist" --top "$top" --seed "$seed" --threads "${SIM_THREADS:-1}" \
    --build-threads "${SIM_BUILD_THREADS:-1}" \
    ${SIM_STOP_AFTER_ERRORS:+--stop-after-errors "$SIM_STOP_AFTER_ERRORS"} "${words[@]}" >"$log" 2>&1
