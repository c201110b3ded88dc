#!/usr/bin/env python3
"""Line and branch coverage of rtl/ per unit, and the covergroup bins of the tests.

usage: coverage_report.py MERGED.dat WAIVERS COVERAGE_MODULE
Exits non-zero when any unit or the total is below the target, on an unhit bin, on a hit illegal bin, on a
line it cannot parse, when a file of rtl/ has no point, or when a covergroup
of the coverage module left no bins in the data.
"""
import collections
import os
import re
import sys

TARGET = 90.0
UNITS = [
    ("crs_est", "mqr_crs_"), ("ctrl", "mqr_ctrl"), ("demapper", "mqr_dm_"),
    ("demapper", "mqr_demapper"), ("equalizer", "mqr_eq"), ("frontend", "mqr_fe_"),
    ("frontend", "mqr_frontend"), ("fft", "mqr_fft"), ("interp", "mqr_ip_"),
    ("interp", "mqr_interp"), ("arbiter", "mqr_llr_"), ("pss", "mqr_pss_"),
    ("re_buffer", "mqr_rb_"), ("re_buffer", "mqr_re_buffer"), ("sss", "mqr_sss_"),
    ("tracking", "mqr_trk_"), ("tracking", "mqr_tracking"), ("shared", "mqr_"),
]


def unit_of(name):
    for unit, prefix in UNITS:
        if name.startswith(prefix):
            return unit
    return "other"


def fail(problems, text):
    problems.append(text)
    print("ERROR " + text)


def read_waivers(path, problems):
    """file -> reason for the whole file, (file, line) -> reason for one line"""
    files, lines = {}, {}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r"^(rtl/\S+?\.vh?)(?::(\d+))?\s+(\S.*)$", text)
            if not match:
                fail(problems, f"{path}:{number}: cannot parse waiver: {text}")
                continue
            name, line, reason = match.groups()
            if line:
                lines[(name, int(line))] = reason
            else:
                files[name] = reason
    return files, lines


def read_points(path, root, problems):
    """line and branch points of rtl/, (file, kind, line, column, comment) -> hits
    summed over instances, and covergroup bins, name -> [type, hits] summed over
    every model that wrote them"""
    points = collections.Counter()
    spans = {}
    bins = {}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                fail(problems, f"{path}:{number}: cannot parse")
                continue
            fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if part)
            hits = int(match.group(2))

            # the small and large models, and the search model, name the same
            # source by different paths, so a bin is known by its name alone
            if fields.get("t") == "covergroup":
                if "h" not in fields:
                    fail(problems, f"{path}:{number}: covergroup bin without a name")
                    continue
                kind = fields.get("bin_type", "bin")
                entry = bins.setdefault(fields["h"], [kind, 0])
                if entry[0] != kind:
                    fail(problems, f"{fields['h']}: a {entry[0]} in one model and a {kind} in another")
                entry[1] += hits
                continue

            try:
                name = os.path.relpath(os.path.realpath(fields["f"]), root)
                kind = fields["t"]
                key = (name, kind, int(fields["l"]), fields["n"], fields["o"])
            except (KeyError, ValueError):
                fail(problems, f"{path}:{number}: point without file, type, line or comment")
                continue
            if not name.startswith("rtl/") or kind not in ("line", "branch"):
                continue
            points[key] += hits
            spans[key] = fields.get("S", fields["l"])
    return points, spans, bins


def declared_covergroups(path):
    with open(path) as handle:
        return re.findall(r"^\s*covergroup\s+(\w+)", handle.read(), re.MULTILINE)


def span_lines(span):
    for part in span.split(","):
        low, _, high = part.partition("-")
        yield from range(int(low), int(high or low) + 1)


def main():
    merged, waiver_path, module_path = sys.argv[1:4]
    root = os.path.realpath(os.path.join(os.path.dirname(__file__), ".."))
    problems = []
    waived_files, waived_lines = read_waivers(waiver_path, problems)
    points, spans, bins = read_points(merged, root, problems)

    # a line counts once, hit when any point that spans it was hit
    line_hit = {}
    branches = {}
    for key, hits in points.items():
        name, kind, line = key[0], key[1], key[2]
        if name in waived_files:
            continue
        if kind == "line":
            for number in span_lines(spans[key]):
                if (name, number) in waived_lines:
                    continue
                line_hit[(name, number)] = line_hit.get((name, number), False) or hits > 0
        elif (name, line) not in waived_lines:
            branches[key] = hits > 0

    sources = sorted("rtl/" + f for f in os.listdir(os.path.join(root, "rtl")) if f.endswith(".v"))
    seen = {key[0] for key in points}
    for name in sources:
        if name not in seen and name not in waived_files:
            fail(problems, f"{name}: no coverage point measured and no waiver")
    for name in waived_files:
        if not os.path.isfile(os.path.join(root, name)):
            fail(problems, f"waiver names {name}, which is not in rtl/")
    for (name, number), reason in waived_lines.items():
        if not any(key[0] == name and number in span_lines(spans[key]) for key in points):
            fail(problems, f"waiver names {name}:{number}, which holds no coverage point")

    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), hit in line_hit.items():
        row = table[unit_of(os.path.basename(name))]
        row[0] += hit
        row[1] += 1
    for key, hit in branches.items():
        row = table[unit_of(os.path.basename(key[0]))]
        row[2] += hit
        row[3] += 1

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    # every unit is judged on its own, so a high total cannot hide a short unit
    print(f"{'unit':<11} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    totals = [0, 0, 0, 0]
    short = []
    for unit in sorted(table):
        row = table[unit]
        totals = [a + b for a, b in zip(totals, row)]
        line_unit = percent(row[0], row[1])
        branch_unit = percent(row[2], row[3])
        mark = ""
        if line_unit < TARGET or branch_unit < TARGET:
            short.append(unit)
            mark = "  below target"
        print(f"{unit:<11} {row[0]:>7}/{row[1]:<7} {line_unit:>6.1f} "
              f"{row[2]:>7}/{row[3]:<7} {branch_unit:>6.1f}{mark}")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print(f"{'total':<11} {totals[0]:>7}/{totals[1]:<7} {line_total:>6.1f} "
          f"{totals[2]:>7}/{totals[3]:<7} {branch_total:>6.1f}")
    print(f"excluded: {len(waived_files)} files and {len(waived_lines)} lines, "
          f"each with its reason in {os.path.relpath(waiver_path, root)}")
    if totals[1] == 0 or totals[3] == 0:
        fail(problems, "no line or branch point of rtl/ was measured")
    for unit in short:
        fail(problems, f"unit {unit}: line or branch coverage below {TARGET:.0f} %")
    if line_total < TARGET or branch_total < TARGET:
        fail(problems, f"total line or branch coverage below {TARGET:.0f} %")

    # covergroup bins; ignore and illegal bins are listed but not required
    groups = declared_covergroups(module_path)
    if not groups:
        fail(problems, f"{module_path}: no covergroup declared")
    for group in groups:
        if not any(name.split(".")[0] == group for name in bins):
            fail(problems, f"covergroup {group} left no bins in the coverage data")
    for name in bins:
        if name.split(".")[0] not in groups:
            fail(problems, f"bin {name} belongs to no covergroup of {os.path.relpath(module_path, root)}")
    required = [name for name in bins if bins[name][0] == "bin"]
    hit = sum(1 for name in required if bins[name][1] > 0)
    print(f"covergroup bins, summed over every run: {hit} of {len(required)} hit")
    for group in groups:
        names = [name for name in required if name.split(".")[0] == group]
        print(f"  {group:<18} {sum(1 for name in names if bins[name][1] > 0):>4} of {len(names):<4} hit")
    for name in sorted(bins):
        kind, hits = bins[name]
        note = "" if kind == "bin" else f" ({kind})"
        print(f"  {name:<58} {hits:>10}{note}")
        if kind == "bin" and hits == 0:
            fail(problems, f"bin {name} was never hit")
        elif kind == "illegal" and hits > 0:
            fail(problems, f"illegal bin {name} was hit")
        elif kind not in ("bin", "ignore", "illegal"):
            fail(problems, f"bin {name} is of type {kind}, which the report does not judge")

    print(f"coverage: {'FAIL' if problems else 'PASS'}, {len(problems)} problems")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
