#!/usr/bin/env python3
"""Draws one-line RTL faults and appends them to mutants.tsv.

Candidate lines are listed per unit, split into control and datapath lines,
and drawn with shuf from a fixed random source. Existing rows are kept.
"""
import argparse
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
HEADER = "id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\n"

OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("add_to_sub", r"(?<=\w|\)|\]) \+ (?=[\w(])", " - "),
    ("sub_to_add", r"(?<=\w|\)|\]) - (?=[\w(])", " + "),
    ("lt_to_le", r"(?<=\s)<(?=\s)", "<="),
    ("ge_to_gt", r"(?<=\s)>=(?=\s)", ">"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?=[\w(])", ""),
    ("drop_invert", r"~(?=[\w(])", ""),
]

CONTROL = re.compile(
    r"valid|ready|state|busy|pending|count|enable|halt|idle|full|empty|"
    r"if \(|case|st_|_st\b|done|start|stall|grant|req|ack|last|first|wrap")

SKIP = re.compile(r"^\s*(//|`|import|input|output|localparam|parameter|typedef|module|endmodule|assert|cover|\)|\()"
                  r"|HWK_ASSERT|HWK_COVER|\$error|\$display|\$fatal")


def candidates(unit):
    rows = []
    for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
        if path.name.endswith("_pkg.sv") or "_table" in path.name:
            continue
        depth = 0
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            # assertion macros may span lines; none of their lines is design logic
            if depth > 0 or re.search(r"`HWK_(ASSERT|COVER)", text):
                depth += text.count("(") - text.count(")")
                depth = max(depth, 0)
                continue
            if SKIP.search(text):
                continue
            body = text.split("//")[0]
            operators = [name for name, pattern, _ in OPERATORS if re.search(pattern, body)]
            if not operators:
                continue
            kind = "control" if CONTROL.search(body) else "data"
            rows.append((unit, path.relative_to(ROOT).as_posix(), number, kind, operators, text))
    return rows


def shuffled(items, seed):
    if not items:
        return []
    source = f"hawick-mutants-{seed}"
    joined = "\n".join(str(index) for index in range(len(items))) + "\n"
    out = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes {source})"], input=joined, capture_output=True,
        text=True, check=True)
    return [items[int(line)] for line in out.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="1")
    parser.add_argument("--tests", nargs="+", default=[],
                        help="file-or-unit=test pairs; a file stem wins over its unit")
    args = parser.parse_args()

    tests = dict(pair.split("=", 1) for pair in args.tests)
    existing = TABLE.read_text().splitlines()[1:] if TABLE.exists() else []
    taken = {(row.split("\t")[2], row.split("\t")[3]) for row in existing}
    next_id = len(existing) + 1

    pool = [row for unit in args.units for row in candidates(unit)]
    pool = [row for row in pool if (row[1], str(row[2])) not in taken]
    control = shuffled([row for row in pool if row[3] == "control"], args.seed + "c")
    data = shuffled([row for row in pool if row[3] == "data"], args.seed + "d")
    half = args.count // 2
    chosen = control[:half] + data[:args.count - half]

    lines = []
    for index, (unit, path, number, kind, operators, text) in enumerate(chosen):
        name = operators[index % len(operators)]
        pattern, replacement = next((p, r) for n, p, r in OPERATORS if n == name)
        new_text = re.sub(pattern, replacement, text, count=1)
        lines.append("\t".join([
            f"M{next_id:02d}", unit, path, str(number), kind, name, text.strip(), new_text.strip(),
            tests.get(pathlib.Path(path).stem, tests.get(unit, ""))]) + "\n")
        next_id += 1

    with TABLE.open("a" if existing else "w") as handle:
        if not existing:
            handle.write(HEADER)
        handle.writelines(lines)
    print(f"drew {len(lines)} rows into {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
