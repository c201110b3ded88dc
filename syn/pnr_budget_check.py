#!/usr/bin/env python3
# usage: syn/pnr_budget_check.py [-v]
# Evaluates syn/mqr_rx.sdc in OpenSTA on the ports of every unit of
# rtl/mqr_rx.v and of the block itself, and fails unless:
#   every data port has a minimum and a maximum delay;
#   on every net between units, the driver's maximum output delay and the
#   receiver's maximum input delay add up to at least one period, so a path
#   through both units fits one period (what is over is the top's share);
#   on every such net, the receiver's minimum input delay is no later than
#   the earliest change that the driver's minimum output delay lets through;
#   a unit port on a port of the block keeps at least the block's budget;
#   every unit of rtl/mqr_rx.v has its line in syn/pnr_units.txt.
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SDC = ROOT / "syn" / "mqr_rx.sdc"
UNITS = ROOT / "syn" / "pnr_units.txt"
STUB_LIBERTY = """library (ports_only) {
  delay_model : table_lookup;
  time_unit : "1ps";
  capacitive_load_unit (1, ff);
}
"""


def module_ports(text, module):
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
        connections.append((module, re.findall(r"\.(\w+)\s*\(\s*(\w*)", body)))
    assignments = [(net, re.findall(r"\b([a-z]\w*)\b", expression))
                   for net, expression in re.findall(r"^\s*assign (\w+) = ([^;]*);", text, re.M)]
    return connections, assignments


def port_delays(module, ports, folder):
    stub = folder / f"{module}.v"
    names = sorted(ports)
    lines = [f"module {module} ({', '.join(names)});"]
    lines += [f"  {ports[name]} {name};" for name in names]
    lines.append("endmodule")
    stub.write_text("\n".join(lines) + "\n")
    written = folder / f"{module}.sdc"
    script = folder / f"{module}.tcl"
    script.write_text(
        f"read_liberty {folder / 'ports_only.lib'}\n"
        f"read_verilog {stub}\n"
        f"link_design {module}\n"
        f"read_sdc {SDC}\n"
        f"write_sdc -no_timestamp {written}\n")
    run = subprocess.run(["sta", "-no_init", "-exit", str(script)], capture_output=True, text=True)
    if run.returncode != 0 or not written.is_file() or re.search(r"^Error", run.stdout + run.stderr, re.M):
        sys.exit(f"pnr_budget_check: OpenSTA failed on {module}:\n{run.stdout}{run.stderr}")
    text = written.read_text()
    period = re.search(r"^create_clock -name clk -period ([0-9.]+)", text, re.M)
    if not period:
        sys.exit(f"pnr_budget_check: no clock in the constraints of {module}")
    delays = {}
    for kind, value, side, port in re.findall(
            r"^set_(input|output)_delay (-?[0-9.]+) -clock \[get_clocks \{clk\}\] -(min|max) -add_delay "
            r"\[get_ports \{(\w+)\}\]", text, re.M):
        delays[(port, side)] = float(value)
    return float(period.group(1)), delays


def main():
    verbose = "-v" in sys.argv[1:]
    top_text = (ROOT / "rtl" / "mqr_rx.v").read_text()
    connections, assignments = top_connections(top_text)
    block_ports = module_ports(top_text, "mqr_rx")

    faults = []
    listed = {line.split()[0] for line in UNITS.read_text().splitlines()
              if line.strip() and not line.startswith("#")}
    for module in sorted({module for module, _ in connections} - listed):
        faults.append(f"{module}: not laid out, because syn/pnr_units.txt has no line for it")

    budgets = {}
    with tempfile.TemporaryDirectory() as temporary:
        folder = Path(temporary)
        (folder / "ports_only.lib").write_text(STUB_LIBERTY)
        period, block_delays = port_delays("mqr_rx", block_ports, folder)
        for module, _ in connections:
            if module not in budgets:
                ports = module_ports((ROOT / "rtl" / f"{module}.v").read_text(), module)
                module_period, delays = port_delays(module, ports, folder)
                if module_period != period:
                    faults.append(f"{module}: period {module_period} against the block's {period}")
                budgets[module] = (ports, delays)

    # every data port of every unit and of the block has both delays
    for module, (ports, delays) in list(budgets.items()) + [("mqr_rx", (block_ports, block_delays))]:
        for port in ports:
            if port != "clk" and {side for (name, side) in delays if name == port} != {"min", "max"}:
                faults.append(f"{module}.{port}: no minimum and maximum delay")

    # ends of every net; logic in the top joins the nets it reads to the one
    # it drives
    nets = {}
    for module, pairs in connections:
        ports = budgets[module][0]
        for port, net in pairs:
            if port not in ports:
                sys.exit(f"pnr_budget_check: {module} has no port {port}")
            if net:
                nets.setdefault(net, []).append((module, port, ports[port]))
    for net, sources in assignments:
        for source in sources:
            nets.setdefault(net, []).extend(nets.pop(source, []))

    least_share = None
    for net in sorted(nets):
        if net == "clk":
            continue
        ends = nets[net]
        if net in block_ports:
            for module, port, direction in ends:
                delays = budgets[module][1]
                for side in ("max",):
                    if delays.get((port, side), -1) < block_delays.get((net, side), 0):
                        faults.append(f"{net}: {module}.{port} budgets less outside time than the block")
            continue
        drivers = [end for end in ends if end[2] == "output"]
        receivers = [end for end in ends if end[2] == "input"]
        for driver_module, driver_port, _ in drivers:
            driver = budgets[driver_module][1]
            for receiver_module, receiver_port, _ in receivers:
                receiver = budgets[receiver_module][1]
                share = driver[(driver_port, "max")] + receiver[(receiver_port, "max")] - period
                if share < 0:
                    faults.append(f"{net}: {driver_module}.{driver_port} and {receiver_module}.{receiver_port} "
                                  f"take {period - share:.1f} ps of a {period:.1f} ps period")
                if receiver[(receiver_port, "min")] + driver[(driver_port, "min")] > 0:
                    faults.append(f"{net}: {receiver_module}.{receiver_port} takes a later earliest arrival "
                                  f"than {driver_module}.{driver_port} holds to")
                least_share = share if least_share is None else min(least_share, share)
                if verbose:
                    print(f"{net:20} {driver_module}.{driver_port} due "
                          f"{period - driver[(driver_port, 'max')]:.1f} -> {receiver_module}.{receiver_port} "
                          f"arrives {receiver[(receiver_port, 'max')]:.1f}")

    for fault in faults:
        print(f"FAIL {fault}")
    if least_share is None:
        faults.append("no net between units")
        print("FAIL no net between units")
    else:
        print(f"{len(nets)} nets, least share of the top {least_share:.1f} ps of {period:.1f} ps, "
              f"{len(faults)} faults")
    sys.exit(1 if faults else 0)


if __name__ == "__main__":
    main()
