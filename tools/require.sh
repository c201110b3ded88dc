#!/usr/bin/env bash
# the tools that make check calls, which come with the machine image
set -euo pipefail
for tool in verilator slang poppy gatesyn sby yosys yices-smt2 bitwuzla sta; do
    command -v "$tool" >/dev/null 2>&1 || { echo "missing tool: $tool" >&2; exit 1; }
done
