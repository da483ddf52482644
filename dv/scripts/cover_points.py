#!/usr/bin/env python3
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

PLAN = Path("doc/verification.rst")
WAIVERS = Path("dv/tests/cover_waivers.txt")
HEADER = "# SystemC::Coverage-3"
LINE = re.compile(r"^C '(.*)' (\d+)$")
PLAN_ROW = re.compile(r"^\s*\* - ``([A-Za-z0-9_.]+)``")


def fail(message):
    print(f"cover points: {message}")
    sys.exit(1)


def data_files(arguments):
    files = []
    for argument in arguments:
        path = Path(argument)
        if path.is_dir():
            found = sorted(path.glob("*.dat"))
            if not found:
                fail(f"no .dat file in {path}")
            files += found
        elif path.is_file():
            files.append(path)
        else:
            fail(f"missing data file {path}")
    return files


# One bin per entry: covergroup bins are group.point.bin, cover properties their own name.
def read_bins(files):
    counts = defaultdict(int)
    for path in files:
        lines = path.read_text(errors="replace").splitlines()
        if not lines or lines[0].strip() != HEADER:
            fail(f"{path}: not a Verilator coverage file")
        for number, text in enumerate(lines[1:], 2):
            match = LINE.match(text)
            if not match:
                fail(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            kind = fields.get("t")
            hierarchy = fields.get("h", "")
            if kind == "covergroup":
                name = hierarchy.removeprefix("__vlAnonCG_")
                if name.count(".") != 2:
                    fail(f"{path}:{number}: unexpected covergroup bin {hierarchy}")
            elif kind == "user":
                name = hierarchy.rsplit(".", 1)[-1]
            else:
                continue
            counts[name] += int(match.group(2))
    return counts


def read_plan():
    if not PLAN.is_file():
        fail(f"missing {PLAN}")
    text = PLAN.read_text()
    start = text.find("\nCover points\n")
    if start < 0:
        fail(f"{PLAN} has no Cover points section")
    points = []
    for line in text[start:].splitlines()[3:]:
        if re.match(r"^[A-Za-z].*", line) and points:
            break
        match = PLAN_ROW.match(line)
        if match:
            points.append(match.group(1))
    if not points:
        fail(f"no cover point rows in the Cover points table of {PLAN}")
    return points


def read_waivers():
    if not WAIVERS.is_file():
        fail(f"missing {WAIVERS}")
    waivers = []
    for number, text in enumerate(WAIVERS.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 1)
        if len(fields) < 2:
            fail(f"{WAIVERS}:{number}: expected 'bin reason'")
        waivers.append([fields[0], fields[1], 0])
    return waivers


# The plan names covergroups and cover properties.
def point_of(name):
    return name.split(".", 1)[0]


def main():
    if len(sys.argv) < 2:
        fail("usage: cover_points.py DAT_FILE_OR_FOLDER...")
    files = data_files(sys.argv[1:])
    counts = read_bins(files)
    plan = read_plan()
    waivers = read_waivers()
    problems = []

    for point in plan:
        if not any(point_of(name) == point for name in counts):
            problems.append(f"{point}: in the test plan, not in the data")
    for point in sorted({point_of(name) for name in counts}):
        if point not in plan:
            problems.append(f"{point}: in the data, not in the test plan")

    print(f"{len(files)} data files, {len(counts)} bins")
    def order(name):
        point = point_of(name)
        return (plan.index(point) if point in plan else len(plan), name)

    for name in sorted(counts, key=order):
        count = counts[name]
        note = ""
        for waiver in waivers:
            if fnmatch.fnmatchcase(name, waiver[0]):
                waiver[2] += 1
                note = f"waived: {waiver[1]}"
        if count == 0 and not note:
            note = "NOT HIT"
            problems.append(f"{name}: zero and not waived")
        elif count > 0 and note:
            note = f"hit, {note}"
        print(f"{count:10d}  {name}  {note}".rstrip())
    for pattern, _, matched in waivers:
        if matched == 0:
            problems.append(f"{pattern}: waiver matches no bin")

    for problem in problems:
        print(f"FAIL {problem}")
    if problems:
        fail(f"{len(problems)} problems")
    print("cover points: every planned bin hit or waived")


if __name__ == "__main__":
    main()
