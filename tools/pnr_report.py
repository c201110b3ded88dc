#!/usr/bin/env python3
# usage: tools/pnr_report.py OUT_DIR UNIT...
# a unit fails on any miss, and so does a report or line that is not understood
import hashlib
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SIDES = ("setup", "hold")
COUNTS = ("signal_nets", "unrouted_nets", "wiring_faults", "unclocked_pins", "unconstrained_endpoints")
# 307.2 MHz in ps
CLOCK_PERIOD = 1e6 / 307.2


class Unreadable(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise Unreadable(f"missing {path}")
    return path.read_text(errors="replace")


def drc_count(path):
    text = read_text(path)
    count = len(re.findall(r"^\s*violation type:", text, re.M))
    if count == 0 and text.strip():
        raise Unreadable(f"no violation lines in non-empty {path}")
    return count


def ports_without_delays(netlist_path, sdc_path):
    netlist = read_text(netlist_path)
    sdc = read_text(sdc_path)
    ports = []
    for _, width, name in re.findall(r"^\s*(input|output)\s*(\[\d+:\d+\])?\s*(\S+)\s*;", netlist, re.M):
        if width:
            high, low = sorted(map(int, width[1:-1].split(":")), reverse=True)
            ports += [f"{name}[{bit}]" for bit in range(low, high + 1)]
        else:
            ports.append(name)
    if not ports:
        raise Unreadable(f"no ports in {netlist_path}")
    delays = {}
    for port_kind, side, port in re.findall(
            r"^set_(input|output)_delay \S+ -clock \[get_clocks \{clk\}\] -(min|max) -add_delay \[get_ports \{([^}]*)\}\]",
            sdc, re.M):
        delays.setdefault(port, set()).add(side)
    return [port for port in ports if port != "clk" and delays.get(port) != {"min", "max"}]


def changed_sources(path):
    root = Path(__file__).resolve().parent.parent
    changed = []
    for line in read_text(path).splitlines():
        match = re.fullmatch(r"([0-9a-f]{64})  (\S+)", line)
        if not match:
            raise Unreadable(f"{path}: {line!r}")
        source = root / match.group(2)
        if not source.is_file() or hashlib.sha256(source.read_bytes()).hexdigest() != match.group(1):
            changed.append(match.group(2))
    return changed


def unit_row(out_dir, unit):
    base = out_dir / unit
    row = {"unit": unit}
    faults = []

    changed = changed_sources(base / "rtl.sha256")
    if changed:
        faults.append(f"sources changed since the run, such as {changed[0]}")

    times = {}
    for line in read_text(base / "times.txt").splitlines():
        match = re.fullmatch(r"(\w+)_rc (\d+) seconds (\d+)", line.strip())
        if not match:
            raise Unreadable(f"{base / 'times.txt'}: {line!r}")
        times[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    for step in ("synth", "flow", "eq"):
        if step not in times:
            raise Unreadable(f"{base / 'times.txt'}: no {step} line")
    row["minutes"] = sum(seconds for _, seconds in times.values()) / 60
    if times["synth"][0] != 0:
        faults.append(f"synthesis exit {times['synth'][0]}")
    if times["flow"][0] != 0:
        faults.append(f"flow exit {times['flow'][0]}")

    summary = read_text(base / "synth" / "summary.txt").split()
    match = re.fullmatch(r"\S+ cells (\d+) macros (\d+) worst_slack_ps \S+ tns_ps \S+", " ".join(summary))
    if not match:
        raise Unreadable(f"{base / 'synth' / 'summary.txt'}: {' '.join(summary)!r}")
    row["cells"], row["macros"] = int(match.group(1)), int(match.group(2))

    reports = base / "flow" / "reports" / "asap7" / unit / "base"
    signoff = {}
    for line in read_text(reports / "6_signoff.rpt").splitlines():
        words = line.split()
        if len(words) == 4 and words[0] == "slack":
            if words[3] == "none":
                raise Unreadable(f"no timed path for {words[1]} {words[2]}")
            signoff[(words[1], words[2])] = float(words[3])
        elif len(words) == 3 and words[0] == "clock_period" and words[1] == "clk":
            signoff["clock_period"] = float(words[2])
        elif len(words) == 2 and words[0] in COUNTS:
            signoff[words[0]] = int(words[1])
        elif len(words) == 2 and words[0] == "drc_report":
            pass
        else:
            raise Unreadable(f"{reports / '6_signoff.rpt'}: {line!r}")
    if "clock_period" not in signoff:
        raise Unreadable("no clock_period line")
    if signoff["clock_period"] > CLOCK_PERIOD:
        faults.append(f"clock timed at {signoff['clock_period']:.1f} ps, slower than 307.2 MHz")
    for corner in CORNERS:
        for side in SIDES:
            if (corner, side) not in signoff:
                raise Unreadable(f"no {corner} {side} slack")
            slack = signoff[(corner, side)]
            row[f"{corner}_{side}"] = slack
            if slack < 0:
                faults.append(f"{corner} {side} {slack} ps")
    for key in COUNTS:
        if key not in signoff:
            raise Unreadable(f"no {key} line")
        row[key] = signoff[key]
    if row["unclocked_pins"] or row["unconstrained_endpoints"]:
        faults.append(f"{row['unclocked_pins']} unclocked register pins, "
                      f"{row['unconstrained_endpoints']} unconstrained endpoints")
    if row["signal_nets"] == 0:
        raise Unreadable("no signal nets counted")
    if row["unrouted_nets"] or row["wiring_faults"]:
        faults.append(f"{row['unrouted_nets']} unrouted, {row['wiring_faults']} wiring faults")

    results = base / "flow" / "results" / "asap7" / unit / "base"
    undelayed = ports_without_delays(results / "6_final.v", results / "6_1_fill.sdc")
    if undelayed:
        faults.append(f"{len(undelayed)} ports without a minimum and a maximum delay, such as {undelayed[0]}")

    row["drc"] = drc_count(reports / "5_route_drc.rpt")
    row["signoff_drc"] = drc_count(reports / "6_signoff_drc.rpt")
    if row["drc"] or row["signoff_drc"]:
        faults.append(f"DRC {row['drc']} router, {row['signoff_drc']} sign-off")

    verdict = re.search(r"Verdict: (\w+)", read_text(base / "check" / "run.log"))
    row["eq"] = verdict.group(1).lower() if verdict else f"exit {times['eq'][0]}"
    if times["eq"][0] != 0:
        faults.append(f"equivalence {row['eq']} (exit {times['eq'][0]})")

    row["faults"] = faults
    return row


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py OUT_DIR UNIT...")
    out_dir = Path(sys.argv[1])
    header = (f"{'unit':16} {'cells':>7} {'macros':>6} {'WC setup':>9} {'WC hold':>8} "
              f"{'BC setup':>9} {'BC hold':>8} {'DRC':>4} {'unrouted':>8} {'equivalence':>11} {'min':>5}")
    print(header)
    failed = False
    for unit in sys.argv[2:]:
        try:
            row = unit_row(out_dir, unit)
        except Unreadable as error:
            print(f"{unit:16} FAIL: {error}")
            failed = True
            continue
        print(f"{unit:16} {row['cells']:7d} {row['macros']:6d} {row['WC_setup']:9.1f} {row['WC_hold']:8.1f} "
              f"{row['BC_setup']:9.1f} {row['BC_hold']:8.1f} {row['drc'] + row['signoff_drc']:4d} "
              f"{row['unrouted_nets']:8d} {row['eq']:>11} {row['minutes']:5.1f}")
        if row["faults"]:
            print(f"{'':16} FAIL: {'; '.join(row['faults'])}")
            failed = True
    print("slacks in ps; DRC is the router's count plus the sign-off check's; cells and macros from synthesis")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
