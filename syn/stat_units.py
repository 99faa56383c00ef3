#!/usr/bin/env python3

import argparse
import collections
import re
import sys

SECTION = re.compile(r"^=== (.+) ===$", re.MULTILINE)
CELL_LINE = re.compile(r"^\s+(\d+)\s+\d[-+.0-9E]*\s+(\S+)$")
FLOP = re.compile(r"DFF|DHL|DLL")


def module_counts(body):
    """Cells, flops and macros of one module, without its submodules."""
    cells = flops = macros = 0
    for line in body.splitlines():
        match = CELL_LINE.match(line)
        if not match:
            continue
        count, name = int(match.group(1)), match.group(2)
        if name in ("cells", "submodules") or name.startswith("mxl_") or "$" in name:
            continue
        if name.startswith("fake"):
            macros += count
        else:
            cells += count
            if FLOP.search(name):
                flops += count
    return cells, flops, macros


def unit_of(module, depth):
    """Instance path of a uniquified module, cut to depth levels, indices as [*]."""
    path = module.split("$", 1)[1] if "$" in module else module
    levels = re.sub(r"\[\d+\]", "[*]", path).split(".")
    return ".".join(levels[:depth])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("stat", help="synth_stat.txt of a hierarchical run")
    parser.add_argument("--depth", type=int, default=3, help="instance levels kept")
    args = parser.parse_args()

    try:
        with open(args.stat, encoding="utf-8") as report:
            text = report.read()
    except OSError as error:
        sys.exit(f"{args.stat}: {error.strerror}")

    parts = SECTION.split(text)
    names = [name for name in parts[1::2] if name != "design hierarchy"]
    if len(names) < 2:
        sys.exit(f"{args.stat}: no module sections; run with SYNTH_HIERARCHICAL=1")

    units = collections.defaultdict(lambda: [0, 0, 0])
    for name, body in zip(parts[1::2], parts[2::2]):
        if name == "design hierarchy":
            continue
        counts = module_counts(body)
        total = units[unit_of(name, args.depth)]
        for index, value in enumerate(counts):
            total[index] += value

    print(f"{'cells':>8} {'flops':>7} {'macros':>6}  unit")
    grand = [0, 0, 0]
    for unit, (cells, flops, macros) in sorted(units.items(), key=lambda item: -item[1][0]):
        print(f"{cells:8d} {flops:7d} {macros:6d}  {unit}")
        grand = [grand[0] + cells, grand[1] + flops, grand[2] + macros]
    print(f"{grand[0]:8d} {grand[1]:7d} {grand[2]:6d}  total")


if __name__ == "__main__":
    main()
