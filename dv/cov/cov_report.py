#!/usr/bin/env python3
"""Reports line, branch and cover-point coverage of a merged Verilator coverage file."""

import argparse
import collections
import fnmatch
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TARGET = 90.0
ENTRY = re.compile(r"^C '(.*)' (\d+)$")
FIELD = re.compile("\x01([^\x02]+)\x02([^\x01]*)")
LABEL = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b")
MODULE = re.compile(r"^module\s+(\w+)")
PROCESS = re.compile(r"^\s*(always|always_ff|always_comb|always_latch)\b", re.MULTILINE)
COVERGROUP = re.compile(r"^\s*covergroup\s+(\w+)")
COVERPOINT = re.compile(r"^\s*(\w+)\s*:\s*coverpoint\b.*\{\s*bins\s+(\w+)\s*\[\]\s*=\s*\{\[\s*(\d+)\s*:\s*"
                        r"(\w+)\s*-\s*1\s*\]\}")
KNOWN_CONSTANTS = {"BlockSamples": 256}


class Failure(Exception):
    pass


def read_points(path):
    points = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if number == 1 and line.startswith("# SystemC::Coverage"):
            continue
        match = ENTRY.match(line)
        if not match:
            raise Failure(f"{path}:{number}: line not understood")
        fields = dict(FIELD.findall(match.group(1)))
        fields["count"] = int(match.group(2))
        points.append(fields)
    if not points:
        raise Failure(f"{path}: no coverage points")
    return points


def span(point):
    lines = set()
    text = point.get("S", point.get("l", ""))
    for part in text.split(","):
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


def unit_of(path):
    parts = pathlib.PurePosixPath(path).parts
    if parts[0] != "rtl":
        return None
    return parts[1] if len(parts) > 2 else "top"


def read_exclusions(path):
    rules = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ")]
        if len(fields) != 4 or fields[1] not in ("line", "branch", "both") or not fields[3]:
            raise Failure(f"{path}:{number}: expected 'file glob | line, branch or both | "
                          "source regex | reason'")
        rules.append({"glob": fields[0], "kind": fields[1], "regex": re.compile(fields[2]),
                      "reason": fields[3], "where": f"{path.name}:{number}", "used": 0})
    return rules


def read_shortfalls(path):
    listed = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = line.split(None, 1)
        if len(fields) != 2:
            raise Failure(f"{path}:{number}: expected 'name reason'")
        listed[fields[0]] = fields[1].strip()
    return listed


def planned_points():
    """Cover points and covergroup bins declared in the checkers, in file order."""
    planned = []
    for source in sorted((ROOT / "dv/cov").glob("hwk_cov_*.sv")):
        module = None
        group = None
        for line in source.read_text().splitlines():
            found = MODULE.match(line)
            if found:
                module = found.group(1)
            found = COVERGROUP.match(line)
            if found:
                group = found.group(1)
            found = LABEL.match(line)
            if found:
                planned.append((f"{module}.{found.group(1)}", [("user", module, found.group(1))]))
            found = COVERPOINT.match(line)
            if found:
                point, bins, first, last = found.groups()
                top = KNOWN_CONSTANTS.get(last)
                if top is None:
                    raise Failure(f"{source.name}: bin range bound {last} not known")
                keys = [("covergroup", group, f"{group}.{point}.{bins}[{value}]")
                        for value in range(int(first), top)]
                planned.append((f"{module}.{group}.{point}", keys))
    return planned


def ranges(values):
    spans = []
    for value in values:
        if spans and spans[-1][1] == value - 1:
            spans[-1][1] = value
        else:
            spans.append([value, value])
    return ", ".join(str(a) if a == b else f"{a} to {b}" for a, b in spans)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", type=pathlib.Path)
    parser.add_argument("--exclusions", type=pathlib.Path, default=ROOT / "dv/cov/exclusions.txt")
    parser.add_argument("--shortfalls", type=pathlib.Path, default=ROOT / "dv/cov/shortfalls.txt")
    parser.add_argument("--missed", type=pathlib.Path, required=True)
    options = parser.parse_args()

    if not options.data.exists() or options.data.stat().st_size == 0:
        raise Failure(f"missing or empty coverage file {options.data}")
    points = read_points(options.data)
    rules = read_exclusions(options.exclusions)
    listed = read_shortfalls(options.shortfalls)
    sources = {}

    def source_line(path, number):
        if path not in sources:
            full = ROOT / path
            if not full.exists():
                raise Failure(f"coverage names {path}, which is not in the tree")
            sources[path] = full.read_text().splitlines()
        text = sources[path]
        return text[number - 1] if 0 < number <= len(text) else ""

    def excluded(path, number, kind):
        for rule in rules:
            if rule["kind"] not in (kind, "both") or not fnmatch.fnmatch(path, rule["glob"]):
                continue
            if rule["regex"].search(source_line(path, number)):
                rule["used"] += 1
                return True
        return False

    # design lines and branches, merged over instances and runs
    line_hits = collections.defaultdict(int)
    branch_hits = collections.defaultdict(int)
    user_hits = collections.defaultdict(int)
    for point in points:
        kind = point.get("t")
        path = point.get("f", "")
        if kind in ("user", "covergroup"):
            if kind == "user":
                module = point["page"].split("/", 1)[1]
                user_hits[("user", module, point.get("o", ""))] += point["count"]
            else:
                group = point["page"].split("/", 1)[1]
                user_hits[("covergroup", group, point["h"])] += point["count"]
            continue
        unit = unit_of(path)
        if unit is None:
            continue
        if kind == "line":
            for number in span(point):
                line_hits[(unit, path, number)] += point["count"]
            if point.get("o", "").startswith("case"):
                key = (unit, path, point["l"], point["n"], point["o"])
                branch_hits[key] += point["count"]
        elif kind == "branch":
            key = (unit, path, point["l"], point["n"], point["o"])
            branch_hits[key] += point["count"]
        elif kind is not None:
            raise Failure(f"coverage point of unknown type {kind} in {path}")

    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = collections.defaultdict(list)
    for (unit, path, number), count in line_hits.items():
        if excluded(path, number, "line"):
            continue
        totals[unit][0] += 1
        totals[unit][1] += count > 0
        if count == 0:
            missed[unit].append(f"{path}:{number} line")
    for (unit, path, number, _, comment), count in branch_hits.items():
        if excluded(path, int(number), "branch"):
            continue
        totals[unit][2] += 1
        totals[unit][3] += count > 0
        if count == 0:
            missed[unit].append(f"{path}:{number} {comment.split('S')[0]}")

    # every design unit must have been measured
    units = sorted(p.name for p in (ROOT / "rtl").iterdir()
                   if p.is_dir() and any(p.glob("*.sv")) and p.name not in ("pkg", "common", "top"))
    units += ["common", "top"]
    problems = []
    for unit in units:
        if unit not in totals:
            problems.append(f"unit {unit} has no coverage points")

    # a file left out of every bench's instrumentation would drop out of the totals unseen
    measured = {path for (_, path, _) in line_hits}
    for source in sorted((ROOT / "rtl").rglob("*.sv")):
        path = source.relative_to(ROOT).as_posix()
        if path not in measured and PROCESS.search(source.read_text()):
            problems.append(f"{path} has processes and no line points in any run")

    # a unit without branches (rtl/top is wiring and one process) meets the branch target
    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print("Line and branch coverage of the RTL (target 90% of each)")
    print()
    print(f"{'unit':<10} {'lines':>13} {'line %':>7} {'branches':>13} {'branch %':>8}  result")
    whole = [0, 0, 0, 0]
    for unit in sorted(totals):
        lines, lines_hit, branches, branches_hit = totals[unit]
        for k in range(4):
            whole[k] += totals[unit][k]
        line_pct = percent(lines_hit, lines)
        branch_pct = percent(branches_hit, branches)
        result = "met"
        for name, value in (("lines", line_pct), ("branches", branch_pct)):
            if value >= TARGET:
                continue
            if f"{unit}.{name}" in listed:
                result = "below, listed"
            else:
                result = "below"
                problems.append(f"{unit}: {name} at {value:.1f}%, below {TARGET:.0f}% and not in "
                                f"{options.shortfalls.name}")
        print(f"{unit:<10} {lines_hit:>6}/{lines:<6} {line_pct:>6.1f}% {branches_hit:>6}/{branches:<6} "
              f"{branch_pct:>7.1f}%  {result}")
    whole_result = "met"
    whole_pct = (("lines", percent(whole[1], whole[0])), ("branches", percent(whole[3], whole[2])))
    for name, value in whole_pct:
        if value < TARGET:
            whole_result = "below"
            problems.append(f"whole RTL: {name} at {value:.1f}%, below {TARGET:.0f}%")
    print(f"{'all':<10} {whole[1]:>6}/{whole[0]:<6} {percent(whole[1], whole[0]):>6.1f}% "
          f"{whole[3]:>6}/{whole[2]:<6} {percent(whole[3], whole[2]):>7.1f}%  {whole_result}")
    print()

    print("Exclusions")
    for rule in rules:
        print(f"  {rule['where']}: {rule['glob']} {rule['kind']} /{rule['regex'].pattern}/, "
              f"{rule['used']} points: {rule['reason']}")
        if rule["used"] == 0:
            problems.append(f"exclusion {rule['where']} matches nothing")
    print()

    print("Cover points of the test plan")
    planned = planned_points()
    hit = 0
    for name, keys in planned:
        counts = [user_hits.get(key) for key in keys]
        if None in counts:
            state = "not elaborated"
        elif len(keys) == 1 and counts[0] > 0:
            state = f"hit {counts[0]}"
        elif min(counts) > 0:
            state = f"hit, all {len(keys)} bins"
        elif len(keys) == 1:
            state = "not hit"
        else:
            empty = [index for index, count in enumerate(counts) if count == 0]
            state = f"{len(keys) - len(empty)} of {len(keys)} bins hit, not {ranges(empty)}"
        if state.startswith("hit"):
            hit += 1
        else:
            if name in listed:
                state += f", listed: {listed[name]}"
            else:
                problems.append(f"cover point {name} {state} and not in {options.shortfalls.name}")
        print(f"  {name:<58} {state}")
    print(f"  {hit} of {len(planned)} cover points hit")
    print()

    design_points = [(key, count) for key, count in user_hits.items()
                     if key[0] == "user" and not key[1].startswith("hwk_cov_")]
    design_hit = sum(1 for _, count in design_points if count > 0)
    print(f"Design cover points (HWK_COVER): {design_hit} of {len(design_points)} hit")
    for (_, module, label), count in sorted(design_points):
        if count == 0:
            print(f"  not hit: {module}.{label}")
    print()

    stale = [name for name in listed
             if not re.match(r"^\w+\.(lines|branches)$", name) and name not in dict(planned)]
    for name in stale:
        problems.append(f"{options.shortfalls.name} lists {name}, which is no cover point")

    with options.missed.open("w") as out:
        for unit in sorted(missed):
            for entry in sorted(missed[unit]):
                out.write(f"{unit} {entry}\n")
    print(f"Lines and branches not hit are listed in {options.missed}")
    print()

    if problems:
        print("coverage check failed:")
        for problem in problems:
            print(f"  {problem}")
        return 1
    print("coverage check passed")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Failure as failure:
        print(f"coverage check failed: {failure}")
        sys.exit(1)
