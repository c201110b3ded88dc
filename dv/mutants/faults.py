#!/usr/bin/env python3
"""usage: faults.py draws
       faults.py seed DRAW
       faults.py candidates ROOT DRAW
       faults.py pick DRAW ROOT SHUFFLED TABLE [RETIRED]
"""
import os
import re
import sys

TABLE_NOTE = "# deliberate test bugs, each applied by dv/mutants/run.sh to a copy of rtl/ and never to the design"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status"]

# each draw: seed string, files (None for every unit file), rows, control rows, first id
DRAWS = {
    1: ("marquetry-rx mutants", None, 30, 15, 1),
    2: ("marquetry-rx mutants, second draw",
        ("mqr_rb_est_guard.v", "mqr_rb_lane_reader.v", "mqr_rb_bin_map.v", "mqr_rb_re_count.v",
         "mqr_crs_store.v", "mqr_crs_prev.v", "mqr_fft_occupancy.v", "mqr_sss_freq_est.v",
         "mqr_interp.v", "mqr_ip_align.v", "mqr_ip_fetch.v", "mqr_ip_locate.v", "mqr_ip_mac.v",
         "mqr_ip_port.v", "mqr_ip_taps.v", "mqr_ip_weights.v"),
        8, 4, 39),
    3: ("marquetry-rx mutants, third draw",
        ("mqr_eq_solve.v", "mqr_eq_solve_add.v", "mqr_eq_solve_col.v", "mqr_eq_solve_delay.v",
         "mqr_eq_solve_dot.v", "mqr_eq_solve_mul.v", "mqr_eq_solve_norm.v", "mqr_eq_solve_pivot.v",
         "mqr_eq_solve_scale.v", "mqr_eq_solve_subst.v", "mqr_eq_solve_taps.v", "mqr_eq_solve_vr.v",
         "mqr_crs_accum.v", "mqr_crs_gold.v", "mqr_crs_ls.v", "mqr_crs_mult.v", "mqr_crs_prev.v",
         "mqr_crs_stats.v"),
        8, 4, 47),
}

# status of a row that a later draw adds
DRAW_NAMES = {2: "second draw", 3: "third draw"}

# unit by file name prefix, first match wins
UNITS = [
    ("ctrl", ("mqr_ctrl",)),
    ("fft", ("mqr_fft",)),
    ("pss", ("mqr_pss_",)),
    ("frontend", ("mqr_frontend", "mqr_fe_")),
    ("tracking", ("mqr_tracking", "mqr_trk_")),
    ("re_buffer", ("mqr_re_buffer", "mqr_rb_")),
    ("crs_est", ("mqr_crs_",)),
    ("interp", ("mqr_interp", "mqr_ip_")),
    ("equalizer", ("mqr_equalizer", "mqr_eq_")),
    ("demapper", ("mqr_demapper", "mqr_dm_")),
    ("arbiter", ("mqr_llr_arbiter",)),
    ("sss", ("mqr_sss_",)),
]

# shared primitives and the top level with its build wrappers belong to no unit
NOT_UNITS = {"mqr_fifo.v", "mqr_skid.v", "mqr_ram_sp.v", "mqr_ram_2p.v", "mqr_rx.v", "mqr_rx_small.v", "mqr_rx_large.v"}

# catching test of units without a testbench of their own
UNIT_TESTS = {"ctrl": "tb_ctrl", "fft": "tb_fft", "pss": "tb_pss"}
SECOND_UNIT_TESTS = {"interp": "tb_interp", "re_buffer": "tb_rb_gate"}
THIRD_UNIT_TESTS = {"equalizer": "tb_eq_solve_small"}
SEARCH_FILES = ("mqr_fe_search.v", "mqr_fe_halfband.v")
SEARCH_TEST = "search_lock"
TOP_TEST = "basic_single"

# a target named for a state, handshake, counter, pointer or enable makes its line control logic
CONTROL_WORDS = {
    "state", "st", "valid", "ready", "busy", "done", "start", "stop", "en", "enable", "count", "cnt", "counter",
    "ptr", "head", "tail", "level", "req", "request", "grant", "ack", "full", "empty", "last", "first", "wait",
    "stall", "hold", "held", "push", "pop", "take", "fire", "go", "arm", "armed", "abort", "lock", "locked",
    "token", "slot", "free", "pending", "irq", "sel", "select", "idx", "index", "addr", "epoch", "active", "run",
    "running", "idle", "issue", "step", "tag", "fresh", "stale", "eligible", "older", "kill", "clear", "clr",
    "load", "advance", "drain", "error", "err", "overflow", "timer", "live", "decide", "hit", "match", "found",
    "behind", "accept", "flush", "ahead", "owner", "turn", "mode", "beat", "credit", "restart", "tick", "strobe",
    "pulse", "flag", "used", "read", "write", "we", "wr", "rd", "blocked", "bypass", "want", "leave", "enter",
}

DECL = re.compile(r"^\s*(input|output|inout|reg|wire|integer|genvar|localparam|parameter|real|time)\b")
SKIP = re.compile(r"^\s*(module|endmodule|function|endfunction|task|endtask|generate|endgenerate|for\b|begin\b|"
                  r"end\s*$|endcase|default\s*:\s*;|`|initial|\)|\(|\$|(end\s+)?else\s+begin\s*$)")
TERM = r"[A-Za-z_][\w]*(?:\[[^\]]*\])?"

# fixed operator list, in the order a line's faults are numbered
OPERATORS = [
    ("invert_cond", None),
    ("eq_to_ne", re.compile(r"(?<![=!<>])==(?!=)")),
    ("ne_to_eq", re.compile(r"!=(?!=)")),
    ("lt_to_le", re.compile(r"(?<![<])<(?![<=])")),
    ("gt_to_ge", re.compile(r"(?<![->=])>(?![>=])")),
    ("ge_to_gt", re.compile(r"(?<![>])>=")),
    ("and_to_or", re.compile(r"&&")),
    ("or_to_and", re.compile(r"\|\|")),
    ("bitand_to_or", re.compile(r" & ")),
    ("bitor_to_and", re.compile(r" \| ")),
    ("drop_not", re.compile(r"!(?!=)")),
    ("inc_to_dec", re.compile(r" \+ (?=(?:\d+'[bdh])?1\b)")),
    ("drop_term", re.compile(r" \+ " + TERM + r"(?=\s*(?:[);,}:?]| [+-] ))")),
    ("minus_to_plus", re.compile(r" - ")),
    ("const_flip", re.compile(r"1'b[01]")),
]

REPLACE = {
    "eq_to_ne": lambda m: "!=",
    "ne_to_eq": lambda m: "==",
    "lt_to_le": lambda m: "<=",
    "gt_to_ge": lambda m: ">=",
    "ge_to_gt": lambda m: ">",
    "and_to_or": lambda m: "||",
    "or_to_and": lambda m: "&&",
    "bitand_to_or": lambda m: " | ",
    "bitor_to_and": lambda m: " & ",
    "drop_not": lambda m: "",
    "inc_to_dec": lambda m: " - ",
    "drop_term": lambda m: "",
    "minus_to_plus": lambda m: " + ",
    "const_flip": lambda m: "1'b1" if m.group(0) == "1'b0" else "1'b0",
}


def unit_of(name):
    if name in NOT_UNITS or not name.startswith("mqr_") or not name.endswith(".v"):
        return None
    for unit, prefixes in UNITS:
        if name.startswith(prefixes):
            return unit
    return None


def test_of(unit, name, draw):
    if unit in UNIT_TESTS:
        return UNIT_TESTS[unit]
    if draw > 2 and unit in THIRD_UNIT_TESTS:
        return THIRD_UNIT_TESTS[unit]
    if draw > 1 and unit in SECOND_UNIT_TESTS:
        return SECOND_UNIT_TESTS[unit]
    if name in SEARCH_FILES or unit == "sss":
        return SEARCH_TEST
    return TOP_TEST


def code_region(text):
    # part of the line that faults may touch
    code = text.split("//", 1)[0].rstrip()
    if not code.strip() or SKIP.match(code):
        return None
    if DECL.match(code):
        # only the right-hand side of a declaration with an assignment
        if not re.match(r"^\s*wire\b", code):
            return None
        eq = re.search(r"(?<![=!<>])=(?!=)", code)
        if not eq:
            return None
        return eq.end(), len(code)
    return 0, len(code)


def condition_span(code, start):
    m = re.search(r"\bif\s*\(", code[start:])
    if not m:
        return None
    open_at = start + m.end() - 1
    depth = 0
    for pos in range(open_at, len(code)):
        if code[pos] == "(":
            depth += 1
        elif code[pos] == ")":
            depth -= 1
            if depth == 0:
                return open_at, pos + 1
    return None


def faults(text):
    # every (operator, new text) of a line, in operator order
    region = code_region(text)
    if region is None:
        return []
    start, end = region
    code = text[:end]
    found = []
    for name, pattern in OPERATORS:
        if name == "invert_cond":
            span = condition_span(code, start)
            if span:
                a, b = span
                found.append((name, text[:a] + "(!" + text[a:b] + ")" + text[b:]))
            continue
        counts = replication_counts(code)
        for m in pattern.finditer(code, start):
            if name in ("lt_to_le", "gt_to_ge") and in_brackets(code, m.start()):
                continue
            if any(a <= m.start() < b for a, b in counts):
                continue
            new = text[:m.start()] + REPLACE[name](m) + text[m.end():]
            if new != text:
                found.append((name, new))
    return found


def replication_counts(code):
    # a replication count sets a width, not logic, so it is left alone
    return [m.span(1) for m in re.finditer(r"\{([^{},;]*[^{},;\s][^{},;]*)\{", code)]


def in_brackets(code, pos):
    return code.count("[", 0, pos) > code.count("]", 0, pos)


def target(code):
    m = re.match(r"^\s*assign\s+([A-Za-z_]\w*)", code) or re.match(r"^\s*\.([A-Za-z_]\w*)\s*\(", code)
    if not m:
        m = re.match(r"^\s*wire\b[^=]*?([A-Za-z_]\w*)\s*=", code)
    if not m:
        m = re.match(r"^\s*(?:[\w'`]+\s*:\s*)?([A-Za-z_]\w*)(?:\[[^\]]*\])*\s*<?=", code)
    return m.group(1) if m else ""


def line_class(text):
    code = text.split("//", 1)[0]
    if re.search(r"\b(if|case|casez)\s*\(", code):
        return "control"
    name = target(code).lower()
    if re.match(r"^v\d", name):
        return "control"
    parts = set(name.split("_"))
    return "control" if parts & CONTROL_WORDS else "datapath"


def unit_files(root, draw):
    rtl = os.path.join(root, "rtl")
    files = DRAWS[draw][1]
    for name in sorted(os.listdir(rtl)):
        unit = unit_of(name)
        if unit is None or (files is not None and name not in files):
            continue
        path = os.path.join(rtl, name)
        with open(path) as handle:
            lines = handle.read().split("\n")
        if lines and "generated by" in lines[0]:
            continue
        yield unit, name, lines


def candidates(root, draw):
    for unit, name, lines in unit_files(root, draw):
        block = False
        for number, text in enumerate(lines, 1):
            if "/*" in text:
                block = "*/" not in text.split("/*", 1)[1]
                continue
            if block:
                block = "*/" not in text
                continue
            if "\t" in text or not faults(text):
                continue
            print("\t".join([unit, name, str(number), line_class(text)]))


def quotas(counts, control_counts, total_rows, control_rows):
    units = sorted(counts)
    share = {u: 1 for u in units}
    spare = total_rows - len(units)
    total = sum(counts.values())
    exact = {u: spare * counts[u] / total for u in units}
    for u in units:
        share[u] += int(exact[u])
    left = total_rows - sum(share.values())
    for u in sorted(units, key=lambda u: (-(exact[u] - int(exact[u])), u))[:left]:
        share[u] += 1

    control = {u: share[u] // 2 for u in units}
    odd = [u for u in units if share[u] % 2]
    odd.sort(key=lambda u: (-control_counts[u] / counts[u], u))
    for u in odd[:control_rows - sum(control.values())]:
        control[u] += 1
    if sum(control.values()) != control_rows:
        sys.exit("the unit shares cannot hold %d control lines" % control_rows)
    return {(u, "control"): control[u] for u in units} | {(u, "datapath"): share[u] - control[u] for u in units}


def read_rows(path):
    rows = []
    if os.path.exists(path):
        with open(path) as handle:
            for text in handle:
                if text.startswith("#") or not text.strip():
                    continue
                fields = text.rstrip("\n").split("\t")
                if fields[0] != "id":
                    rows.append(dict(zip(COLUMNS, fields)))
    return rows


def draw_of(row):
    # a row of a later draw is known by its id, and a replacement takes the draw of the row it replaces
    number = int(row["id"][1:])
    for draw, (_, _, total_rows, _, first_id) in DRAWS.items():
        if draw > 1 and first_id <= number < first_id + total_rows:
            return draw
    if "replaces " in row["status"]:
        return draw_of({"id": row["status"].split("replaces ", 1)[1].split()[0].rstrip(",;"), "status": ""})
    return 1


def pick(draw, root, shuffled, table, retired):
    rows = read_rows(table)
    gone = read_rows(retired)
    taken = {(r["file"], r["old"]) for r in rows + gone}
    _, _, total_rows, control_rows, first_id = DRAWS[draw]
    next_id = max([int(r["id"][1:]) for r in rows + gone] + [0]) + 1

    drawn = []
    with open(shuffled) as handle:
        for text in handle:
            unit, name, number, kind = text.rstrip("\n").split("\t")
            drawn.append((unit, name, int(number), kind))

    # a draw fills every share once; after that it only replaces its own retired rows
    if draw == 1:
        made = bool(rows or gone)
    else:
        made = any(int(r["id"][1:]) >= first_id for r in rows + gone)
    if not made:
        if next_id != first_id:
            sys.exit("draw %d starts at m%02d, but the next free id is m%02d" % (draw, first_id, next_id))
        counts = {}
        control_counts = {}
        for unit, _, _, kind in drawn:
            counts[unit] = counts.get(unit, 0) + 1
            control_counts[unit] = control_counts.get(unit, 0) + (kind == "control")
        shares = quotas(counts, control_counts, total_rows, control_rows)
        slots = [(unit, kind, "") for (unit, kind), n in sorted(shares.items()) for _ in range(n)]
    else:
        replaced = {r["status"].split("replaces ", 1)[1] for r in rows + gone if "replaces " in r["status"]}
        slots = [(r["unit"], r["class"], r["id"]) for r in gone if r["id"] not in replaced and draw_of(r) == draw]

    sources = {}
    added = []
    for position, (unit, name, number, kind) in enumerate(drawn):
        open_slots = [slot for slot in slots if slot[:2] == (unit, kind)]
        if not open_slots:
            continue
        if name not in sources:
            with open(os.path.join(root, "rtl", name)) as handle:
                sources[name] = handle.read().split("\n")
        text = sources[name][number - 1]
        old = text.strip()
        if ("rtl/" + name, old) in taken:
            continue
        choices = faults(text)
        operator, new = choices[position % len(choices)]
        slot = open_slots[0]
        status = "drawn, replaces " + slot[2] if slot[2] else "drawn"
        if draw in DRAW_NAMES and not slot[2]:
            status = "drawn, " + DRAW_NAMES[draw]
        added.append(["m%02d" % next_id, unit, "rtl/" + name, str(number), kind, operator, old, new.strip(),
                      test_of(unit, name, draw), status])
        taken.add(("rtl/" + name, old))
        slots.remove(slot)
        next_id += 1

    if slots:
        sys.exit("not enough candidate lines for " + ", ".join("%s %s" % slot[:2] for slot in slots))

    new_file = not os.path.exists(table)
    with open(table, "a") as handle:
        if new_file:
            handle.write(TABLE_NOTE + "\n")
            handle.write("\t".join(COLUMNS) + "\n")
        for row in added:
            handle.write("\t".join(row) + "\n")
    print("draw %d: %d rows added, %d kept" % (draw, len(added), len(rows)))


if __name__ == "__main__":
    if len(sys.argv) == 2 and sys.argv[1] == "draws":
        print(" ".join(str(draw) for draw in sorted(DRAWS)))
    elif len(sys.argv) == 3 and sys.argv[1] == "seed":
        print(DRAWS[int(sys.argv[2])][0])
    elif len(sys.argv) == 4 and sys.argv[1] == "candidates":
        candidates(sys.argv[2], int(sys.argv[3]))
    elif len(sys.argv) in (6, 7) and sys.argv[1] == "pick":
        pick(int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5], sys.argv[6] if len(sys.argv) == 7 else "")
    else:
        sys.exit(__doc__.strip())
