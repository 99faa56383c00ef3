#!/usr/bin/env python3

import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict

TARGET = 90.0
SEPARATOR = "__"


def fail(problems, text):
    problems.append(text)


def source_lines(text):
    lines = []
    for part in text.split(","):
        low, _, high = part.partition("-")
        lines.extend(range(int(low), int(high or low) + 1))
    return lines


def read_points(path, problems):
    points = []
    if not os.path.isfile(path):
        fail(problems, f"{path}: no merged data file")
        return points
    with open(path, encoding="utf-8", errors="replace") as handle:
        header = handle.readline().rstrip("\n")
        if header != "# SystemC::Coverage-3":
            fail(problems, f"{path}: unknown header '{header}'")
        for number, line in enumerate(handle, 2):
            match = re.fullmatch(r"C '(.*)' (\d+)", line.rstrip("\n"))
            if not match:
                fail(problems, f"{path}:{number}: line not parsed: {line.strip()[:80]}")
                continue
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            if "t" not in fields or "f" not in fields or "l" not in fields:
                fail(problems, f"{path}:{number}: point without type, file or line")
                continue
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def synthesis_off_lines(path):
    """Lines between `ifndef SYNTHESIS and its `endif, nesting counted."""
    lines = set()
    depth = 0
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            word = text.strip()
            if depth:
                lines.add(number)
                if re.match(r"`if(n?def)\b", word):
                    depth += 1
                elif word.startswith("`endif"):
                    depth -= 1
            elif re.match(r"`ifndef\s+SYNTHESIS\b", word):
                lines.add(number)
                depth = 1
    return lines


def procedural(path):
    with open(path, encoding="utf-8") as handle:
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", handle.read(), flags=re.S)
    return re.search(r"\b(always\w*|initial|function|task)\b", text) is not None


def read_exclusions(path, problems):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            if number == 1 or not text.strip():
                continue
            cells = text.rstrip("\n").split("\t")
            if len(cells) != 3 or not cells[2].strip():
                fail(problems, f"{path}:{number}: an exclusion needs a file, lines or construct, and a reason")
                continue
            rows.append({"row": number, "file": cells[0], "where": cells[1], "reason": cells[2], "points": 0})
    return rows


def excluded_lines(rows, files):
    table = defaultdict(dict)
    for row in rows:
        for name in files:
            if not fnmatch.fnmatch(name, row["file"]):
                continue
            if row["where"] == "ifndef SYNTHESIS":
                lines = synthesis_off_lines(name)
            else:
                lines = source_lines(row["where"])
            for line in lines:
                table[name].setdefault(line, row)
    return table


def user_label(point):
    # Verilator writes a double underscore of a label as ___05F
    label = point.get("o", "").replace("__05F", "_")
    return label if label.startswith("cp_") else None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def plan_points(path):
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    section = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n-{4,}\n|\Z)", text, re.S | re.M)
    if not section:
        return None
    return list(dict.fromkeys(re.findall(r"``(cp_\w+)``", section.group(1))))


def uncovered_runs(lines):
    runs = []
    for name, table in lines.items():
        start = previous = None
        for line in sorted(table):
            if table[line]:
                continue
            if start is not None and line == previous + 1:
                previous = line
                continue
            if start is not None:
                runs.append((previous - start + 1, name, start, previous))
            start = previous = line
        if start is not None:
            runs.append((previous - start + 1, name, start, previous))
    return sorted(runs, key=lambda run: (-run[0], run[1], run[2]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True)
    parser.add_argument("--dat-dir", required=True)
    parser.add_argument("--expect", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--top-only", default="",
                        help="files and cover points that only the top bench reaches, when it is not run")
    parser.add_argument("--layout-only", default="",
                        help="files that only the layout build elaborates, whose benches are not measured")
    args = parser.parse_args()
    problems = []
    out = []
    top_only = set(args.top_only.split())
    layout_only = set(args.layout_only.split())

    # RUNS
    expected = args.expect.split()
    missing = [name for name in expected if not os.path.isfile(os.path.join(args.dat_dir, name))]
    for name in missing:
        fail(problems, f"no coverage data from run {name}")

    # POINTS
    points = read_points(args.merged, problems)
    root = os.getcwd()
    lines = defaultdict(dict)
    branches = defaultdict(int)
    users = defaultdict(int)
    others = defaultdict(int)
    for point in points:
        name = point["f"]
        if os.path.isabs(name):
            name = os.path.relpath(name, root)
        kind = point["t"]
        if kind == "user":
            label = user_label(point)
            if label:
                users[label] += point["count"]
            else:
                others[(point["f"], point["l"], point.get("o", ""))] += point["count"]
            continue
        if kind == "covergroup":
            if point.get("cross") == "1":
                group, _, bin_name = point.get("h", "").partition(".")
                users[group + SEPARATOR + bin_name] += point["count"]
            continue
        if kind not in ("line", "branch"):
            fail(problems, f"unknown coverage type '{kind}' at {name}:{point['l']}")
            continue
        if not name.startswith("rtl/"):
            continue
        if kind == "line":
            for line in source_lines(point.get("S") or point["l"]):
                lines[name][line] = lines[name].get(line, False) or point["count"] > 0
        else:
            key = (name, int(point["l"]), point.get("n", ""), point.get("o", ""))
            branches[key] += point["count"]

    # EXCLUSIONS
    rows = read_exclusions(args.exclusions, problems)
    files = sorted(set(lines) | {key[0] for key in branches})
    skip = excluded_lines(rows, files)
    for name in files:
        for line in list(lines[name]):
            if line in skip[name]:
                skip[name][line]["points"] += 1
                del lines[name][line]
    for key in list(branches):
        if key[1] in skip[key[0]]:
            skip[key[0]][key[1]]["points"] += 1
            del branches[key]

    # TABLES
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for name, table in lines.items():
        per_file[name][0] += sum(1 for hit in table.values() if hit)
        per_file[name][1] += len(table)
    for (name, _, _, _), count in branches.items():
        per_file[name][2] += count > 0
        per_file[name][3] += 1
    per_unit = defaultdict(lambda: [0, 0, 0, 0])
    for name, counts in per_file.items():
        unit = name.split("/")[1] if name.count("/") > 1 else "(top)"
        per_unit[unit] = [a + b for a, b in zip(per_unit[unit], counts)]
    total = [sum(counts[i] for counts in per_file.values()) for i in range(4)]

    def table(title, rows_in):
        out.append(f"{title:<34} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
        for key, (line_hit, line_all, branch_hit, branch_all) in rows_in:
            out.append(f"{key:<34} {line_hit:>7}/{line_all:<7} {percent(line_hit, line_all):6.1f} "
                       f"{branch_hit:>7}/{branch_all:<7} {percent(branch_hit, branch_all):6.1f}")
        out.append("")

    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    out.append(f"TOTAL lines {total[0]}/{total[1]} {line_total:.1f}%, branches {total[2]}/{total[3]} "
               f"{branch_total:.1f}% (target {TARGET:.0f}% each)")
    out.append(f"runs {len(expected) - len(missing)} of {len(expected)} left coverage data")
    out.append("")
    table("UNIT", sorted(per_unit.items()))
    table("FILE", sorted(per_file.items(), key=lambda item: (item[0].split("/")[1], item[0])))
    if total[1] == 0:
        fail(problems, "no RTL line was counted")
    if line_total < TARGET:
        fail(problems, f"line coverage {line_total:.1f}% is under {TARGET:.0f}%")
    if branch_total < TARGET:
        fail(problems, f"branch coverage {branch_total:.1f}% is under {TARGET:.0f}%")

    under = [name for name, counts in sorted(per_file.items())
             if percent(counts[0], counts[1]) < TARGET or percent(counts[2], counts[3]) < TARGET]
    out.append(f"FILES UNDER {TARGET:.0f}% IN LINES OR BRANCHES")
    out.extend(f"  {name}" for name in under)
    out.append("")

    # A file of continuous assignments has no line or branch point, and
    # toggle and expression points are not built, so it is not counted. A
    # file with procedural code and no point was left out of every run.
    with open(args.filelist, encoding="utf-8") as handle:
        listed = [line.strip() for line in handle if line.strip().endswith(".sv")]
    empty = [name for name in listed if name not in per_file and not name.endswith("_pkg.sv")]
    out.append("NOT COUNTED (continuous assignments and instances only, no line or branch point)")
    for name in empty:
        if name in top_only or name in layout_only:
            continue
        if procedural(name):
            fail(problems, f"{name} has procedural code but no point, so no run elaborated it")
        else:
            out.append(f"  {name}")
    out.append("")

    if layout_only:
        out.append("NOT MEASURED (only the layout build elaborates them, and only the full build is measured)")
        out.extend(f"  {name}" for name in sorted(layout_only))
        for name in sorted(layout_only):
            if name in per_file:
                fail(problems, f"{name} is listed as layout-only but has points in the full build")
        out.append("")

    if top_only:
        out.append("NOT MEASURED IN THIS RUN (only the top bench reaches them, and it was not run)")
        out.extend(f"  {name}" for name in sorted(top_only))
        out.append("")

    out.append("EXCLUSIONS (row, file, lines or construct, points excluded, reason)")
    for row in rows:
        out.append(f"  {row['row']}  {row['file']}  {row['where']}  {row['points']}  {row['reason']}")
        if row["points"] == 0:
            fail(problems, f"exclusion row {row['row']} ({row['file']} {row['where']}) matches no point")
    out.append("")

    # COVER POINTS
    wanted = plan_points(args.plan)
    if not wanted:
        fail(problems, f"{args.plan}: no cover point list found")
        wanted = []
    out.append("COVER POINTS (test plan name, count of every event)")
    for name in wanted:
        events = {label: count for label, count in users.items()
                  if label == name or label.startswith(name + SEPARATOR)}
        if name in top_only:
            out.append(f"  {name:<28} not measured, top bench only")
            continue
        if not events:
            out.append(f"  {name:<28} not written")
            fail(problems, f"cover point {name} is not written")
            continue
        state = "hit" if all(events.values()) else "NOT HIT"
        detail = ", ".join(f"{label[len(name) + len(SEPARATOR):] or 'count'} {count}"
                           for label, count in sorted(events.items()))
        out.append(f"  {name:<28} {state:<8} {detail}")
        if state != "hit":
            fail(problems, f"cover point {name} has an event never hit")
    out.append("")

    out.append("OTHER COVER PROPERTIES (file, line, label, count)")
    for (name, line, label), count in sorted(others.items()):
        out.append(f"  {name}:{line}  {label}  {count}")
    out.append("")

    out.append("LARGEST UNCOVERED BLOCKS PER UNIT (lines, file, first-last)")
    per_unit_runs = defaultdict(list)
    for length, name, first, last in uncovered_runs(lines):
        per_unit_runs[name.split("/")[1]].append(f"  {length:>4}  {name}:{first}-{last}")
    for unit in sorted(per_unit_runs):
        out.extend(per_unit_runs[unit][:8])
    out.append("")

    # VERDICT
    for problem in problems:
        out.append(f"FAIL: {problem}")
    out.append("coverage: " + ("FAIL" if problems else "PASS"))
    text = "\n".join(out) + "\n"
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write(text)
    sys.stdout.write(text)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
