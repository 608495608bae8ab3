#!/usr/bin/env python3
"""Per-unit slack table of a synthesis run, from the reports of gatesyn and
tools/synth_units.tcl:  tools/synth_table.py DIR OUT.rst [--signals LIST] UNIT...

With --signals, also the table of the signals between units (DIR/signals.rst),
one row for each row of LIST. Run it from the folder that the paths of
DIR/inputs.txt count from."""
import hashlib
import re
import sys

# Timing exceptions, each of which needs a comment above it that gives its reason
EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay", "set_clock_groups",
              "set_disable_timing")

# Times of estimate.txt have three decimals and FLOW-040 gives whole picoseconds
PERIOD_TOLERANCE = 1e-3


def fail(message):
    print(f"synth table: {message}")
    sys.exit(1)


def read(path):
    try:
        with open(path) as handle:
            return handle.read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error.strerror}")


def digest(path):
    sha = hashlib.sha256()
    try:
        with open(path, "rb") as handle:
            for block in iter(lambda: handle.read(1 << 20), b""):
                sha.update(block)
    except OSError as error:
        fail(f"cannot read {path}, which inputs.txt lists: {error.strerror}")
    return sha.hexdigest()


def stated_period(folder):
    """Period of clk in the constraints of the run. Every file that inputs.txt lists must still have
    its sum, since otherwise the figures are of another text."""
    listed = []
    for line in read(f"{folder}/inputs.txt"):
        if line.startswith(("tool: ", "options: ")):
            continue
        match = re.fullmatch(r"([0-9a-f]{64}) [ *](.+)", line)
        if not match:
            fail(f"inputs.txt: unparsed line: {line}")
        listed.append((match.group(1), match.group(2)))
    changed = [path for checksum, path in listed if digest(path) != checksum]
    if changed:
        fail("changed since the run: " + " ".join(changed))

    constraints = [path for _, path in listed if path.endswith(".sdc")]
    if not constraints:
        fail("inputs.txt lists no constraints")
    periods = []
    for path in constraints:
        variables = {}
        lines = re.sub(r"\\\n\s*", " ", "\n".join(read(path))).splitlines()
        for number, line in enumerate(lines):
            line = line.strip()
            if match := re.fullmatch(r"set (\w+) (-?[\d.]+)", line):
                variables[match.group(1)] = float(match.group(2))
            elif line.startswith("create_clock"):
                match = re.fullmatch(r"create_clock -name (\S+) -period (\$\w+|[\d.]+) .*", line)
                if not match:
                    fail(f"{path}: unparsed clock: {line}")
                value = match.group(2)
                if value.startswith("$") and value[1:] not in variables:
                    fail(f"{path}: {value} is not set to a number before the clock")
                if match.group(1) == "clk":
                    periods.append(variables[value[1:]] if value.startswith("$") else float(value))
            elif line.startswith(EXCEPTIONS):
                before = lines[number - 1].strip() if number else ""
                if not before.startswith("#") and not before.startswith(EXCEPTIONS):
                    fail(f"{path}: timing exception without a reason above it: {line}")
    if len(periods) != 1:
        fail(f"the constraints create clk {len(periods)} times, not once")
    return periods[0]


def check_period(folder, period):
    """The run must have timed at the stated period and not have built for a longer one"""
    found = []
    for line in read(f"{folder}/estimate.txt"):
        if match := re.match(r"Module (\S+): period ([\d.]+)", line):
            found.append((match.group(1), float(match.group(2))))
    if not found:
        fail("estimate.txt: no period")
    for module, value in found:
        if abs(value - period) > PERIOD_TOLERANCE:
            fail(f"estimate.txt: {module} timed at {value:g} ps, not at the {period:g} ps of the constraints")
    for line in read(f"{folder}/synth.log"):
        if "[FLOW-042]" in line:
            fail(f"synth.log: the clock was out of reach and synthesis aimed at a longer one: {line}")


def main():
    if len(sys.argv) < 4:
        fail("usage: synth_table.py DIR OUT.rst [--signals LIST] UNIT...")
    folder, out_path, expected = sys.argv[1], sys.argv[2], sys.argv[3:]
    signal_list = None
    if expected[:1] == ["--signals"]:
        if len(expected) < 3:
            fail("usage: synth_table.py DIR OUT.rst [--signals LIST] UNIT...")
        signal_list, expected = expected[1], expected[2:]

    # Clock of the constraints
    period = stated_period(folder)
    check_period(folder, period)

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
        match = re.search(r"\[FLOW-040\] .*the clock of (\d+) ps is (met|missed) (?:with|by) "
                          r"(-?\d+) ps", line)
        if not match:
            fail(f"synth.log: unparsed layout estimate: {line}")
        if abs(int(match.group(1)) - period) > 0.5 + PERIOD_TOLERANCE:
            fail(f"synth.log: layout estimate at a clock of {match.group(1)} ps, not at the {period:g} ps "
                 "of the constraints")
        estimate = int(match.group(3)) * (1 if match.group(2) == "met" else -1)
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

    problems = []
    if signal_list is not None:
        problems = signal_table(folder, signal_list)

    negative = [unit for unit in units if units[unit][0] < 0]
    if negative or estimate < 0:
        problems.append("negative slack: " +
                        " ".join(negative + (["layout estimate"] if estimate < 0 else [])))
    if problems:
        fail("; ".join(problems))
    print("synth table: every unit and every listed signal meets the clock before repair")


SCOPES = {
    "border": "lane border, estimate",
    "shared": "shared units, flat",
    "lane": "inside the lane, flat",
}


def signal_table(folder, signal_list):
    """Writes DIR/signals.rst and returns the problems found in it."""
    listed = []
    for line in read(signal_list):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = line.split()
        if len(fields) != 3 or fields[1] not in SCOPES:
            fail(f"{signal_list}: unparsed line: {line}")
        listed.append((fields[0], fields[1]))

    lines = read(f"{folder}/signals.txt")
    if not lines or lines[0].split() != ["signal", "scope", "registers", "worst_slack", "start"]:
        fail("signals.txt: missing header")
    found = {}
    for line in lines[1:]:
        match = re.fullmatch(r"(\S+)\s+(\S+)\s+(\d+)\s+(none|untimed|-?[\d.]+)\s+(\S+)", line)
        if not match:
            fail(f"signals.txt: unparsed line: {line}")
        found[match.group(1)] = match.groups()[1:]

    problems = []
    rows = []
    for name, scope in listed:
        if name not in found:
            problems.append(f"no figure for signal {name}")
            rows.append((name, SCOPES[scope], "-", "missing", "-"))
            continue
        _, registers, slack, start = found[name]
        if slack in ("none", "untimed"):
            problems.append(f"signal {name}: {'no source register' if slack == 'none' else 'untimed'}")
            rows.append((name, SCOPES[scope], registers, slack, "-"))
            continue
        if float(slack) < 0:
            problems.append(f"signal {name}: {float(slack):+.0f} ps")
        rows.append((name, SCOPES[scope], f"{int(registers):,}", f"{float(slack):+.0f}", f"``{start}``"))

    heads = ("Signal", "Timed", "Registers", "Slack (ps)", "Start point")
    widths = [max(len(h), *(len(r[i]) for r in rows)) for i, h in enumerate(heads)]
    rule = " ".join("=" * w for w in widths)
    table = [rule, " ".join(h.ljust(w) for h, w in zip(heads, widths)).rstrip(), rule]
    table += [" ".join(c.ljust(w) for c, w in zip(row, widths)).rstrip() for row in rows]
    table.append(rule)
    with open(f"{folder}/signals.rst", "w") as handle:
        handle.write("\n".join(table) + "\n")
    print("\n".join(table))
    return problems


if __name__ == "__main__":
    main()
