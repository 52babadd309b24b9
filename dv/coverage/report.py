#!/usr/bin/env python3
"""Line, branch and user coverage of the RTL by unit, from a merged coverage file."""
import argparse
import fnmatch
import glob
import re
import sys
from collections import defaultdict

UNITS = [
    "skh_l1tlb", "skh_l2tlb", "skh_walk", "skh_wcache", "skh_adupd", "skh_shoot",
    "skh_txset", "skh_txctl", "skh_fair", "skh_mport", "skh_csr", "skh_top",
]
LEAVES = ["skh_rst_sync", "skh_cfg_default", "skh_ram_1rw", "skh_rr_arb", "skh_fifo"]
KINDS = ["line", "branch"]


def unit_of(module):
    if module in LEAVES:
        return module
    for unit in sorted(UNITS, key=len, reverse=True):
        if module == unit or module.startswith(unit + "_"):
            return unit
    return None


def read_points(path):
    """Points keyed without the hierarchy, so a point is hit when any instance hits it."""
    points = {}
    record = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = record.match(text)
            if not match:
                sys.exit(f"coverage: cannot read line {number} of {path}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            kind = fields.get("t", "")
            if kind not in KINDS + ["toggle", "expr", "fsm_state", "fsm_arc"]:
                kind = "user"
            module = fields.get("page", "").partition("/")[2].split("__")[0]
            key = (kind, module, fields.get("f", ""), int(fields.get("l", 0)),
                   fields.get("n", ""), fields.get("o", ""), fields.get("S", ""))
            points[key] = points.get(key, 0) + int(match.group(2))
    return points


def span_lines(line, span):
    """Source lines of a line point, from its S field such as 111-113,130."""
    if not span:
        return [line]
    lines = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            if not text.strip() or text.startswith("#"):
                continue
            cells = text.rstrip("\n").split("\t")
            if len(cells) != 4 or not cells[3].strip():
                sys.exit(f"coverage: {path} line {number} needs file, lines, kind and a reason")
            pattern, lines, kind, reason = cells
            if lines == "*":
                span = None
            else:
                first, _, last = lines.partition("-")
                span = (int(first), int(last or first))
            if kind not in ("line", "branch", "all"):
                sys.exit(f"coverage: {path} line {number}: kind must be line, branch or all")
            rows.append({"pattern": pattern, "span": span, "kind": kind, "reason": reason,
                         "row": number, "matched": 0})
    return rows


def excluded(rows, kind, file, line):
    for row in rows:
        if row["kind"] not in (kind, "all"):
            continue
        if not fnmatch.fnmatch(file, row["pattern"]):
            continue
        if row["span"] and not row["span"][0] <= line <= row["span"][1]:
            continue
        row["matched"] += 1
        return True
    return False


def read_known_short(path):
    """Figures allowed below target, each with its reason."""
    known = {}
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            if not text.strip() or text.startswith("#"):
                continue
            figure, _, reason = text.strip().partition(" ")
            if not reason.strip():
                sys.exit(f"coverage: {path} line {number} needs a figure and a reason")
            known[figure] = reason.strip()
    return known


def plan_cover_points(path):
    """Cover point names of the test plan's table."""
    names = []
    with open(path, encoding="utf-8") as plan:
        for text in plan:
            match = re.match(r"^\s*\* - ``(cover_[a-z0-9_]+)``", text)
            if match:
                names.append(match.group(1))
    if not names:
        sys.exit(f"coverage: no cover points found in {path}")
    return names


def has_blocks(unit):
    """Whether a unit's sources hold procedural blocks, which carry line points."""
    sources = glob.glob(f"rtl/{unit}.v") + glob.glob(f"rtl/{unit}_*.v")
    if not sources:
        sys.exit(f"coverage: no sources of unit {unit} in rtl/")
    for source in sources:
        with open(source, encoding="utf-8") as text:
            if re.search(r"\balways\b", text.read()):
                return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("exclusions")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--missed", help="file for the list of missed points")
    parser.add_argument("--known-short", required=True, help="figures known to fall short")
    parser.add_argument("--plan", default="doc/testplan.rst", help="test plan with the cover points")
    args = parser.parse_args()

    points = read_points(args.data)
    rows = read_exclusions(args.exclusions)
    known = read_known_short(args.known_short)
    planned = plan_cover_points(args.plan)
    used = set()
    totals = defaultdict(lambda: [0, 0])
    missed = defaultdict(list)
    user_points = []
    # A source line counts as hit only when every line point over it was hit
    lines = {}
    for (kind, module, file, line, column, comment, span), count in sorted(points.items()):
        if kind == "user":
            user_points.append((module, file, line, comment, count))
            continue
        if kind not in KINDS or not file.startswith("rtl/"):
            continue
        unit = unit_of(module)
        if unit is None:
            if excluded(rows, kind, file, line):
                continue
            sys.exit(f"coverage: module {module} of {file} belongs to no unit")
        if kind == "line":
            for number in span_lines(line, span):
                lines[(unit, file, number)] = lines.get((unit, file, number), True) and count > 0
            continue
        if excluded(rows, kind, file, line):
            continue
        for name in (unit, "total"):
            totals[(name, kind)][1] += 1
            totals[(name, kind)][0] += count > 0
        if not count:
            missed[unit].append(f"branch {file}:{line} {comment}")
    for (unit, file, number), hit in sorted(lines.items()):
        if excluded(rows, "line", file, number):
            continue
        for name in (unit, "total"):
            totals[(name, "line")][1] += 1
            totals[(name, "line")][0] += hit
        if not hit:
            missed[unit].append(f"line   {file}:{number}")

    failed = False
    print(f"{'unit':16} {'lines':>18} {'branches':>18} {'missed lines':>13}")
    for unit in UNITS + LEAVES + ["total"]:
        cells = []
        for kind in KINDS:
            hit, total = totals[(unit, kind)]
            cells.append(f"{hit}/{total} {percent(hit, total):5.1f}%" if total else "none")
        hit, total = totals[(unit, "line")]
        print(f"{unit:16} {cells[0]:>18} {cells[1]:>18} {total - hit:>13}")
    def short(figure, text):
        nonlocal failed
        if figure in known:
            used.add(figure)
            print(f"known shortfall: {text} ({known[figure]})")
        else:
            print(f"coverage: {text}")
            failed = True

    for kind in KINDS:
        hit, total = totals[("total", kind)]
        if total == 0:
            print(f"coverage: no {kind} points in the RTL")
            failed = True
        elif percent(hit, total) < args.target:
            figure = {"line": "lines", "branch": "branches"}[kind]
            short(figure, f"{figure} {percent(hit, total):.1f}%, below the target of {args.target:.0f}%")

    # A unit of continuous assignments alone has no points
    for unit in UNITS + LEAVES:
        if totals[(unit, "line")][1] == 0 and has_blocks(unit):
            print(f"coverage: unit {unit} has no line points, so it never ran")
            failed = True

    # Cover points by name, summed over instances. Those of the test plan
    # must be hit, others are only listed.
    counts = defaultdict(int)
    for module, file, line, comment, count in user_points:
        counts[comment] += count
    hit_points = sum(1 for name in planned if counts.get(name, 0))
    print(f"cover points of the test plan: {hit_points} of {len(planned)} hit")
    for name in planned:
        if name not in counts:
            print(f"coverage: cover point {name} of the test plan is not in the coverage data")
            failed = True
            used.add(name)
            continue
        print(f"  {name:36} {counts[name]}")
        if counts[name] == 0:
            short(name, f"cover point {name} never hit")
    for name in sorted(set(counts) - set(planned)):
        print(f"  {name:36} {counts[name]} (not in the test plan)")

    for row in rows:
        print(f"excluded {row['matched']:5} points: {row['pattern']} {row['span'] or 'all lines'} "
              f"({row['kind']}), {row['reason']}")
        if row["matched"] == 0:
            print(f"coverage: exclusion row {row['row']} matches nothing")
            failed = True

    for figure in known:
        if figure not in used:
            print(f"coverage: {figure} is listed as a known shortfall but is not short")
            failed = True

    if args.missed:
        with open(args.missed, "w", encoding="utf-8") as report:
            for unit in UNITS + LEAVES:
                for text in missed[unit]:
                    report.write(f"{unit:16} {text}\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
