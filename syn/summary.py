#!/usr/bin/env python3

import argparse
import re
import sys

CLOCK_PERIOD_PS = 1667
CELL_TO_MACRO_LIMIT = 0.20

LINE_FORMS = {
    "AREA": [
        ("macro", re.compile(r"macro (\d+) (\d+\.\d+)$")),
        ("cell", re.compile(r"cell (\d+) (\d+\.\d+)$")),
        ("macro_type", re.compile(r"macro_type (\S+) (\d+)$")),
    ],
    "SLACK": [
        ("worst", re.compile(r"worst (-?\d+\.\d+)$")),
        ("tns", re.compile(r"tns (-?\d+\.\d+)$")),
    ],
    "GROUPS": [
        ("group", re.compile(r"group (reg2reg|in2reg|reg2out|in2out) (none|-?\d+\.\d+)$")),
    ],
    "PATHS": [
        ("path", re.compile(r"path (-?\d+\.\d+) (\d+) (\S+) (\S+)$")),
    ],
}
GROUPS = ["reg2reg", "in2reg", "reg2out", "in2out"]
SECTIONS = ["AREA", "SLACK", "PATHS", "GROUPS", "END"]


def family(name):
    """Name of a register or port with its bit indices and cell suffix removed."""
    name = re.sub(r"\$_[A-Z0-9_]+_", "", name)
    return re.sub(r"\[\d+\]", "[*]", name)


def unit_of(name):
    """Instance of the top that holds a pin, as a family, or "port" for a top port."""
    parts = re.split(r"[./]", name.replace("\\", ""))
    for index, part in enumerate(parts[:-1]):
        if part.startswith("u_"):
            return re.sub(r"\[\d+\]", "[*]", ".".join(parts[:index + 1]))
    return "port" if len(parts) == 1 else "top"


def between_units(report):
    """Worst path for each pair of units that a path crosses."""
    pairs = {}
    for slack, levels, start, end in report["path"]:
        pair = (unit_of(start), unit_of(end))
        if pair[0] != pair[1]:
            pairs.setdefault(pair, (float(slack), int(levels), start, end))
    return pairs


class ReportError(Exception):
    pass


def parse(path):
    try:
        with open(path, encoding="utf-8") as report:
            lines = [line.rstrip("\n") for line in report]
    except OSError as error:
        raise ReportError(f"{path}: {error.strerror}") from error

    found = {"macro_type": [], "group": [], "path": []}
    seen = []
    section = None
    for number, line in enumerate(lines, 1):
        if line in SECTIONS:
            seen.append(line)
            section = line
            continue
        forms = LINE_FORMS.get(section, [])
        for key, form in forms:
            match = form.match(line)
            if match:
                if key in ("macro_type", "group", "path"):
                    found[key].append(match.groups())
                else:
                    found[key] = match.groups()
                break
        else:
            raise ReportError(f"{path}:{number}: line does not parse: {line!r}")

    if seen != SECTIONS:
        raise ReportError(f"{path}: sections {seen}, expected {SECTIONS}")
    groups = [name for name, _ in found["group"]]
    if sorted(groups) != sorted(GROUPS):
        raise ReportError(f"{path}: path groups {groups}, expected {GROUPS}")
    for key in ("macro", "cell", "worst", "tns"):
        if key not in found:
            raise ReportError(f"{path}: no '{key}' line")
    return found


SIGNOFF_FORMS = [
    ("cell", re.compile(r"cell (\d+) (\d+\.\d+)$")),
    ("macro", re.compile(r"macro (\d+) (\d+\.\d+)$")),
    ("die", re.compile(r"die (\d+\.\d+) (\d+\.\d+)$")),
    ("setup", re.compile(r"setup (WC|BC) (-?\d+\.\d+)$")),
    ("hold", re.compile(r"hold (WC|BC) (-?\d+\.\d+)$")),
    ("recovery", re.compile(r"recovery (WC|BC) (-?\d+\.\d+)$")),
    ("removal", re.compile(r"removal (WC|BC) (-?\d+\.\d+)$")),
    ("unrouted", re.compile(r"unrouted (\d+)$")),
    ("drc", re.compile(r"drc (\d+)$")),
]
SLACK_KEYS = ["setup WC", "hold WC", "setup BC", "hold BC",
              "recovery WC", "removal WC", "recovery BC", "removal BC"]
SIGNOFF_KEYS = ["cell", "macro", "die"] + SLACK_KEYS + ["unrouted", "drc"]


def parse_signoff(path):
    """Figures of one routed layout by key, such as "setup WC" or "drc"."""
    try:
        with open(path, encoding="utf-8") as report:
            lines = [line.rstrip("\n") for line in report]
    except OSError as error:
        raise ReportError(f"{path}: {error.strerror}") from error
    if len(lines) < 2 or lines[0] != "SIGNOFF" or lines[-1] != "END":
        raise ReportError(f"{path}: no SIGNOFF ... END block")

    found = {}
    for number, line in enumerate(lines[1:-1], 2):
        for key, form in SIGNOFF_FORMS:
            match = form.match(line)
            if match:
                values = match.groups()
                if key in ("setup", "hold", "recovery", "removal"):
                    found[f"{key} {values[0]}"] = float(values[1])
                else:
                    found[key] = tuple(float(value) for value in values)
                break
        else:
            raise ReportError(f"{path}:{number}: line does not parse: {line!r}")
    missing = [key for key in SIGNOFF_KEYS if key not in found]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return found


def signoff(items):
    """Check routed layouts: every net routed, no DRC, no negative slack."""
    reports = {}
    errors = []
    for item in items:
        unit, _, path = item.partition("=")
        if not path:
            print(f"bad argument {item!r}, expected UNIT=REPORT", file=sys.stderr)
            return 1
        try:
            reports[unit] = parse_signoff(path)
        except ReportError as error:
            errors.append(f"error: {unit}: {error}")

    print(f"{'block':<12} {'cells':>7} {'cell um2':>9} {'macros':>6} {'die um':>13} "
          f"{'setup WC':>9} {'hold WC':>8} {'setup BC':>9} {'hold BC':>8} "
          f"{'rec WC':>7} {'rem WC':>7} {'rec BC':>7} {'rem BC':>7} "
          f"{'unrouted':>8} {'drc':>5}")
    failed = []
    for unit, found in reports.items():
        cells, cell_area = found["cell"]
        die = f"{found['die'][0]:.1f}x{found['die'][1]:.1f}"
        slack = [found[key] for key in SLACK_KEYS]
        unrouted, drc = int(found["unrouted"][0]), int(found["drc"][0])
        print(f"{unit:<12} {int(cells):>7} {cell_area:>9.0f} {int(found['macro'][0]):>6} "
              f"{die:>13} {slack[0]:>9.1f} {slack[1]:>8.1f} {slack[2]:>9.1f} {slack[3]:>8.1f} "
              f"{slack[4]:>7.1f} {slack[5]:>7.1f} {slack[6]:>7.1f} {slack[7]:>7.1f} "
              f"{unrouted:>8} {drc:>5}")
        for key in SLACK_KEYS:
            if found[key] < 0:
                failed.append(f"{unit}: {key} slack {found[key]:.1f} ps")
        if unrouted:
            failed.append(f"{unit}: {unrouted} nets not routed")
        if drc:
            failed.append(f"{unit}: {drc} router DRC violations")

    sys.stdout.flush()
    for line in failed:
        print(f"missed: {line}", file=sys.stderr)
    for line in errors:
        print(line, file=sys.stderr)
    if errors:
        return 1
    return 2 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--area", help="unit held to the cell-to-macro area limit")
    parser.add_argument("--between", action="append",
                        help="unit whose worst paths between its own units are listed")
    parser.add_argument("--signoff", action="store_true",
                        help="the reports are sign-off reports of routed layouts")
    parser.add_argument("reports", nargs="*", metavar="UNIT=REPORT")
    args = parser.parse_args()

    if not args.reports:
        parser.error("no reports given")
    if args.signoff:
        return signoff(args.reports)

    missed = []
    print(f"{'unit':<10} {'cells':>8} {'cell um2':>10} {'macros':>6} "
          f"{'macro um2':>11} {'WNS ps':>8} {'TNS ps':>11} {'reg2reg':>8}")
    results = {}
    for item in args.reports:
        unit, _, path = item.partition("=")
        if not path:
            print(f"bad argument {item!r}, expected UNIT=REPORT", file=sys.stderr)
            return 1
        try:
            report = parse(path)
        except ReportError as error:
            print(f"error: {error}", file=sys.stderr)
            return 1
        results[unit] = report
        cells, cell_area = int(report["cell"][0]), float(report["cell"][1])
        macros, macro_area = int(report["macro"][0]), float(report["macro"][1])
        worst, tns = float(report["worst"][0]), float(report["tns"][0])
        reg2reg = dict(report["group"])["reg2reg"]
        print(f"{unit:<10} {cells:>8} {cell_area:>10.0f} {macros:>6} "
              f"{macro_area:>11.0f} {worst:>8.1f} {tns:>11.1f} {reg2reg:>8}")
        if worst < 0:
            missed.append(f"{unit}: setup slack {worst:.1f} ps at {CLOCK_PERIOD_PS} ps")

    for unit, report in results.items():
        print(f"\nworst setup paths of {unit} (WC)")
        for name, slack in report["group"]:
            print(f"  {name:<8} {slack}")
        families = {}
        for slack, levels, start, end in report["path"]:
            families.setdefault((family(start), family(end)), (slack, levels))
        for (start, end), (slack, levels) in list(families.items())[:12]:
            print(f"  {float(slack):>8.1f} {int(levels):>3} levels  {start}  ->  {end}")

    for unit in args.between or []:
        if unit not in results:
            print(f"error: no report for {unit}", file=sys.stderr)
            return 1
        pairs = between_units(results[unit])
        print(f"\nworst setup path between units of {unit} (WC)")
        for (start_unit, end_unit), (slack, levels, start, end) in pairs.items():
            print(f"  {slack:>8.1f} {levels:>3} levels  {start_unit} -> {end_unit}")
            print(f"  {'':>19}{family(start)}  ->  {family(end)}")

    if args.area:
        if args.area not in results:
            print(f"error: no report for {args.area}", file=sys.stderr)
            return 1
        report = results[args.area]
        cell_area, macro_area = float(report["cell"][1]), float(report["macro"][1])
        if macro_area <= 0:
            print(f"error: {args.area} has no macro area", file=sys.stderr)
            return 1
        ratio = cell_area / macro_area
        print(f"\n{args.area}: cell area {cell_area:.0f} um2, macro area {macro_area:.0f} um2, "
              f"ratio {100 * ratio:.1f}% (limit {100 * CELL_TO_MACRO_LIMIT:.0f}%)")
        if ratio > CELL_TO_MACRO_LIMIT:
            missed.append(f"{args.area}: cell area {100 * ratio:.1f}% of macro area")

    sys.stdout.flush()
    for line in missed:
        print(f"missed: {line}", file=sys.stderr)
    return 2 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
