#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECK_KEYS = (
    ["setup_slack " + corner for corner in CORNERS]
    + ["hold_slack " + corner for corner in CORNERS]
    + ["signal_nets", "unrouted_nets", "cells", "cell_area", "macros", "macro_area", "die_area"]
)


class CheckError(Exception):
    pass


def number(text, path, line):
    try:
        return float(text)
    except ValueError:
        raise CheckError(f"unparsed line in {path}: {line}") from None


def read_checks(path):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    values = {}
    unrouted = []
    ended = False
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words == ["end"]:
            ended = True
        elif words[0] == "unrouted_net" and len(words) == 2:
            unrouted.append(words[1])
        elif words[0] in ("setup_slack", "hold_slack", "setup_tns", "hold_tns") and len(words) == 3:
            values[words[0] + " " + words[1]] = number(words[2], path, line)
        elif len(words) == 2:
            values[words[0]] = number(words[1], path, line)
        else:
            raise CheckError(f"unparsed line in {path}: {line}")
    if not ended:
        raise CheckError(f"{path} is cut off")
    for key in CHECK_KEYS:
        if key not in values:
            raise CheckError(f"{path} has no {key}")
    return values, unrouted


def route_drc(logs, reports):
    metrics_path = logs / "5_2_route.json"
    report_path = reports / "5_route_drc.rpt"
    if not metrics_path.is_file():
        raise CheckError(f"missing report {metrics_path}")
    if not report_path.is_file():
        raise CheckError(f"missing report {report_path}")
    metrics = json.loads(metrics_path.read_text())
    if "detailedroute__route__drc_errors" not in metrics:
        raise CheckError(f"{metrics_path} has no DRC count")
    listed = len(re.findall(r"^\s*violation type", report_path.read_text(), re.MULTILINE))
    return max(int(metrics["detailedroute__route__drc_errors"]), listed)


def netlist_ports(path, top):
    if not path.is_file():
        raise CheckError(f"missing netlist {path}")
    text = path.read_text()
    match = re.search(r"^module\s+" + re.escape(top) + r"\s*\((.*?)\);(.*?)^endmodule", text, re.S | re.M)
    if not match:
        raise CheckError(f"{path} has no module {top}")
    ports = {"input": [], "output": []}
    for direction, width, names in re.findall(
        r"^\s*(input|output)\s+(\[\d+:\d+\])?\s*([^;]+);", match.group(2), re.M
    ):
        for name in (word.strip() for word in names.split(",")):
            if width:
                high, low = (int(value) for value in width[1:-1].split(":"))
                for bit in range(min(high, low), max(high, low) + 1):
                    ports[direction].append(f"{name}[{bit}]")
            else:
                ports[direction].append(name)
    return ports


def source_period(path):
    if not path.is_file():
        raise CheckError(f"missing constraints {path}")
    match = re.search(r"^set clock_period (\d+(\.\d+)?)$", path.read_text(), re.M)
    if not match:
        raise CheckError(f"{path} sets no clock_period")
    return float(match.group(1))


def port_delays(path):
    if not path.is_file():
        raise CheckError(f"missing constraints {path}")
    delays = {"set_input_delay": {}, "set_output_delay": {}}
    clock_ports = set()
    periods = []
    for line in path.read_text().splitlines():
        words = line.split()
        if not words or words[0] not in delays and words[0] != "create_clock":
            continue
        ports = re.findall(r"get_ports \{([^}]*)\}", line)
        names = [name for group in ports for name in group.split()]
        if words[0] == "create_clock":
            clock_ports.update(names)
            period = re.search(r"-period (\S+)", line)
            if not period:
                raise CheckError(f"unparsed line in {path}: {line}")
            periods.append(float(period.group(1)))
            continue
        if not names:
            raise CheckError(f"unparsed line in {path}: {line}")
        sides = [side for side in ("min", "max") if "-" + side in words] or ["min", "max"]
        value = number(words[1], path, line)
        for name in names:
            for side in sides:
                delays[words[0]].setdefault(name, {})[side] = value
    if len(periods) != 1:
        raise CheckError(f"{path} has {len(periods)} clocks, one expected")
    return delays, clock_ports, periods[0]


def check_port_delays(ports, delays, clock_ports):
    problems = []
    for direction, command in (("input", "set_input_delay"), ("output", "set_output_delay")):
        for name in ports[direction]:
            if name in clock_ports:
                continue
            given = delays[command].get(name, {})
            for side in ("min", "max"):
                if side not in given:
                    problems.append(f"{name} has no {command} -{side}")
            if "min" in given and "max" in given and given["min"] >= given["max"]:
                problems.append(f"{name} has {command} -min not below -max")
    return problems


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: check_layout.py FLOW_FOLDER UNIT")
    flow = Path(sys.argv[1])
    unit = sys.argv[2]
    logs = flow / "logs/asap7" / unit / "base"
    reports = flow / "reports/asap7" / unit / "base"
    results = flow / "results/asap7" / unit / "base"
    failures = []
    try:
        values, unrouted = read_checks(reports / "6_layout_checks.rpt")
        drc = route_drc(logs, reports)
        ports = netlist_ports(results / "6_final.v", unit)
        delays, clock_ports, period = port_delays(results / "6_final.sdc")
        target_period = source_period(Path(__file__).parent / "hl_pnr.sdc")
    except CheckError as error:
        print(f"FAIL  {unit}: {error}")
        return 1

    print(f"unit {unit}")
    print(f"cells {int(values['cells'])} ({values['cell_area']:.1f} um2)")
    print(f"macros {int(values['macros'])} ({values['macro_area']:.1f} um2)")
    print(f"die area {values['die_area']:.1f} um2")
    print(f"clock period {period:.1f} ps")
    if period != target_period:
        failures.append(f"clock period {period} ps, not the {target_period} ps of the constraints")
    for corner in CORNERS:
        setup = values["setup_slack " + corner]
        hold = values["hold_slack " + corner]
        print(f"{corner} setup slack {setup:.3f} ps, hold slack {hold:.3f} ps")
        if setup < 0:
            failures.append(f"negative setup slack at {corner}")
        if hold < 0:
            failures.append(f"negative hold slack at {corner}")
    print(f"router DRC violations {drc}")
    print(f"unrouted nets {int(values['unrouted_nets'])} of {int(values['signal_nets'])}")
    if drc:
        failures.append(f"{drc} router DRC violations")
    if values["unrouted_nets"] or unrouted:
        failures.append("unrouted nets: " + " ".join(unrouted))
    if values["signal_nets"] <= 0:
        failures.append("no signal nets")
    problems = check_port_delays(ports, delays, clock_ports)
    port_count = len(ports["input"]) + len(ports["output"]) - len(clock_ports)
    print(f"ports with minimum and maximum delays {port_count - len({p.split()[0] for p in problems})} of {port_count}")
    failures.extend(problems[:20])
    if port_count <= 0:
        failures.append("no ports found")

    for failure in failures:
        print(f"FAIL  {unit}: {failure}")
    if failures:
        return 1
    print(f"PASS  {unit}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
