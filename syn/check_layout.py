#!/usr/bin/env python3
"""Layout check: syn/check_layout.py PNR-DIR UNIT...

Reads, for every unit laid out by make pnr, the per-corner slack and routing
figures of the finished layout, the router's DRC count and the equivalence
verdict, prints one table and fails on a missing report or section, an
unparsed line, a negative setup or hold slack at any corner, an unrouted net,
a DRC violation or an equivalence that was not proved."""
import json
import os
import re
import sys

CORNERS = ("WC", "BC")


def read_lines(path, problems):
    try:
        with open(path) as handle:
            return handle.read().splitlines()
    except OSError as error:
        problems.append(f"cannot read {path}: {error.strerror}")
        return None


def check_unit(folder, unit):
    problems = []
    base = f"{folder}/{unit}/flow"
    row = {"unit": unit}

    # Slack by corner and routing, from the flow's final hook
    lines = read_lines(f"{base}/reports/asap7/{unit}/base/6_layout_checks.rpt", problems)
    slack = {}
    for line in lines or []:
        if not line.strip():
            continue
        if match := re.fullmatch(r"design (\S+)", line):
            if match.group(1) != unit:
                problems.append(f"report is of {match.group(1)}")
        elif match := re.fullmatch(r"corner (\S+) setup (-?[\d.]+) hold (-?[\d.]+)", line):
            slack[(match.group(1), "max")] = float(match.group(2))
            slack[(match.group(1), "min")] = float(match.group(3))
        elif match := re.fullmatch(r"nets (routed|unrouted) (\d+)", line):
            row[match.group(1)] = int(match.group(2))
        else:
            problems.append(f"unparsed line in 6_layout_checks.rpt: {line}")
    if lines is not None:
        for name in CORNERS:
            for kind in ("max", "min"):
                if (name, kind) not in slack:
                    problems.append(f"no {kind} slack at corner {name}")
                elif slack[(name, kind)] < 0:
                    problems.append(f"negative {kind} slack at {name}: {slack[(name, kind)]}")
        for key in ("routed", "unrouted"):
            if key not in row:
                problems.append(f"no count of {key} nets")
        if row.get("unrouted", 0):
            problems.append(f"{row['unrouted']} unrouted nets")
    row["slack"] = slack

    # Router DRC
    metrics = {}
    for stage in ("5_2_route", "6_report"):
        path = f"{base}/logs/asap7/{unit}/base/{stage}.json"
        try:
            with open(path) as handle:
                metrics.update(json.load(handle))
        except (OSError, ValueError) as error:
            problems.append(f"cannot read {path}: {error}")
    if "detailedroute__route__drc_errors" not in metrics:
        problems.append("no DRC count of the router")
    else:
        row["drc"] = metrics["detailedroute__route__drc_errors"]
        if row["drc"]:
            problems.append(f"{row['drc']} router DRC violations")
    drc_report = f"{base}/reports/asap7/{unit}/base/5_route_drc.rpt"
    if not os.path.exists(drc_report):
        problems.append("no router DRC report")
    elif os.path.getsize(drc_report):
        problems.append("the router's DRC report lists violations")
    # Cells without fill, and macros
    row["cells"] = metrics.get("finish__design__instance__count__stdcell")
    row["macros"] = metrics.get("finish__design__instance__count__macros")
    if row["cells"] is None or row["macros"] is None:
        problems.append("no cell or macro count in the final metrics")

    # Equivalence of the routed netlist
    lines = read_lines(f"{folder}/{unit}/equiv/verdict.txt", problems)
    row["equiv"] = "missing"
    for line in lines or []:
        match = re.fullmatch(r"equivalence (\S+) exit (\d+) (.*)", line)
        if not match or match.group(1) != unit:
            problems.append(f"unparsed line in verdict.txt: {line}")
            continue
        row["equiv"] = "proved" if match.group(2) == "0" else f"exit {match.group(2)}"
        if match.group(2) != "0":
            problems.append(f"equivalence not proved (exit {match.group(2)})")
    return row, problems


def main():
    if len(sys.argv) < 3:
        print("usage: check_layout.py PNR-DIR UNIT...")
        return 1
    folder, units = sys.argv[1], sys.argv[2:]
    failed = False
    header = ("Unit", "Cells", "Macros", "WC setup", "WC hold", "BC setup", "BC hold", "Unrouted", "DRC",
              "Equivalence")
    print(" | ".join(header))
    for unit in units:
        row, problems = check_unit(folder, unit)
        slack = row["slack"]
        cells = [unit, str(row.get("cells")), str(row.get("macros"))]
        for name in CORNERS:
            for kind in ("max", "min"):
                value = slack.get((name, kind))
                cells.append("missing" if value is None else f"{value:+.1f}")
        cells += [str(row.get("unrouted", "missing")), str(row.get("drc", "missing")), row["equiv"]]
        print(" | ".join(cells))
        for problem in problems:
            print(f"  {unit}: {problem}")
        failed = failed or bool(problems)
    print("layout check: " + ("FAILED" if failed else "every unit passes"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
