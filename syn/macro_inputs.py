#!/usr/bin/env python3

import argparse
import sys


def parse(path):
    rows, errors, counts, ended = [], [], {}, False
    with open(path, encoding="utf-8") as report:
        for number, line in enumerate(report, 1):
            fields = line.split()
            if not fields:
                continue
            if ended:
                raise ValueError(f"{path}:{number}: text after END")
            if fields[0] == "ram" and len(fields) >= 7:
                rows.append((fields[1], fields[2], int(fields[3]), int(fields[4]), fields[5],
                             " ".join(fields[6:])))
            elif fields[0] == "error":
                errors.append(" ".join(fields[1:]))
            elif fields[0] in ("macros", "violations") and len(fields) == 2:
                counts[fields[0]] = int(fields[1])
            elif fields == ["END"]:
                ended = True
            else:
                raise ValueError(f"{path}:{number}: unparsed line: {line.rstrip()}")
    if not ended or set(counts) != {"macros", "violations"}:
        raise ValueError(f"{path}: report is cut short")
    if counts["violations"] != len(rows) + len(errors):
        raise ValueError(f"{path}: {counts['violations']} violations counted, {len(rows) + len(errors)} listed")
    return counts["macros"], rows, errors


def main():
    parser = argparse.ArgumentParser(description="Fails on a macro input pin not driven by a register.")
    parser.add_argument("reports", nargs="+", metavar="NAME=REPORT")
    args = parser.parse_args()

    failed = False
    for item in args.reports:
        name, _, path = item.partition("=")
        try:
            macros, rows, errors = parse(path)
        except (OSError, ValueError) as error:
            print(f"{name}: {error}")
            failed = True
            continue
        if not rows and not errors:
            print(f"{name}: {macros} macros, every input pin driven by a register")
            continue
        failed = True
        print(f"{name}: {macros} macros, {len(rows) + len(errors)} pin groups not driven by a register")
        for error in errors:
            print(f"  {error}")
        for ram, pin, count, bits, kind, driver in rows:
            print(f"  {ram} {pin}: {bits} pins of {count} macros driven by {kind} {driver}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
