#!/usr/bin/env python3
"""Check one finished layout from the flow's metrics and reports, and print its figures."""

import json
import pathlib
import re
import sys

# Metrics that must be present, with the rule each must meet
RULES = [
    ("6_report.json", "finish__timing__setup__ws", "slack"),
    ("6_report.json", "finish__timing__hold__ws", "slack"),
    ("6_report.json", "finish__timing__setup__tns", "zero"),
    ("6_report.json", "finish__timing__hold__tns", "zero"),
    ("6_report.json", "finish__timing__drv__setup_violation_count", "zero"),
    ("6_report.json", "finish__timing__drv__hold_violation_count", "zero"),
    ("6_report.json", "finish__flow__errors__count", "zero"),
    ("6_report.json", "finish__design__instance__count__stdcell", "count"),
    ("6_report.json", "finish__design__instance__count__macros", "count"),
    ("6_report.json", "finish__design__nets", "count"),
    ("5_2_route.json", "detailedroute__route__drc_errors", "zero"),
    ("5_2_route.json", "detailedroute__antenna__violating__nets", "zero"),
    ("5_2_route.json", "detailedroute__route__net", "count"),
    ("5_2_route.json", "detailedroute__route__net__special", "count"),
]

# The slow and fast corners, each checked on its own
CORNERS = ("WC", "BC")
for corner in CORNERS:
    for check in ("setup", "hold"):
        RULES.append(("6_report.json", f"finish__timing__{check}__ws__corner:{corner}", "slack"))
        RULES.append(("6_report.json", f"finish__timing__{check}__tns__corner:{corner}", "zero"))


def fail(run, message):
    print(f"layout {run}: FAIL {message}")
    sys.exit(1)


def unconstrained_ports(work):
    """List the data ports of the final netlist that lack a minimum or maximum delay."""
    netlists = list(work.glob("results/asap7/*/base/6_final.v"))
    constraints = list(work.glob("results/asap7/*/base/6_final.sdc"))
    if len(netlists) != 1 or len(constraints) != 1:
        return None

    # Expand the port declarations of the netlist to single bits
    ports = []
    declaration = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+);")
    for line in netlists[0].read_text().splitlines():
        if line.startswith("endmodule"):
            break
        match = declaration.match(line)
        if not match:
            continue
        direction, msb, lsb, name = match.groups()
        if msb is None:
            ports.append((direction, name))
        else:
            low, high = sorted((int(msb), int(lsb)))
            ports.extend((direction, f"{name}[{bit}]") for bit in range(low, high + 1))

    # Collect the clock ports and the delays of the constraints in force
    clocks = set()
    delays = set()
    targets = re.compile(r"\[get_ports \{([^}]*)\}\]")
    for line in constraints[0].read_text().splitlines():
        found = targets.search(line)
        if not found:
            continue
        names = found.group(1).split()
        words = line.split()
        if words[0] == "create_clock":
            clocks.update(names)
        elif words[0] in ("set_input_delay", "set_output_delay"):
            kind = "input" if words[0] == "set_input_delay" else "output"
            for bound in ("-min", "-max"):
                if bound in words:
                    delays.update((kind, bound, name) for name in names)
    if not clocks:
        return [f"no clock in {constraints[0].name}"]

    missing = []
    for direction, name in ports:
        if name in clocks:
            continue
        if any((direction, bound, name) not in delays for bound in ("-min", "-max")):
            missing.append(name)
    return missing


def main():
    if len(sys.argv) != 3:
        print("usage: check_layout.py RUN FLOW_WORK_DIR")
        sys.exit(2)
    run = sys.argv[1]
    work = pathlib.Path(sys.argv[2])
    logs = list(work.glob("logs/asap7/*/base"))
    reports = list(work.glob("reports/asap7/*/base"))
    if len(logs) != 1 or len(reports) != 1:
        fail(run, f"no single log and report folder under {work}")

    # Read every metric the rules name
    values = {}
    documents = {}
    for name, key, rule in RULES:
        if name not in documents:
            path = logs[0] / name
            if not path.is_file():
                fail(run, f"missing {path.name}")
            try:
                documents[name] = json.loads(path.read_text())
            except json.JSONDecodeError as error:
                fail(run, f"{path.name} does not parse: {error}")
        value = documents[name].get(key)
        if isinstance(value, bool) or not isinstance(value, (int, float)):
            fail(run, f"{key} missing or not a number in {name}")
        values[key] = value

    # Apply the rules
    problems = []
    for _, key, rule in RULES:
        value = values[key]
        if rule == "slack" and value < 0:
            problems.append(f"{key} = {value}")
        if rule == "zero" and value != 0:
            problems.append(f"{key} = {value}")

    # Every net routed: signal and special nets together make up the design's nets
    routed = values["detailedroute__route__net"] + values["detailedroute__route__net__special"]
    if routed != values["finish__design__nets"]:
        problems.append(f"{routed} nets routed of {values['finish__design__nets']}")

    # Every data port carries a minimum and a maximum delay
    missing = unconstrained_ports(work)
    if missing is None:
        problems.append("no final netlist or constraints")
    elif missing:
        problems.append(f"{len(missing)} ports without minimum and maximum delay, "
                        f"first {missing[0]}")

    # The router's own violation report must exist and be empty
    drc = reports[0] / "5_route_drc.rpt"
    if not drc.is_file():
        problems.append("no router violation report")
    elif drc.read_text().strip():
        problems.append("router violation report is not empty")

    slacks = " ".join(
        f"{check} slack "
        + " ".join(f"{corner} {values[f'finish__timing__{check}__ws__corner:{corner}']:.1f}"
                   for corner in CORNERS)
        + " ps"
        for check in ("setup", "hold"))
    print(f"layout {run}: cells {values['finish__design__instance__count__stdcell']} "
          f"macros {values['finish__design__instance__count__macros']} "
          f"{slacks} "
          f"router violations {values['detailedroute__route__drc_errors']} "
          f"nets {routed}/{values['finish__design__nets']}")
    if problems:
        fail(run, "; ".join(problems))
    print(f"layout {run}: PASS")


if __name__ == "__main__":
    main()
