#!/usr/bin/env python3
"""Draw one-line RTL faults with shuf and add them to the mutant table."""

import argparse
import csv
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "mutants" / "table.csv"
FIELDS = ["id", "class", "unit", "file", "line", "operator", "old", "new", "test", "outcome", "note"]

# Unit of each RTL file, and the name patterns of that unit's own ci tests,
# cheapest first
UNITS = [
    (r"ajr_adapt(_lms)?\.sv", "adapt", "adapt_p32_t8 adapt_p64_t16 adapt_*"),
    (r"ajr_cdr\.sv", "cdr", "cdr_p32 cdr_k32 cdr_p160 cdr_*"),
    (r"ajr_csr\.sv", "csr", "csr_*"),
    (r"ajr_deskew(_lane)?\.sv", "deskew", "deskew_*"),
    (r"ajr_eye_hist\.sv", "eye", "eye_p32_l1 eye_p64_l4 eye_*"),
    (r"ajr_ffe\.sv", "ffe", "ffe_p32_t8 ffe_p64_t8 ffe_p64_t12 ffe_p32_t16 ffe_*"),
    (r"ajr_freq_share\.sv", "freq_share", "freq_share_l1 freq_share*"),
    (r"ajr_frontend\.sv", "frontend", "frontend_p32 frontend_p64 frontend_*"),
    (r"ajr_health\.sv", "health", "health_k8 health*"),
    (r"ajr_phase_watch\.sv", "health", "phase_watch"),
    (r"ajr_lane_mgr(_\w+)?\.sv", "lane_mgr", "lane_mgr_l1 lane_mgr_l2 lane_mgr*"),
    (r"ajr_lane\.sv", "top", "top_one_lane"),
    (r"ajr_marker(_\w+)?\.sv", "marker", "marker_p32 marker_p32_last_offset marker_p160_offset0 marker_*"),
    (r"ajr_mlse(_\w+)?\.sv", "mlse", "mlse_p32_a2 mlse_p32_a1 mlse_p64_a1 mlse_p64_a2_o12 mlse_*"),
    (r"ajr_ram_1rw\.sv", "wrappers", "ram_*"),
    (r"ajr_reset_sync\.sv", "wrappers", "ram_*"),
    (r"ajr_slicer\.sv", "slicer", "slicer_p32_t8 slicer_p80_t8 slicer_p64_t16 slicer_*"),
    (r"ajr_top\.sv", "top", "top_one_lane"),
    (r"ajr_xbar\.sv", "bond", "bond_*"),
]

# Name parts that steer control: states, counters, timers, enables, handshakes
CONTROL_WORDS = {
    "state", "count", "counter", "timer", "dwell", "settle", "beats", "slot", "valid", "ready",
    "enable", "en", "we", "start", "done", "busy", "pending", "lock", "fresh", "reading", "trial",
    "acq", "up", "aligned", "joined", "idle", "expire", "expired", "take", "gate", "keep",
    "commit", "hold", "held", "reserved", "outstanding", "need", "found", "match", "swap", "sel",
    "select", "clear", "load", "restart", "ref", "ptr", "addr", "word", "check", "drop", "event",
    "irq", "master", "tracking", "track", "run", "open", "form", "down", "quiet", "below",
    "above", "relocked", "accept", "refuse", "mapped", "healthy", "failed", "good", "erased",
    "duplicate", "missing", "clash", "hit", "used", "clean", "ok", "access", "pready", "reset",
    "result", "due", "error",
}
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(if|case)\s*\(")

# Fixed operator list, tried in turn from a start that rotates with each draw
OPERATORS = [
    "eq_to_ne",
    "ne_to_eq",
    "lt_to_le",
    "gt_to_ge",
    "ge_to_gt",
    "add_to_sub",
    "sub_to_add",
    "and_to_or",
    "or_to_and",
    "negate_condition",
    "flip_constant_bit",
    "index_off_by_one",
    "bitand_to_bitor",
    "drop_not",
]

NUMBER = re.compile(r"(\d+)?'(s?)([bdh])([0-9a-fA-F_]+)|(?<![\w'.$])(\d+)(?![\w'.])|(?<!\w)'([01])(?!\w)")


def code_part(line):
    cut = line.find("//")
    return line if cut < 0 else line[:cut]


def outside_brackets(text, position):
    depth = 0
    for char in text[:position]:
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
    return depth == 0


def replace_first(text, pattern, replacement, keep=None):
    for match in re.finditer(pattern, text):
        if keep is None or keep(text, match):
            return text[: match.start()] + replacement(match) + text[match.end():]
    return None


def relational_lt(text, match):
    # A '<' that is not part of '<=', '<<' or a nonblocking assignment
    start = match.start()
    return outside_brackets(text, start)


def binary_operator(text, match):
    before = text[: match.start()].rstrip()
    return (outside_brackets(text, match.start()) and before != "" and
            (before[-1].isalnum() or before[-1] in ")]_'"))


def mutate(line, operator):
    """Return the line with the operator applied once, or None."""
    code = code_part(line)
    rest = line[len(code):]
    new = None
    assignment = re.match(r"^(\s*[\w\[\]\.:+\-\s]*?\s*<=)", code)
    head_length = len(assignment.group(1)) if assignment and "(" not in assignment.group(1) else 0
    head, body = code[:head_length], code[head_length:]

    if operator == "eq_to_ne":
        new = replace_first(body, r"(?<![=!<>])==(?!=)", lambda m: "!=")
    elif operator == "ne_to_eq":
        new = replace_first(body, r"!=(?!=)", lambda m: "==")
    elif operator == "lt_to_le":
        new = replace_first(body, r"(?<![<])<(?![<=])", lambda m: "<=", relational_lt)
    elif operator == "gt_to_ge":
        new = replace_first(body, r"(?<![>\-])>(?![>=])", lambda m: ">=", relational_lt)
    elif operator == "ge_to_gt":
        new = replace_first(body, r"(?<![>])>=", lambda m: ">", relational_lt)
    elif operator == "add_to_sub":
        new = replace_first(body, r"(?<![+])\+(?![+:=])", lambda m: "-", binary_operator)
    elif operator == "sub_to_add":
        new = replace_first(body, r"(?<![-])-(?![-:>=])", lambda m: "+", binary_operator)
    elif operator == "and_to_or":
        new = replace_first(body, r"&&", lambda m: "||")
    elif operator == "or_to_and":
        new = replace_first(body, r"\|\|", lambda m: "&&")
    elif operator == "negate_condition":
        match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*\()(.*)(\)\s*begin\s*)$", body.rstrip("\n"))
        if match:
            new = f"{match.group(1)}!({match.group(2)}){match.group(3)}"
    elif operator == "flip_constant_bit":

        def flip(match):
            if match.group(5) is not None:
                return str(int(match.group(5)) ^ 1)
            if match.group(6) is not None:
                return "'" + str(int(match.group(6)) ^ 1)
            size, signed, base, digits = match.group(1) or "", match.group(2), match.group(3), match.group(4)
            radix = {"b": 2, "d": 10, "h": 16}[base]
            value = int(digits.replace("_", ""), radix) ^ 1
            text = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
            return f"{size}'{signed}{base}{text}"

        new = replace_first(body, NUMBER.pattern, flip,
                            lambda text, match: outside_brackets(text, match.start()))
    elif operator == "index_off_by_one":
        new = replace_first(body, r"(?<=\w)\[(\w+)\]", lambda m: f"[{m.group(1)} + 1]")
    elif operator == "bitand_to_bitor":
        new = replace_first(body, r"(?<![&|])&(?![&=])", lambda m: "|", binary_operator)
    elif operator == "drop_not":
        new = replace_first(body, r"!(?!=)", lambda m: "")
    if new is None or new == body:
        return None
    return head + new + rest


# A blocking or nonblocking assignment of a bare constant, which in a reset
# branch or at the head of a combinational block is a default that the logic
# after it usually overwrites before anything reads it
CONSTANT_ASSIGNMENT = re.compile(
    r"^[\w\.\[\]:+\-\s]+<?=\s*(\d*'[sS]?[bdhBDH][0-9a-fA-F_xXzZ]+|'[01xXzZ]|\d+|[A-Z][A-Z0-9_]*)\s*;$")


def candidate_lines(path, text):
    """Statements inside module bodies, without declarations, assertions,
    reset branches or constant defaults."""
    lines = text.split("\n")
    in_body = False
    in_checks = False
    reset_depth = 0
    for number, line in enumerate(lines, start=1):
        code = code_part(line).strip()
        if re.match(r"^\s*module\b", line):
            in_body = False
            continue
        # Lines of a reset branch only load reset values
        if reset_depth:
            reset_depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            if reset_depth < 0:
                reset_depth = 0
            continue
        if re.search(r"\bif\s*\(\s*!\s*rst_n\b", code):
            reset_depth = 1 if re.search(r"\bbegin\s*$", code) else 0
            continue
        if CONSTANT_ASSIGNMENT.match(code):
            continue
        if not in_body:
            if code.startswith(");"):
                in_body = True
            continue
        if code.startswith("`ifndef SYNTHESIS"):
            in_checks = True
            continue
        if in_checks:
            if code.startswith("`endif"):
                in_checks = False
            continue
        if not code or code.startswith(("`", "/*", "*")):
            continue
        if re.match(r"^(logic|localparam|parameter|typedef|import|genvar|input|output|"
                    r"function|endfunction|return|for|end|begin|default|\w+\s*:|\$error|"
                    r"int\b|bit\b|ajr_|entry_t|state_e|acq_e|[A-Z_]+\s*=)", code):
            continue
        if not re.search(r"=|\bif\s*\(|\bcase\s*\(", code):
            continue
        yield number, line


def classify(line):
    code = code_part(line)
    if CONDITION.match(code):
        return "control"
    target = re.match(r"^\s*(assign\s+)?([\w\.]+)", code)
    if target and CONTROL_WORDS & set(target.group(2).lower().split(".")[-1].split("_")):
        return "control"
    if re.search(r"\b(ST|REPAIR|ACQ|TRAIN|COMMIT)_[A-Z_]+\b", code):
        return "control"
    return "data"


def unit_of(name):
    for pattern, unit, test in UNITS:
        if re.fullmatch(pattern, name):
            return unit, test
    return None, None


def random_source(seed, path):
    generator = random.Random(seed)
    path.write_bytes(generator.randbytes(1 << 20))


def shuffled(items, source):
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return [row for row in result.stdout.split("\n") if row]


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open(newline="") as handle:
        return list(csv.DictReader(row for row in handle if not row.startswith("#")))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", default="aljanah-rx mutants 1")
    parser.add_argument("--count", type=int, default=15, help="rows of each class to reach")
    parser.add_argument("--revision", default="HEAD", help="git revision to draw lines from")
    args = parser.parse_args()

    rows = read_table()
    taken = {(row["file"], row["old"].strip()) for row in rows}
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1

    files = subprocess.run(["git", "-C", str(ROOT), "ls-tree", "--name-only", args.revision, "rtl/"],
                           capture_output=True, text=True, check=True).stdout.split()
    pools = {"control": [], "data": []}
    for name in sorted(files):
        base = name.split("/")[-1]
        if not re.fullmatch(r"ajr_\w+\.sv", base) or base == "ajr_pkg.sv":
            continue
        if unit_of(base)[0] is None:
            sys.exit(f"draw: {name} has no unit in the unit list")
        text = subprocess.run(["git", "-C", str(ROOT), "show", f"{args.revision}:{name}"],
                              capture_output=True, text=True, check=True).stdout
        for number, line in candidate_lines(name, text):
            pools[classify(line)].append(f"{name}:{number}")

    with tempfile.TemporaryDirectory() as scratch:
        source = Path(scratch) / "random"
        random_source(args.seed, source)
        added = []
        for kind in ("control", "data"):
            order = shuffled(pools[kind], source)
            picked = sum(1 for row in rows if row["class"] == kind)
            for entry in order:
                if picked >= args.count:
                    break
                name, number = entry.rsplit(":", 1)
                text = subprocess.run(["git", "-C", str(ROOT), "show", f"{args.revision}:{name}"],
                                      capture_output=True, text=True, check=True).stdout
                line = text.split("\n")[int(number) - 1]
                if (name, line.strip()) in taken:
                    continue
                start = (next_id + len(added)) % len(OPERATORS)
                for step in range(len(OPERATORS)):
                    operator = OPERATORS[(start + step) % len(OPERATORS)]
                    new = mutate(line, operator)
                    if new is not None:
                        break
                else:
                    continue
                unit, test = unit_of(name.split("/")[-1])
                added.append({
                    "id": f"m{next_id + len(added):02d}",
                    "class": kind,
                    "unit": unit,
                    "file": name,
                    "line": number,
                    "operator": operator,
                    "old": line.strip(),
                    "new": new.strip(),
                    "test": test,
                    "outcome": "not run",
                    "note": "",
                })
                taken.add((name, line.strip()))
                picked += 1
            if picked < args.count:
                sys.exit(f"draw: only {picked} {kind} lines could take a fault")

    with TABLE.open("w", newline="") as handle:
        handle.write("# Deliberate one-line test bugs. Each is applied to a copy of the design by\n"
                     "# mutants/run.sh, never to the working tree. Rows come from mutants/draw.py.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows + added)
    print(f"draw: added {len(added)} rows to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
