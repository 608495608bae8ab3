#!/usr/bin/env python3
"""Layout check: syn/check_layout.py PNR-DIR [UNIT...]

Reads, for every unit laid out by make pnr (all of UNITS unless named), the
per-corner slack and routing figures of the finished layout, the router's DRC
count, the port delays of the final constraints, the equivalence verdict and
the flow's time, peak memory and hold buffers. Prints one table, with the
time and memory of each stage and of each part of the proof below its unit, and fails on a missing report or section, an
unparsed line, a negative setup or hold slack at any corner, an unrouted net,
a DRC violation, a port without both a minimum and a maximum delay, a clock
without a setup and a hold uncertainty or an equivalence that was not proved."""
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
EQUIVALENCE_PARTS = ("synthesis", "layout")

# Largest step of a phase code in one beat, 4 codes of 1/64 UI at 53.125 GBd,
# in ps. The setup uncertainty must exceed it, since clk's jitter comes on top.
CODE_STEP = 4 / 64 / 53.125e9 * 1e12

# Every unit that is laid out, with the size it is laid out at
UNITS = {
    "ajr_lane_mgr": "shipped",
    "ajr_freq_share": "shipped",
    "ajr_health": "shipped",
    "ajr_marker": "shipped",
    "ajr_cdr": "shipped",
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


def port_bits(netlist, problems):
    """Input and output bits of the routed netlist's top module, clock aside"""
    bits = {"input": set(), "output": set()}
    lines = read_lines(netlist, problems)
    for line in lines or []:
        match = re.fullmatch(r"\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+);", line)
        if not match:
            continue
        direction, high, low, name = match.groups()
        if high is None:
            bits[direction].add(name)
        else:
            for index in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
                bits[direction].add(f"{name}[{index}]")
    bits["input"].discard("clk")
    return bits


def check_port_delays(base, unit, problems):
    """Every port bit must have a minimum and a maximum delay in 6_final.sdc"""
    results = f"{base}/results/asap7/{unit}/base"
    bits = port_bits(f"{results}/6_final.v", problems)
    if not bits["input"] and not bits["output"]:
        problems.append("no ports found in 6_final.v")
        return None
    seen = {(kind, bound): set() for kind in ("input", "output") for bound in ("min", "max")}
    for line in read_lines(f"{results}/6_final.sdc", problems) or []:
        match = re.match(r"set_(input|output)_delay\s+(.*)", line)
        if not match:
            continue
        ports = re.search(r"\[get_ports \{([^}]*)\}\]", match.group(2))
        bound = re.search(r" -(min|max) ", match.group(2))
        if not ports or not bound:
            problems.append(f"unparsed delay in 6_final.sdc: {line}")
            continue
        seen[(match.group(1), bound.group(1))].update(ports.group(1).split())
    incomplete = set()
    for kind in ("input", "output"):
        for bound in ("min", "max"):
            incomplete |= bits[kind] - seen[(kind, bound)]
    if incomplete:
        problems.append(f"ports without both a minimum and a maximum delay: {len(incomplete)}, "
                        f"first {sorted(incomplete)[0]}")
    return len(bits["input"]) + len(bits["output"]), len(incomplete)


def check_clock_uncertainty(base, unit, problems):
    """Setup and hold uncertainty of clk in 6_final.sdc, in ps"""
    found = {}
    for line in read_lines(f"{base}/results/asap7/{unit}/base/6_final.sdc", problems) or []:
        if not line.startswith("set_clock_uncertainty"):
            continue
        match = re.fullmatch(r"set_clock_uncertainty((?:\s+-(?:setup|hold))*)\s+(-?[\d.]+)\s+"
                             r"(?:\[get_clocks \{?([^}\]]*)\}?\]|(\S+))\s*", line)
        if not match:
            problems.append(f"unparsed uncertainty in 6_final.sdc: {line}")
            continue
        options, value, listed, bare = match.groups()
        clocks = listed if listed is not None else bare
        kinds = [kind for kind in ("setup", "hold") if f"-{kind}" in options] or ["setup", "hold"]
        if "clk" in clocks.split():
            for kind in kinds:
                found[kind] = float(value)
    if "setup" not in found:
        problems.append("no setup uncertainty on clk in 6_final.sdc")
    elif found["setup"] <= CODE_STEP:
        problems.append(f"setup uncertainty of clk {found['setup']} ps does not exceed the code step "
                        f"({CODE_STEP:.2f} ps)")
    if "hold" not in found:
        problems.append("no hold uncertainty on clk in 6_final.sdc")
    return found


def read_lines(path, problems):
    try:
        with open(path) as handle:
            return handle.read().splitlines()
    except OSError as error:
        problems.append(f"cannot read {path}: {error.strerror}")
        return None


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

    # Time and peak memory of the flow's stages, and the last stage that ran
    row["minutes"], row["peak_gb"], row["stage"], row["stages"], row["hold_buffers"] = flow_effort(
        f"{base}/logs/asap7/{unit}/base", problems)

    # Minimum and maximum delay on every port
    counts = check_port_delays(base, unit, problems)
    row["ports"] = "missing" if counts is None else f"{counts[0] - counts[1]}/{counts[0]}"

    # Clock uncertainty that the final constraints still carry
    row["uncertainty"] = check_clock_uncertainty(base, unit, problems)

    # Equivalence of the routed netlist, as the RTL against the synthesized netlist and that
    # against the routed one. Both parts must be there and pass.
    lines = read_lines(f"{folder}/{unit}/equiv/verdict.txt", problems)
    exits = {}
    row["proof"] = []
    for line in lines or []:
        match = re.fullmatch(r"equivalence (\S+) (\S+) exit (\d+) (.*)", line)
        if not match or match.group(1) != unit or match.group(2) not in EQUIVALENCE_PARTS:
            problems.append(f"unparsed line in verdict.txt: {line}")
            continue
        exits[match.group(2)] = match.group(3)
        if "clears by form" in match.group(4):
            row["clears"] = "by form"
        if effort := re.search(r", (\d+) s ([\d.]+) GB$", match.group(4)):
            row["proof"].append(f"{match.group(2)} {effort.group(1)} s {effort.group(2)} GB")
    for part in EQUIVALENCE_PARTS:
        if part not in exits:
            problems.append(f"no verdict of the {part} part of the equivalence")
        elif exits[part] != "0":
            problems.append(f"equivalence of the {part} part not proved (exit {exits[part]})")
    if lines is None:
        row["equiv"] = "missing"
    elif all(exits.get(part) == "0" for part in EQUIVALENCE_PARTS):
        row["equiv"] = "proved" + (", clears by form" if row.get("clears") else "")
    else:
        row["equiv"] = " ".join(f"{part} {'exit ' + exits[part] if part in exits else 'missing'}"
                                for part in EQUIVALENCE_PARTS)
    return row, problems


def main():
    if len(sys.argv) < 2:
        print("usage: check_layout.py PNR-DIR [UNIT...]")
        return 1
    folder, units = sys.argv[1], sys.argv[2:] or list(UNITS)
    failed = False
    unknown = [unit for unit in units if unit not in UNITS]
    if unknown:
        print("not in the layout check's list of units: " + " ".join(unknown))
        failed = True
    header = ("Unit", "Size", "Cells", "Macros", "Hold buffers", "WC setup", "WC hold", "BC setup", "BC hold",
              "Unrouted", "DRC", "Port delays", "Uncertainty", "Equivalence", "Minutes", "Peak GB", "Last stage")
    print(" | ".join(header))
    for unit in units:
        if unit not in UNITS:
            continue
        row, problems = check_unit(folder, unit)
        slack = row["slack"]
        cells = [unit, UNITS[unit], str(row.get("cells")), str(row.get("macros")),
                 "missing" if row["hold_buffers"] is None else str(row["hold_buffers"])]
        for name in CORNERS:
            for kind in ("max", "min"):
                value = slack.get((name, kind))
                cells.append("missing" if value is None else f"{value:+.1f}")
        uncertainty = "/".join(f"{row['uncertainty'][kind]:g}" if kind in row["uncertainty"] else "missing"
                               for kind in ("setup", "hold"))
        cells += [str(row.get("unrouted", "missing")), str(row.get("drc", "missing")), row["ports"], uncertainty,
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
    left = [unit for unit in UNITS if unit not in units]
    if left:
        print("not laid out in this run: " + " ".join(left))
    print("layout check: " + ("FAILED" if failed else f"every unit passes ({len(units)} of {len(UNITS)})"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
