#!/usr/bin/env bash
# usage: dv/mutants/draw.sh [SCRATCH]
# draws the mutant lines into dv/mutants/mutants.tsv; rows already there are
# kept as they are, so a later draw only fills the units' shares it lacks
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
here=$root/dv/mutants
scratch=${1:-${BUILD_DIR:-$root/build}/mutants/draw}
seed="marquetry-rx mutants"
mkdir -p "$scratch"

# random source: sha-256 in counter mode over the seed string, 1 MiB
python3 - "$seed" "$scratch/random_source" <<'PY'
import hashlib
import sys
seed, path = sys.argv[1].encode(), sys.argv[2]
with open(path, "wb") as out:
    for block in range(32768):
        out.write(hashlib.sha256(seed + b":" + str(block).encode()).digest())
PY

# candidate lines, sorted so the draw does not depend on the directory order
python3 "$here/faults.py" candidates "$root" | LC_ALL=C sort -t$'\t' -k2,2 -k3,3n >"$scratch/candidates.tsv"

LC_ALL=C shuf --random-source="$scratch/random_source" "$scratch/candidates.tsv" >"$scratch/shuffled.tsv"

python3 "$here/faults.py" pick "$root" "$scratch/shuffled.tsv" "$here/mutants.tsv" "$here/retired.tsv"
