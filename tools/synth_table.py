#!/usr/bin/env python3
"""Per-unit slack table of a synthesis run, from the reports of gatesyn and
tools/synth_units.tcl:  tools/synth_table.py DIR OUT.rst UNIT...

Fails on a missing report or section, a line it cannot parse, a unit of the
list that has no figure, or a negative slack (before repair or by the layout
estimate)."""
import re
import sys


def fail(message):
    print(f"synth table: {message}")
    sys.exit(1)


def read(path):
    try:
        with open(path) as handle:
            return handle.read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error.strerror}")


def main():
    if len(sys.argv) < 4:
        fail("usage: synth_table.py DIR OUT.rst UNIT...")
    folder, out_path, expected = sys.argv[1], sys.argv[2], sys.argv[3:]

    # Design figures
    known = {
        "cells": r"cells (\d+)",
        "registers": r"registers (\d+)",
        "area": r"area ([\d.]+)",
        "worst": r"worst slack (-?[\d.]+)",
        "tns": r"total negative slack (-?[\d.]+)",
        "cpu": r"cpu ([\d.]+) s",
        "memory": r"peak memory (\d+) MB",
    }
    ignored = [r"# generated-by: .*", r"slacks are by ideal clocks .*"]
    figures = {}
    for line in read(f"{folder}/results.txt"):
        if not line.strip() or any(re.fullmatch(p, line) for p in ignored):
            continue
        for key, pattern in known.items():
            match = re.fullmatch(pattern, line)
            if match:
                figures[key] = match.group(1)
                break
        else:
            fail(f"results.txt: unparsed line: {line}")
    for key in ("cells", "registers", "worst"):
        if key not in figures:
            fail(f"results.txt: no {key} line")

    # Layout estimate, from the run's closing note. Every such note must parse, so that a
    # changed wording cannot hide a miss behind an earlier note.
    estimate = None
    for line in read(f"{folder}/synth.log"):
        if "[FLOW-040]" not in line:
            continue
        match = re.search(r"\[FLOW-040\] .*the clock of \d+ ps is (met|missed) (?:with|by) "
                          r"(-?\d+) ps", line)
        if not match:
            fail(f"synth.log: unparsed layout estimate: {line}")
        estimate = int(match.group(2)) * (1 if match.group(1) == "met" else -1)
    if estimate is None:
        fail("synth.log: no layout estimate (FLOW-040)")

    # Units
    lines = read(f"{folder}/units.txt")
    if not lines or lines[0].split() != ["unit", "worst_slack", "endpoint"]:
        fail("units.txt: missing header")
    units = {}
    for line in lines[1:]:
        match = re.fullmatch(r"(\S+)\s+(-?[\d.]+)\s+(\S+)", line)
        if not match:
            fail(f"units.txt: unparsed line: {line}")
        units[match.group(1)] = (float(match.group(2)), match.group(3))
    missing = [unit for unit in expected if unit not in units]
    if missing:
        fail(f"units.txt: no figure for {' '.join(missing)}")

    # The units must hold the worst endpoint of the design
    worst = float(figures["worst"])
    worst_unit = min(slack for slack, _ in units.values())
    if abs(worst_unit - worst) > 0.5:
        fail(f"units.txt: worst unit slack {worst_unit:+.1f} ps, but results.txt gives {worst:+.1f} ps")

    # Table
    rows = [(unit, f"{units[unit][0]:+.0f}", f"``{units[unit][1]}``") for unit in sorted(units)]
    widths = [max(len(h), *(len(r[i]) for r in rows)) for i, h in
              enumerate(("Unit", "Slack (ps)", "End point"))]
    rule = " ".join("=" * w for w in widths)
    table = [
        f"Cells {int(figures['cells']):,}, registers {int(figures['registers']):,}, "
        f"slack by the layout estimate {estimate:+d} ps, worst slack before repair "
        f"{float(figures['worst']):+.0f} ps.",
        "",
        rule,
        " ".join(h.ljust(w) for h, w in zip(("Unit", "Slack (ps)", "End point"), widths)).rstrip(),
        rule,
    ]
    table += [" ".join(c.ljust(w) for c, w in zip(row, widths)).rstrip() for row in rows]
    table.append(rule)
    with open(out_path, "w") as handle:
        handle.write("\n".join(table) + "\n")
    print("\n".join(table))

    negative = [unit for unit in units if units[unit][0] < 0]
    if negative or estimate < 0:
        fail("negative slack: " + " ".join(negative + (["layout estimate"] if estimate < 0 else [])))
    print("synth table: every unit meets the clock before repair")


if __name__ == "__main__":
    main()
