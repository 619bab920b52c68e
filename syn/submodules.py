#!/usr/bin/env python3
"""Cells, flops and area of each submodule of a unit, synthesized by yosys with
the unit's own children kept as modules and everything below them flattened,
mapped to the ASAP7 slow-corner cells as syn/parts_fft.sh maps the fft parts.

usage: syn/submodules.py [--reuse] name [name ...]   (from the repository root)
A name is a unit (hwk_<name>_top) or a cut part (hwk_<name>), as for make synth.
--reuse prints the tables again from the statistics of an earlier run
"""

import gzip
import json
import os
import re
import subprocess
import sys
from collections import Counter
from pathlib import Path

COMB_LIBS = ["AO_RVT_SS_nldm_211120", "INVBUF_RVT_SS_nldm_220122", "OA_RVT_SS_nldm_211120",
             "SIMPLE_RVT_SS_nldm_211120"]
SEQ_LIB = "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
FLOP = re.compile(r"^(ASYNC_DFF|DFF|SDF)")
LATCH = re.compile(r"^(DHL|DLL)")
READ = "read_slang -D SYNTHESIS -f rtl/hwk_top.f syn/fakeram_blackbox.sv --top {top} --keep-hierarchy"


def fail(message):
    print(message, file=sys.stderr)
    sys.exit(1)


def yosys(script, log):
    env = dict(os.environ, HWK_ROOT=os.getcwd())
    result = subprocess.run(["yosys", "-q", "-l", str(log), "-p", script], env=env)
    if result.returncode != 0:
        fail(f"yosys failed, see {log}")


def libraries(out):
    lib_dir = Path(os.environ.get("FLOW_HOME") or fail("FLOW_HOME is not set"))
    lib_dir = lib_dir / "platforms/asap7/lib/NLDM"
    (out / "lib").mkdir(parents=True, exist_ok=True)
    paths = []
    for name in COMB_LIBS:
        path = out / "lib" / f"{name}.lib"
        if not path.exists():
            with gzip.open(lib_dir / f"asap7sc7p5t_{name}.lib.gz", "rb") as packed:
                path.write_bytes(packed.read())
        paths.append(path)
    seq = lib_dir / SEQ_LIB
    if not seq.exists():
        fail(f"missing {seq}")
    return paths, seq


def read_json(path):
    text = path.read_text()
    start = text.find("{")
    if start < 0:
        fail(f"no statistics in {path}")
    return json.loads(text[start:])


def children(top, out):
    # module types placed directly in the top, with their counts
    stat = out / f"{top}_children.json"
    yosys(f"{READ.format(top=top)}; hierarchy -check -top {top}; tee -q -o {stat} stat -json {top}",
          out / f"{top}_children.log")
    modules = read_json(stat)["modules"]
    counts = {}
    for name, cells in modules[f"\\{top}"]["num_cells_by_type"].items():
        if not name.startswith("$"):
            counts[name.lstrip("\\")] = cells
    return counts


def synthesize(top, kept, out, comb, seq):
    libs = " ".join(f"-liberty {path}" for path in comb + [seq])
    keep = " ".join(kept)
    stat = out / f"{top}.json"
    script = f"""{READ.format(top=top)}
        hierarchy -check -top {top}
        {f'setattr -mod -set keep_hierarchy 1 {keep}' if keep else ''}
        synth -top {top} -flatten
        dfflibmap -liberty {seq}
        abc -D 1876 {libs} -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*
        opt_clean
        tee -q -o {stat} stat -json {libs}"""
    yosys(script.replace("\n", ";"), out / f"{top}.log")
    return read_json(stat)["modules"]


def figures(module):
    types = Counter({name.lstrip("\\"): count for name, count in module["num_cells_by_type"].items()})
    cells = sum(count for name, count in types.items() if not name.startswith("fake"))
    flops = sum(count for name, count in types.items() if FLOP.match(name))
    latches = sum(count for name, count in types.items() if LATCH.match(name))
    macros = sum(count for name, count in types.items() if name.startswith("fake"))
    return cells, flops, latches, macros, float(module.get("area", 0.0))


def report(unit, out, reuse):
    # a unit's top, or a cut part named as make synth names it
    top = f"hwk_{unit}_top" if list(Path("rtl").glob(f"*/hwk_{unit}_top.sv")) else f"hwk_{unit}"
    comb, seq = libraries(out)
    if reuse:
        kept = {name.lstrip("\\"): count for name, count in
                read_json(out / f"{top}_children.json")["modules"][f"\\{top}"]
                ["num_cells_by_type"].items() if not name.startswith("$")}
    else:
        kept = children(top, out)
    macros = [name for name in kept if name.startswith("fake")]
    if reuse:
        modules = read_json(out / f"{top}.json")["modules"]
    else:
        modules = synthesize(top, [name for name in kept if name not in macros], out, comb, seq)
    rows = []
    total = [0, 0, 0, 0, 0.0]
    for name in [top] + sorted(kept):
        count = 1 if name == top else kept[name]
        if name in macros:
            row = (0, 0, 0, count, 0.0)
        else:
            module = modules.get(f"\\{name}")
            if module is None:
                fail(f"no statistics for {name}")
            cells, flops, latches, own_macros, area = figures(module)
            # the kept children appear as cells of the top, and their area in the top's
            if name == top:
                cells -= sum(count for kid, count in kept.items() if kid not in macros)
                area -= sum(float(modules[f"\\{kid}"].get("area", 0.0)) * count
                            for kid, count in kept.items() if kid not in macros)
            row = (cells * count, flops * count, latches * count, own_macros * count, area * count)
        row = row[:4] + (0.0 if abs(row[4]) < 0.05 else row[4],)
        total = [a + b for a, b in zip(total, row)]
        # a module that slang made for one instance carries the instance path
        short, _, place = name.partition("$")
        if place:
            short = f"{short} ({place.split('.', 1)[-1]})"
        label = "(own logic)" if name == top else (f"{short} x{count}" if count > 1 else short)
        rows.append((label,) + row)
    if total[2]:
        fail(f"{top}: {total[2]} latches")
    lines = [f"{top}"]
    for label, cells, flops, _, macros_used, area in rows:
        lines.append(f"  {label:40s} {cells:8d} cells {flops:7d} flops {area:11.1f} um2"
                     f" {macros_used:3d} macros")
    lines.append(f"  {'total':40s} {total[0]:8d} cells {total[1]:7d} flops {total[4]:11.1f} um2"
                 f" {total[3]:3d} macros")
    text = "\n".join(lines)
    (out / f"{unit}.txt").write_text(text + "\n")
    print(text)


def main():
    reuse = "--reuse" in sys.argv[1:]
    units = [word for word in sys.argv[1:] if word != "--reuse"]
    if not units:
        fail(__doc__.strip())
    out = Path(os.environ.get("SUBMODULES_OUT", "build/submodules"))
    out.mkdir(parents=True, exist_ok=True)
    for unit in units:
        report(unit, out, reuse)


if __name__ == "__main__":
    main()
