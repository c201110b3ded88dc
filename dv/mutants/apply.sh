# shellcheck shell=bash
# sourced by run.sh and prove.sh

# apply one row to the copy; exit 3 when the old text is not in the file
apply_fault() {
    python3 - "$@" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as handle:
    lines = handle.read().split("\n")
at = line - 1
if at >= len(lines) or lines[at].strip() != old:
    hits = [i for i, text in enumerate(lines) if text.strip() == old]
    if len(hits) != 1:
        sys.exit(3)
    at = hits[0]
    print("moved to line %d" % (at + 1))
text = lines[at]
lines[at] = text[:len(text) - len(text.lstrip())] + new
with open(path, "w") as handle:
    handle.write("\n".join(lines))
PY
}
