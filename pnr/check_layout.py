#!/usr/bin/env python3
"""Check one finished layout from the flow's metrics and reports, and print its figures."""

import json
import pathlib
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


def fail(run, message):
    print(f"layout {run}: FAIL {message}")
    sys.exit(1)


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

    # The router's own violation report must exist and be empty
    drc = reports[0] / "5_route_drc.rpt"
    if not drc.is_file():
        problems.append("no router violation report")
    elif drc.read_text().strip():
        problems.append("router violation report is not empty")

    print(f"layout {run}: cells {values['finish__design__instance__count__stdcell']} "
          f"macros {values['finish__design__instance__count__macros']} "
          f"setup slack {values['finish__timing__setup__ws']:.1f} ps "
          f"hold slack {values['finish__timing__hold__ws']:.1f} ps "
          f"router violations {values['detailedroute__route__drc_errors']} "
          f"nets {routed}/{values['finish__design__nets']}")
    if problems:
        fail(run, "; ".join(problems))
    print(f"layout {run}: PASS")


if __name__ == "__main__":
    main()
