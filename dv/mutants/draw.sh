#!/usr/bin/env bash
# usage: dv/mutants/draw.sh [SCRATCH]
# draws the mutant lines into dv/mutants/mutants.tsv; rows already there are
# kept as they are, so a later run only fills the draws and replacements it lacks
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
here=$root/dv/mutants
scratch=${1:-${BUILD_DIR:-$root/build}/mutants/draw}
mkdir -p "$scratch"

# the draws in order, each with its own seed string and files (DRAWS in faults.py)
for draw in $(python3 "$here/faults.py" draws); do
    seed=$(python3 "$here/faults.py" seed "$draw")
    work=$scratch/draw$draw
    mkdir -p "$work"

    # random source: sha-256 in counter mode over the seed string, 1 MiB
    python3 - "$seed" "$work/random_source" <<'PY'
import hashlib
import sys
seed, path = sys.argv[1].encode(), sys.argv[2]
with open(path, "wb") as out:
    for block in range(32768):
        out.write(hashlib.sha256(seed + b":" + str(block).encode()).digest())
PY

    # candidate lines, sorted so the draw does not depend on the directory order
    python3 "$here/faults.py" candidates "$root" "$draw" | LC_ALL=C sort -t$'\t' -k2,2 -k3,3n >"$work/candidates.tsv"

    LC_ALL=C shuf --random-source="$work/random_source" "$work/candidates.tsv" >"$work/shuffled.tsv"

    python3 "$here/faults.py" pick "$draw" "$root" "$work/shuffled.tsv" "$here/mutants.tsv" "$here/retired.tsv"
done
