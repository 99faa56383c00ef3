#!/usr/bin/env python3
"""Draw and run the mutant table (deliberate one-line test bugs)."""
import argparse
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
PROOFS = os.path.join(ROOT, "dv", "mutants", "proofs.tsv")
MAX_WAIVERS = 2
HEADER = ("# Deliberate test bugs. Each row is a one-line fault that is applied to a\n"
          "# copy of the RTL, never to the product, and run against the named test,\n"
          "# which must fail. Rows are only ever added; a row leaves the table only if\n"
          "# it does not build or its line is gone.\n"
          "id\tunit\tkind\tfile\tline\told\tnew\ttest\n")

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"\+ 1\b", "+ 2"),
    (r"- 1\b", "- 2"),
    (r"(?<![&|~^])\|(?![|=])", "&"),
    (r"(?<![&|~^])&(?![&=])", "|"),
    (r"!(?!=)", ""),
    (r"'1\b", "'0"),
    (r"'0\b", "'1"),
]

CONTROL = re.compile(r"valid|ready|state|count|credit|grant|pop|push|full|empty|if \(|case")
SKIP = re.compile(r"^\s*(//|assert|assume|cover|`|localparam|parameter|import|module|input|output|typedef|for \(|\$)")


def candidate_lines(files):
    """Lines of logic outside the assertion section, with one operator at least."""
    rows = []
    for path in files:
        in_sva = False
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                if re.match(r"^\s*`ifndef SYNTHESIS", text):
                    in_sva = True
                if in_sva:
                    if re.match(r"^\s*`endif", text):
                        in_sva = False
                    continue
                if SKIP.match(text) or "<=" not in text and "=" not in text and "if" not in text:
                    continue
                # A flipped reset branch only tells that the block has a reset
                if re.search(r"if \(!?rst_n", text):
                    continue
                if any(re.search(pattern, text.split("//")[0]) for pattern, _ in OPERATORS):
                    rows.append((path, number, text.rstrip("\n")))
    return rows


def mutate(text):
    code = text.split("//")[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return code[:match.start()] + replacement + code[match.end():] + text[len(code):]
    return None


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for line in handle:
                if line.startswith("#") or line.startswith("id\t") or not line.strip():
                    continue
                rows.append(line.rstrip("\n").split("\t"))
    return rows


def draw(args):
    rows = read_table()
    files = sorted(args.files)
    lines = candidate_lines(files)
    control = [row for row in lines if CONTROL.search(row[2])]
    data = [row for row in lines if not CONTROL.search(row[2])]
    taken = {(row[3], row[4]) for row in rows}
    picked = []
    # Half the rows from control lines; a short pool passes its share on
    wanted = (args.count + 1) // 2
    for kind, pool in (("control", control), ("data", data)):
        order = subprocess.run(["shuf", "-i", f"0-{len(pool) - 1}"], check=True,
                               capture_output=True, text=True).stdout.split() if pool else []
        for index in order:
            if wanted == 0:
                break
            path, number, text = pool[int(index)]
            new = mutate(text)
            if new is None or (path, str(number)) in taken:
                continue
            picked.append((kind, path, number, text.strip(), new.strip()))
            taken.add((path, str(number)))
            wanted -= 1
        wanted += args.count // 2 if kind == "control" else 0
    next_id = 1 + max([int(row[0][1:]) for row in rows] or [0])
    new_file = not os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if new_file:
            handle.write(HEADER)
        for kind, path, number, old, new in picked:
            handle.write(f"M{next_id:02d}\t{args.unit}\t{kind}\t{path}\t{number}\t{old}\t{new}\t{args.test}\n")
            next_id += 1
    print(f"drew {len(picked)} rows for {args.unit}")


# A build or run that passes these wall-clock limits has no verdict, so the run fails
BUILD_LIMIT = 1800
RUN_LIMIT = 3600
PROOF_LIMIT = 1800
TIMEOUT_MARK = "wall-clock time-out"


MAKE_ERROR = re.compile(r"^make.*: \*\*\* \[", re.M)


def stop_benches(work):
    """Ends every bench process started from the copy's build folder."""
    prefix = os.path.join(work, "build") + os.sep
    for name in os.listdir("/proc"):
        if not name.isdigit():
            continue
        try:
            if os.readlink(f"/proc/{name}/exe").startswith(prefix):
                os.kill(int(name), 15)
        except OSError:
            pass


def make(work, target, log, limit, extra=(), build="build", stop_early=False):
    """Runs one make target in a mutant copy, its output appended to the row's log."""
    env = dict(os.environ, FAIL_FAST="1")
    # The copy builds the benches that the checkout's CI runs use, so it
    # shares their cached objects.
    command = ["make", "--no-print-directory", "--no-keep-going", *extra, target, "BUILD=" + build]
    with open(log, "a") as handle:
        handle.write("$ " + " ".join(command) + "\n")
        handle.flush()
        start = os.path.getsize(log)
        process = subprocess.Popen(command, cwd=work, env=env, stdout=handle, stderr=subprocess.STDOUT)
        waited = 0
        stopped = False
        while process.poll() is None:
            if waited >= limit:
                stop_benches(work)
                process.kill()
                process.wait()
                handle.write(f"{TIMEOUT_MARK}: make {target} ran past {limit} s\n")
                return None
            try:
                process.wait(timeout=2)
            except subprocess.TimeoutExpired:
                waited += 2

            # Make lets the runs in flight finish after a failure, so they
            # are ended here, because the first failing check decides the row.
            if stop_early and not stopped:
                with open(log, "rb") as reader:
                    reader.seek(start)
                    if MAKE_ERROR.search(reader.read().decode(errors="replace")):
                        stopped = True
                        stop_benches(work)
        if stopped:
            handle.write("mutants: the runs still in flight were ended after the first failing check\n")
    return process.returncode


def apply(row, target):
    """Writes the row's fault into one file, False when its line is gone."""
    _ident, _unit, _kind, _path, number, old, new, _test = row
    with open(target) as handle:
        lines = handle.readlines()

    # Edits above a row move its line, so take the matching line nearest to it
    matches = [index for index, text in enumerate(lines) if text.strip() == old]
    if not matches:
        return False
    line_index = min(matches, key=lambda index: abs(index - (int(number) - 1)))
    indent = lines[line_index][:len(lines[line_index]) - len(lines[line_index].lstrip())]
    lines[line_index] = indent + new + "\n"
    with open(target, "w") as handle:
        handle.writelines(lines)
    return True


def run_one(row, build):
    ident, _unit, _kind, path, _number, _old, _new, test = row
    work = os.path.join(build, ident)
    log = os.path.join(build, ident + ".log")
    shutil.rmtree(work, ignore_errors=True)
    if os.path.exists(log):
        os.remove(log)
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns("build", ".git"))
    if not apply(row, os.path.join(work, path)):
        return "line gone"

    # Build and run are separate steps, so that a build failure is never taken for a kill
    status = make(work, f"bench-{test}", log, BUILD_LIMIT)
    if status is None:
        return "build time-out"
    if status != 0:
        return "does not build"

    # Seeds run on the caller's job server, and no new one starts after the
    # first failure. Recipes are not echoed, so the time-out mark in the log
    # comes from a run alone.
    status = make(work, f"test-{test}", log, RUN_LIMIT, extra=("--silent", "--output-sync=target"), stop_early=True)
    proofs = read_proofs()
    if status == 0 and ident in proofs:
        # The proof target makes its own mutant copy from the product RTL, so
        # it runs in the checkout, never in the mutated copy.
        status = make(ROOT, proofs[ident], log, PROOF_LIMIT, build=os.path.join(build, "proofs"))
        return "proved equivalent" if status == 0 else "proof failed"
    if status == 0:
        return "survived"
    with open(log) as handle:
        if TIMEOUT_MARK in handle.read():
            return TIMEOUT_MARK
    return "killed"


def read_waivers():
    waivers = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    ident, reason = line.rstrip("\n").split("\t", 1)
                    waivers[ident] = reason
    return waivers


def read_proofs():
    """Survivors shown equivalent by a formal proof, each with its make target."""
    proofs = {}
    if os.path.exists(PROOFS):
        with open(PROOFS) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    ident, target, _reason = line.rstrip("\n").split("\t", 2)
                    proofs[ident] = target
    return proofs


def select(rows, args):
    if args.units:
        rows = [row for row in rows if row[1] in args.units.split(",")]
    if args.ids:
        rows = [row for row in rows if row[0] in args.ids.split(",")]
    return rows


def judge(row, build):
    """Runs one row and keeps its verdict beside its log."""
    path = os.path.join(build, row[0] + ".verdict")
    if os.path.exists(path):
        os.remove(path)
    verdict = run_one(row, build)
    with open(path, "w") as handle:
        handle.write(verdict + "\n")
    return verdict


def one(args):
    rows = select(read_table(), args)
    if not rows:
        print("mutants: no row selected")
        return 1
    os.makedirs(args.build, exist_ok=True)
    for row in rows:
        verdict = judge(row, os.path.abspath(args.build))
        print(f"{row[0]}\t{row[1]}\t{row[7]}\t{verdict}")
    return 0


def report(args):
    rows = select(read_table(), args)
    if not rows:
        print("mutants: the table has no rows")
        return 1
    waivers = read_waivers()
    if len(waivers) > MAX_WAIVERS:
        print(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
        return 1
    failed = 0
    killed = 0
    proved = 0
    for row in rows:
        ident = row[0]
        path = os.path.join(args.build, ident + ".verdict")
        verdict = "not run"
        if os.path.exists(path):
            with open(path) as handle:
                verdict = handle.read().strip() or "not run"
        note = ""
        if verdict == "killed":
            killed += 1
        elif verdict == "proved equivalent":
            proved += 1
        elif verdict == "survived" and ident in waivers:
            note = "\twaived: " + waivers[ident]
        else:
            failed += 1
            note = f"\tlog {os.path.join(args.build, ident + '.log')}"
        print(f"{ident}\t{row[1]}\t{row[7]}\t{verdict}{note}")
    waived = len(rows) - killed - proved - failed
    print(f"mutants: {killed} of {len(rows)} killed, {proved} proved equivalent, {waived} waived, {failed} failed")
    return 1 if failed else 0


def copy(args):
    """Writes one row's mutant copy of its file, its module renamed to sit beside the original."""
    rows = select(read_table(), args)
    if len(rows) != 1:
        print("mutants: copy takes exactly one row")
        return 1
    row = rows[0]
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    shutil.copyfile(os.path.join(ROOT, row[3]), args.out)
    if not apply(row, args.out):
        print(f"mutants: {row[0]}: line gone")
        return 1
    with open(args.out) as handle:
        text = handle.read()
    text, count = re.subn(r"^module (\w+)", r"module \1_mutant", text, count=1, flags=re.M)
    if count != 1:
        print(f"mutants: {row[0]}: no module in {row[3]}")
        return 1
    with open(args.out, "w") as handle:
        handle.write(text)
    return 0


def check(args):
    """Fails when a row's old text is not on its recorded line, and says where it is now."""
    rows = select(read_table(), args)
    if not rows:
        print("mutants: the table has no rows")
        return 1
    sources = []
    for folder, _dirs, names in os.walk(os.path.join(ROOT, "rtl")):
        sources += [os.path.relpath(os.path.join(folder, name), ROOT)
                    for name in names if name.endswith(".sv")]
    wrong = 0
    for row in rows:
        ident, _unit, _kind, path, number, old, _new, _test = row
        try:
            with open(os.path.join(ROOT, path)) as handle:
                lines = handle.read().split("\n")
        except OSError:
            lines = None
        if lines is not None and 0 < int(number) <= len(lines) and lines[int(number) - 1].strip() == old:
            continue
        wrong += 1
        found = []
        for source in sorted(sources):
            with open(os.path.join(ROOT, source)) as handle:
                found += [f"{source}:{index}" for index, text in enumerate(handle, 1)
                          if text.strip() == old]
        where = "file missing" if lines is None else "not on line " + number
        print(f"{ident}\t{path}\t{where}; text now at: {', '.join(found) or 'nowhere'}")
    print(f"mutants: {len(rows) - wrong} of {len(rows)} rows match their file and line")
    return 1 if wrong else 0


def run(args):
    rows = select(read_table(), args)
    if not rows:
        print("mutants: the table has no rows")
        return 1
    from concurrent.futures import ThreadPoolExecutor
    os.makedirs(args.build, exist_ok=True)
    build = os.path.abspath(args.build)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(lambda row: judge(row, build), rows))
    return report(args)


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("files", nargs="+")
    for name in ("run", "one", "report", "copy", "check"):
        sub_parser = sub.add_parser(name)
        sub_parser.add_argument("--build", default="build/mutants")
        sub_parser.add_argument("--jobs", type=int, default=4)
        sub_parser.add_argument("--units", help="comma-separated units, all when absent")
        sub_parser.add_argument("--ids", help="comma-separated row ids, all when absent")
        if name == "copy":
            sub_parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    commands = {"run": run, "one": one, "report": report, "copy": copy, "check": check}
    return commands[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
