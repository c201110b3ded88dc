#!/usr/bin/env python3
# usage: syn/pnr_budget_check.py [-v]
# checks that the port budgets of syn/mqr_rx.sdc fit one period on every net
# of rtl/mqr_rx.v: both ends of a net between two units must fall in the same
# group, and a port of the block must keep its name in the unit that owns it
import re
import sys
from fnmatch import fnmatchcase
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


def read_budgets(sdc_text):
    values = {name: float(value) for name, value in
              re.findall(r"^set (\w+) ([0-9.]+)\s*$", sdc_text, re.M)}
    groups = []
    for name, patterns in re.findall(r"^set (\w+)_ports \{([^}]*)\}", sdc_text, re.M):
        if name == "external":
            continue
        groups.append((name, patterns.split(), values[f"{name}_due"]))
    external = re.search(r"^set external_ports \[get_ports -quiet \{([^}]*)\}\]", sdc_text, re.M)
    if not groups or not external:
        sys.exit("pnr_budget_check: port groups not found in the SDC")
    return values, groups, external.group(1).split()


def port_group(port, groups, external, default_due):
    if any(fnmatchcase(port, pattern) for pattern in external):
        return "external", None
    group, due = "default", default_due
    for name, patterns, group_due in groups:
        if any(fnmatchcase(port, pattern) for pattern in patterns):
            group, due = name, group_due
    return group, due


def module_ports(module):
    text = (ROOT / "rtl" / f"{module}.v").read_text()
    header = text[:text.index(");")]
    ports = {}
    for direction, name in re.findall(
            r"^\s*(input|output)\s+(?:wire|reg)?\s*(?:signed\s*)?(?:\[[^\]]*\])?\s*(\w+)", header, re.M):
        ports[name] = direction
    if not ports:
        sys.exit(f"pnr_budget_check: no ports read from {module}")
    return ports


def top_connections(text):
    connections = []
    for module, body in re.findall(r"^\s*(mqr_\w+)\s*#\s*\(.*?\)\s*\w+\s*\((.*?)\);", text, re.M | re.S):
        ports = module_ports(module)
        for port, expression in re.findall(r"\.(\w+)\s*\(([^\n]*)\)\s*,?\s*$", body, re.M):
            net = re.match(r"\s*(\w+)", expression)
            if port not in ports:
                sys.exit(f"pnr_budget_check: {module} has no port {port}")
            if net:
                connections.append((module, port, ports[port], net.group(1)))
    return connections


def top_assignments(text):
    return [(net, re.findall(r"\b([a-z]\w*)\b", expression))
            for net, expression in re.findall(r"^\s*assign (\w+) = ([^;]*);", text, re.M)]


def main():
    verbose = "-v" in sys.argv[1:]
    values, groups, external = read_budgets((ROOT / "syn" / "mqr_rx.sdc").read_text())
    top_text = (ROOT / "rtl" / "mqr_rx.v").read_text()
    block_ports = set(re.findall(r"^\s*(?:input|output)\s+wire\s*(?:\[[^\]]*\])?\s*(\w+)",
                                 top_text[:top_text.index(");")], re.M))

    nets = {}
    for module, port, direction, net in top_connections(top_text):
        nets.setdefault(net, []).append((module, port, direction))

    # logic in the top joins the nets it reads to the net it drives, and takes
    # its time from the top share
    for net, sources in top_assignments(top_text):
        for source in sources:
            nets.setdefault(net, []).extend(nets.pop(source, []))

    faults = []
    for net in sorted(nets):
        ends = nets[net]
        if net == "clk":
            continue
        if net in block_ports:
            for module, port, _ in ends:
                if port_group(port, groups, external, values["default_due"])[0] != "external":
                    faults.append(f"{net}: {module}.{port} is a block port outside the external group")
            continue
        drivers = [end for end in ends if end[2] == "output"]
        receivers = [end for end in ends if end[2] == "input"]
        if not drivers or not receivers:
            continue
        found = {}
        for module, port, direction in drivers + receivers:
            found[f"{module}.{port}"] = port_group(port, groups, external, values["default_due"])
        kinds = {group for group, _ in found.values()}
        if "external" in kinds or len(kinds) != 1:
            faults.append(f"{net}: ends in different groups: {found}")
        elif verbose:
            group, due = next(iter(found.values()))
            print(f"{net:24} {group:8} due {due:.2f} arrives {due + values['top_share']:.2f}")

    for fault in faults:
        print(f"FAIL {fault}")
    print(f"{len(nets)} nets, {len(faults)} faults")
    sys.exit(1 if faults else 0)


if __name__ == "__main__":
    main()
