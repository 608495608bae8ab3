#!/usr/bin/env python3
"""Layout check of make pnr, one table row a unit:
  syn/check_layout.py [--since STAMP] PNR-DIR [UNIT...]
  syn/check_layout.py --list"""
import argparse
import ast
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
EQUIVALENCE_PARTS = ("synthesis", "layout")

# Largest step of a phase code in one beat, 4 codes of 1/64 UI at 53.125 GBd,
# in ps. The setup uncertainty must exceed it, since clk's jitter comes on top.
CODE_STEP = 4 / 64 / 53.125e9 * 1e12

# Constraints that every unit is laid out with
CONSTRAINTS = os.path.join(os.path.dirname(os.path.abspath(__file__)), "ajr_top.sdc")

# 6_final.sdc writes times with four decimals
TIME_TOLERANCE = 1e-3

# Every unit that is laid out, with the size it is laid out at. make pnr takes its list from here.
UNITS = {
    "ajr_lane_mgr": "shipped",
    "ajr_freq_share": "shipped",
    "ajr_health": "shipped",
    "ajr_marker": "shipped",
    "ajr_cdr": "shipped",
    "ajr_phase_watch": "shipped",
    "ajr_xbar": "shipped",
    "ajr_csr": "shipped",
    "ajr_adapt": "shipped",
    "ajr_frontend": "shipped",
    "ajr_deskew_lane": "shipped",
    "ajr_eye_hist": "shipped",
    "ajr_mlse_block": "shipped",
    "ajr_ffe": "shipped",
    "ajr_mlse": "shipped",
    "ajr_slicer": "shipped",
    "ajr_ffe_p32": "P = 32, 8 taps",
    "ajr_slicer_p16": "P = 16, 8 taps",
    "ajr_deskew_p32_l2": "2 + 1 lanes, P = 32",
    "ajr_top_p32_l1": "1 + 1 lanes, P = 32",
}


def read_lines(path, problems):
    try:
        with open(path) as handle:
            return handle.read().splitlines()
    except OSError as error:
        problems.append(f"cannot read {path}: {error.strerror}")
        return None


def arithmetic(node):
    """Value of a parsed sum, difference, product or quotient of numbers, with Tcl's integer division"""
    if isinstance(node, ast.Constant) and type(node.value) in (int, float):
        return node.value
    if isinstance(node, ast.UnaryOp) and isinstance(node.op, ast.USub):
        return -arithmetic(node.operand)
    if isinstance(node, ast.BinOp):
        left, right = arithmetic(node.left), arithmetic(node.right)
        if isinstance(node.op, ast.Add):
            return left + right
        if isinstance(node.op, ast.Sub):
            return left - right
        if isinstance(node.op, ast.Mult):
            return left * right
        if isinstance(node.op, ast.Div):
            return left // right if isinstance(left, int) and isinstance(right, int) else left / right
    raise ValueError("not plain arithmetic")


def tcl_value(text, variables):
    """A number, a variable or an expr of them"""
    if match := re.fullmatch(r"\[expr \{(.*)\}\]", text):
        text = match.group(1)
    for name in re.findall(r"\$(\w+)", text):
        if name not in variables:
            raise ValueError(f"${name} is not set to a number")
    source = re.sub(r"\$(\w+)", lambda match: variables[match.group(1)], text)
    try:
        return float(arithmetic(ast.parse(source, mode="eval").body))
    except SyntaxError as error:
        raise ValueError(str(error)) from None


def stated_constraints(problems):
    """Period and uncertainty of clk and the port delays that ajr_top.sdc states. Delays are keyed
    by direction, bound and whether they count from a reference pin."""
    lines = read_lines(CONSTRAINTS, problems)
    if lines is None:
        return None
    stated = {"period": [], "uncertainty": {}, "delays": {}}
    variables = {}
    text = re.sub(r"\\\n\s*", " ", "\n".join(lines))
    for line in text.splitlines():
        line = line.strip()
        try:
            if match := re.fullmatch(r"set (\w+) (-?[\d.]+)", line):
                if variables.get(match.group(1), match.group(2)) != match.group(2):
                    problems.append(f"ajr_top.sdc sets {match.group(1)} to two values")
                variables[match.group(1)] = match.group(2)
            elif match := re.fullmatch(r"create_clock -name clk -period (\S+) \[get_ports clk\]", line):
                stated["period"].append(tcl_value(match.group(1), variables))
            elif match := re.fullmatch(r"set_clock_uncertainty -(setup|hold) (.+) \[get_clocks clk\]", line):
                stated["uncertainty"].setdefault(match.group(1), set()).add(tcl_value(match.group(2), variables))
            elif match := re.fullmatch(r"set_(input|output)_delay -(min|max) (\S+) -clock clk (.*)", line):
                key = (match.group(1), match.group(2), "-reference_pin" in match.group(4))
                stated["delays"].setdefault(key, set()).add(tcl_value(match.group(3), variables))
            elif re.match(r"(create_clock|set_clock_uncertainty|set_(input|output)_delay)\b", line):
                problems.append(f"unparsed constraint in ajr_top.sdc: {line}")
        except ValueError as error:
            problems.append(f"cannot work out a value in ajr_top.sdc ({error}): {line}")

    if len(stated["period"]) != 1:
        problems.append(f"ajr_top.sdc creates clk {len(stated['period'])} times, not once")
    stated["period"] = stated["period"][0] if len(stated["period"]) == 1 else None
    for kind in ("setup", "hold"):
        values = stated["uncertainty"].get(kind, set())
        if len(values) != 1:
            problems.append(f"ajr_top.sdc states {len(values)} {kind} uncertainties of clk, not one")
        stated["uncertainty"][kind] = min(values) if len(values) == 1 else None
    for (kind, bound, referenced), values in stated["delays"].items():
        if len(values) != 1:
            problems.append(f"ajr_top.sdc states {len(values)} {bound}imum {kind} delays"
                            + (" from a reference pin" if referenced else ""))
        stated["delays"][(kind, bound, referenced)] = min(values) if len(values) == 1 else None
    return stated


def port_bits(netlist, unit, problems):
    """Input and output bits of the unit's module in the routed netlist, clock aside"""
    bits = {"input": set(), "output": set()}
    inside, found = False, False
    for line in read_lines(netlist, problems) or []:
        if match := re.match(r"\s*module\s+([^\s(]+)", line):
            inside = match.group(1) == unit
            found = found or inside
            continue
        if line.strip() == "endmodule":
            inside = False
            continue
        if not inside or not re.match(r"\s*(input|output|inout)\b", line):
            continue
        match = re.fullmatch(r"\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+);", line)
        if not match:
            problems.append(f"unparsed port in 6_final.v: {line.strip()}")
            continue
        direction, high, low, name = match.groups()
        if high is None:
            bits[direction].add(name)
        else:
            for index in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
                bits[direction].add(f"{name}[{index}]")
    if not found:
        problems.append(f"no module {unit} in 6_final.v")
    bits["input"].discard("clk")
    return bits


FINAL_DELAY = re.compile(r"set_(input|output)_delay (-?[\d.]+) -clock (?:\[get_clocks \{([^}]*)\}\]|(\S+)) "
                         r"-(min|max)(?: -add_delay)?( -reference_pin \[get_pins \{[^}]*\}\])? "
                         r"\[get_ports \{([^}]*)\}\]")


def check_constraints(base, unit, stated, problems):
    """Clock, uncertainty and port delays of 6_final.sdc against ajr_top.sdc. A line of any other
    kind fails, so that a timing exception or a second clock cannot slip in."""
    results = f"{base}/results/asap7/{unit}/base"
    row = {"period": None, "uncertainty": {}, "ports": "missing"}
    lines = read_lines(f"{results}/6_final.sdc", problems)
    if lines is None:
        return row
    # The final report, and with it the hook's slack, times with the constraints of the fill stage
    timed = read_lines(f"{results}/6_1_fill.sdc", problems)
    if timed is not None and timed != lines:
        problems.append("6_final.sdc differs from 6_1_fill.sdc, which the final report timed with")
    clocks, propagated, unexpected = [], set(), []
    delays = {(kind, bound): {} for kind in ("input", "output") for bound in ("min", "max")}
    for line in lines:
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        if match := re.fullmatch(r"current_design (\S+)", line):
            if match.group(1) != unit:
                problems.append(f"6_final.sdc is of {match.group(1)}")
        elif match := re.fullmatch(r"create_clock -name (\S+) -period ([\d.]+)(?: \[get_ports \{([^}]*)\}\])?", line):
            clocks.append((match.group(1), float(match.group(2)), (match.group(3) or "").split()))
        elif line.startswith("set_clock_uncertainty"):
            match = re.fullmatch(r"set_clock_uncertainty((?:\s+-(?:setup|hold))*)\s+(-?[\d.]+)\s+"
                                 r"(?:\[get_clocks \{?([^}\]]*)\}?\]|(\S+))\s*", line)
            if not match:
                problems.append(f"unparsed uncertainty in 6_final.sdc: {line}")
                continue
            options, value, listed, bare = match.groups()
            names = listed if listed is not None else bare
            kinds = [kind for kind in ("setup", "hold") if f"-{kind}" in options] or ["setup", "hold"]
            if "clk" in names.split():
                for kind in kinds:
                    row["uncertainty"][kind] = float(value)
        elif match := re.fullmatch(r"set_propagated_clock \[get_clocks \{([^}]*)\}\]", line):
            propagated.update(match.group(1).split())
        elif line.startswith(("set_input_delay", "set_output_delay")):
            match = FINAL_DELAY.fullmatch(line)
            if not match:
                problems.append(f"unparsed delay in 6_final.sdc: {line}")
                continue
            kind, value, listed, bare, bound, reference, ports = match.groups()
            for port in ports.split():
                delays[(kind, bound)].setdefault(port, set()).add(
                    (float(value), listed if listed is not None else bare, reference is not None))
        else:
            unexpected.append(line)
    if unexpected:
        problems.append(f"constraints in 6_final.sdc that ajr_top.sdc does not set: {len(unexpected)}, "
                        f"first {unexpected[0]}")

    # Clock
    if len(clocks) != 1 or clocks[0][0] != "clk" or clocks[0][2] != ["clk"]:
        problems.append("6_final.sdc does not create exactly the one clock clk on port clk: "
                        + (", ".join(f"{name} on {' '.join(ports) or 'no port'}" for name, _, ports in clocks)
                           or "none"))
    for name, period, _ in clocks:
        if name == "clk":
            row["period"] = period
            if stated and stated["period"] is not None and abs(period - stated["period"]) > TIME_TOLERANCE:
                problems.append(f"clk at {period:g} ps in 6_final.sdc, not the {stated['period']:g} ps "
                                "of ajr_top.sdc")
    if "clk" not in propagated:
        problems.append("clk is not a propagated clock in 6_final.sdc")

    # Uncertainty
    for kind in ("setup", "hold"):
        if kind not in row["uncertainty"]:
            problems.append(f"no {kind} uncertainty on clk in 6_final.sdc")
        elif stated and stated["uncertainty"][kind] is not None and \
                abs(row["uncertainty"][kind] - stated["uncertainty"][kind]) > TIME_TOLERANCE:
            problems.append(f"{kind} uncertainty of clk {row['uncertainty'][kind]:g} ps in 6_final.sdc, "
                            f"not the {stated['uncertainty'][kind]:g} ps of ajr_top.sdc")
    if row["uncertainty"].get("setup", CODE_STEP + 1) <= CODE_STEP:
        problems.append(f"setup uncertainty of clk {row['uncertainty']['setup']} ps does not exceed the code step "
                        f"({CODE_STEP:.2f} ps)")

    # Port delays. As in config.mk, a top's minimum delays are those of the interface and a
    # unit's count from the clock pin of one of its registers.
    bits = port_bits(f"{results}/6_final.v", unit, problems)
    if not bits["input"] and not bits["output"]:
        problems.append("no ports found in 6_final.v")
        return row
    referenced = not unit.startswith("ajr_top")
    incomplete, wrong = set(), []
    for (kind, bound), found in delays.items():
        incomplete |= bits[kind] - set(found)
        key = (kind, bound, referenced if bound == "min" else False)
        if stated is None:
            continue
        expected = stated["delays"].get(key)
        if expected is None:
            problems.append(f"ajr_top.sdc states no {bound}imum {kind} delay"
                            + (" from a reference pin" if key[2] else ""))
            continue
        for port in sorted(bits[kind] & set(found)):
            for value, clock, from_pin in found[port]:
                if abs(value - expected) > TIME_TOLERANCE or clock != "clk" or from_pin != key[2]:
                    wrong.append(f"{bound}imum {kind} delay of {port} {value:g} ps on {clock}"
                                 + (" from a reference pin" if from_pin else "")
                                 + f", stated {expected:g} ps on clk" + (" from a reference pin" if key[2] else ""))
    if incomplete:
        problems.append(f"ports without both a minimum and a maximum delay: {len(incomplete)}, "
                        f"first {sorted(incomplete)[0]}")
    if wrong:
        problems.append(f"port delays that are not the stated ones: {len(wrong)}, first {wrong[0]}")
    total = len(bits["input"]) + len(bits["output"])
    row["ports"] = f"{total - len(incomplete)}/{total}"
    return row


def flow_effort(logs, problems):
    """Wall time in minutes and peak memory in GB over the stage logs, in all and by stage, and the
    hold buffers that the repairs inserted"""
    seconds, peak, stage, stages, hold_buffers = 0.0, 0, None, [], 0
    try:
        names = sorted(name for name in os.listdir(logs) if name.endswith(".log"))
    except OSError as error:
        problems.append(f"cannot read {logs}: {error.strerror}")
        return None, None, None, stages, None
    for name in names:
        for line in read_lines(f"{logs}/{name}", problems) or []:
            if match := re.search(r"Inserted (\d+) hold buffers", line):
                hold_buffers += int(match.group(1))
            match = re.match(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\S* .*Peak memory: (\d+)KB", line)
            if match:
                hours, minutes, rest, memory = match.groups()
                elapsed = int(hours or 0) * 3600 + int(minutes) * 60 + float(rest)
                seconds += elapsed
                peak = max(peak, int(memory))
                stage = name[:-len(".log")]
                stages.append((stage, elapsed / 60, int(memory) / 1024**2))
    if stage is None:
        problems.append(f"no stage times in {logs}")
        return None, None, None, stages, None
    return seconds / 60, peak / 1024**2, stage, stages, hold_buffers


def check_unit(folder, unit, stated, since):
    problems = []
    base = f"{folder}/{unit}/flow"
    reports = f"{base}/reports/asap7/{unit}/base"
    results = f"{base}/results/asap7/{unit}/base"
    logs = f"{base}/logs/asap7/{unit}/base"
    row = {"unit": unit, "slack": {}, "hold_buffers": None, "minutes": None, "peak_gb": None, "stage": None,
           "stages": [], "proof": [], "period": None, "uncertainty": {}, "ports": "missing", "equiv": "missing"}
    if not os.path.isdir(f"{folder}/{unit}"):
        problems.append(f"not laid out (no {folder}/{unit})")
        return row, problems

    # Slack by corner and routing, from the flow's final hook
    lines = read_lines(f"{reports}/6_layout_checks.rpt", problems)
    slack = row["slack"]
    design = None
    for line in lines or []:
        if not line.strip():
            continue
        if match := re.fullmatch(r"design (\S+)", line):
            design = match.group(1)
            if design != unit:
                problems.append(f"report is of {design}")
        elif match := re.fullmatch(r"corner (\S+) setup (-?[\d.]+) hold (-?[\d.]+)", line):
            if (match.group(1), "max") in slack:
                problems.append(f"corner {match.group(1)} twice in 6_layout_checks.rpt")
            slack[(match.group(1), "max")] = float(match.group(2))
            slack[(match.group(1), "min")] = float(match.group(3))
        elif match := re.fullmatch(r"nets (routed|unrouted) (\d+)", line):
            row[match.group(1)] = int(match.group(2))
        else:
            problems.append(f"unparsed line in 6_layout_checks.rpt: {line}")
    if lines is not None:
        if design is None:
            problems.append("6_layout_checks.rpt names no design")
        for name in sorted({name for name, _ in slack} - set(CORNERS)):
            problems.append(f"corner {name} in 6_layout_checks.rpt is not one of {' '.join(CORNERS)}")
        period = stated["period"] if stated else None
        for (name, kind), value in sorted(slack.items()):
            if value < 0:
                problems.append(f"negative {kind} slack at {name}: {value}")
            # No path can have a slack of a whole period, so such a figure means nothing was timed
            elif period is not None and value >= period:
                problems.append(f"{kind} slack at {name} of {value:g} ps, over the clock period: no path timed")
        for name in CORNERS:
            for kind in ("max", "min"):
                if (name, kind) not in slack:
                    problems.append(f"no {kind} slack at corner {name}")
        for key in ("routed", "unrouted"):
            if key not in row:
                problems.append(f"no count of {key} nets")
        if row.get("unrouted", 0):
            problems.append(f"{row['unrouted']} unrouted nets")
        if row.get("routed") == 0:
            problems.append("no routed nets")
    if not os.path.exists(f"{results}/6_final.spef"):
        problems.append("no extracted parasitics (6_final.spef), so the slack is not of the routed wires")

    # Router DRC
    metrics = {}
    for stage in ("5_2_route", "6_report"):
        path = f"{logs}/{stage}.json"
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
    drc_report = f"{reports}/5_route_drc.rpt"
    if not os.path.exists(drc_report):
        problems.append("no router DRC report")
    elif os.path.getsize(drc_report):
        problems.append("the router's DRC report lists violations")
    # Cells without fill, and macros
    row["cells"] = metrics.get("finish__design__instance__count__stdcell")
    row["macros"] = metrics.get("finish__design__instance__count__macros")
    if row["cells"] is None or row["macros"] is None:
        problems.append("no cell or macro count in the final metrics")

    # Time and peak memory of the flow's stages, and the last stage that ran
    row["minutes"], row["peak_gb"], row["stage"], row["stages"], row["hold_buffers"] = flow_effort(logs, problems)

    # Clock, uncertainty and port delays of the final constraints
    row.update(check_constraints(base, unit, stated, problems))

    # Equivalence of the routed netlist, as the RTL against the synthesized netlist and that
    # against the routed one. Both parts must be there and pass. Where the first part is proved
    # unit by unit, each of its jobs has a line of its own (synthesis/...), and each must pass.
    lines = read_lines(f"{folder}/{unit}/equiv/verdict.txt", problems)
    exits = {}
    for line in lines or []:
        match = re.fullmatch(r"equivalence (\S+) (\S+) exit (\d+) (.*)", line)
        part = match.group(2) if match else None
        if (not match or match.group(1) != unit
                or not (part in EQUIVALENCE_PARTS or re.fullmatch(r"synthesis(?:/\w+)+", part))):
            problems.append(f"unparsed line in verdict.txt: {line}")
            continue
        if part in exits:
            problems.append(f"two verdicts of {part} in verdict.txt")
        exits[part] = match.group(3)
        if part == "synthesis" and "clears by form" in match.group(4):
            row["clears"] = "by form"
        if effort := re.search(r", (\d+) s ([\d.]+) GB$", match.group(4)):
            row["proof"].append(f"{part} {effort.group(1)} s {effort.group(2)} GB")
    for part in EQUIVALENCE_PARTS:
        if part not in exits:
            problems.append(f"no verdict of the {part} part of the equivalence")
        elif exits[part] != "0":
            problems.append(f"equivalence of the {part} part not proved (exit {exits[part]})")
    for part in sorted(part for part in exits if part not in EQUIVALENCE_PARTS):
        if exits[part] != "0":
            problems.append(f"equivalence of {part} not proved (exit {exits[part]})")
    if lines is None:
        row["equiv"] = "missing"
    elif all(exits.get(part) == "0" for part in EQUIVALENCE_PARTS) and set(exits.values()) == {"0"}:
        row["equiv"] = "proved" + (", clears by form" if row.get("clears") else "")
    else:
        row["equiv"] = " ".join(f"{part} {'exit ' + exits[part] if part in exits else 'missing'}"
                                for part in EQUIVALENCE_PARTS)

    # Reports left from an earlier run
    if since is not None:
        read = [f"{reports}/6_layout_checks.rpt", f"{reports}/5_route_drc.rpt", f"{logs}/5_2_route.json",
                f"{logs}/6_report.json", f"{results}/6_1_fill.sdc", f"{results}/6_final.sdc", f"{results}/6_final.v",
                f"{results}/6_final.spef", f"{folder}/{unit}/equiv/verdict.txt"]
        stale = [os.path.basename(path) for path in read
                 if os.path.exists(path) and os.stat(path).st_mtime_ns < since]
        if stale:
            problems.append("older than the start of this run: " + " ".join(stale))
    return row, problems


def main():
    parser = argparse.ArgumentParser(description="Layout check of make pnr")
    parser.add_argument("--list", action="store_true", help="print the units of the check and stop")
    parser.add_argument("--since", metavar="STAMP", help="fail on a report older than this file")
    parser.add_argument("folder", nargs="?", metavar="PNR-DIR")
    parser.add_argument("units", nargs="*", metavar="UNIT", help="check only these (by hand, not a release check)")
    args = parser.parse_args()
    if args.list:
        print(" ".join(UNITS))
        return 0
    if args.folder is None:
        parser.error("PNR-DIR is missing")
    units = args.units or list(UNITS)
    failed = False

    since = None
    if args.since is not None:
        try:
            since = os.stat(args.since).st_mtime_ns
        except OSError as error:
            print(f"cannot read the start stamp {args.since}: {error.strerror}")
            failed = True

    problems = []
    stated = stated_constraints(problems)
    for problem in problems:
        print(f"  ajr_top.sdc: {problem}")
    failed = failed or bool(problems)

    unknown = [unit for unit in units if unit not in UNITS]
    if unknown:
        print("not in the layout check's list of units: " + " ".join(unknown))
        failed = True
    header = ("Unit", "Size", "Cells", "Macros", "Hold buffers", "WC setup", "WC hold", "BC setup", "BC hold",
              "Unrouted", "DRC", "Clock", "Port delays", "Uncertainty", "Equivalence", "Minutes", "Peak GB",
              "Last stage")
    print(" | ".join(header))
    for unit in units:
        if unit not in UNITS:
            continue
        row, problems = check_unit(args.folder, unit, stated, since)
        slack = row["slack"]
        cells = [unit, UNITS[unit], str(row.get("cells")), str(row.get("macros")),
                 "missing" if row["hold_buffers"] is None else str(row["hold_buffers"])]
        for name in CORNERS:
            for kind in ("max", "min"):
                value = slack.get((name, kind))
                cells.append("missing" if value is None else f"{value:+.1f}")
        uncertainty = "/".join(f"{row['uncertainty'][kind]:g}" if kind in row["uncertainty"] else "missing"
                               for kind in ("setup", "hold"))
        cells += [str(row.get("unrouted", "missing")), str(row.get("drc", "missing")),
                  "missing" if row["period"] is None else f"{row['period']:g}", row["ports"], uncertainty,
                  row["equiv"]]
        cells += ["missing" if row["minutes"] is None else f"{row['minutes']:.1f}",
                  "missing" if row["peak_gb"] is None else f"{row['peak_gb']:.1f}", row["stage"] or "missing"]
        print(" | ".join(cells))
        for stage, minutes, memory in row["stages"]:
            print(f"  {unit} stage {stage}: {minutes:.1f} min, {memory:.1f} GB")
        for effort in row["proof"]:
            print(f"  {unit} proof {effort}")
        for problem in problems:
            print(f"  {unit}: {problem}")
        failed = failed or bool(problems)

    # A run of named units checks only those, and says so
    left = [unit for unit in UNITS if unit not in units]
    if failed:
        print("layout check: FAILED")
    elif left:
        print(f"layout check: the {len(units)} named units pass; not checked: " + " ".join(left))
    else:
        print(f"layout check: every unit passes ({len(units)} of {len(UNITS)})")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
