#!/usr/bin/env python3
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

LIMIT = 90.0
EXCLUSIONS = Path("dv/tests/coverage_exclusions.txt")
SOURCE = "rtl/"


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def run(args):
    try:
        result = subprocess.run(args, capture_output=True, text=True)
    except FileNotFoundError:
        fail(f"missing tool: {args[0]}")
    if result.returncode != 0:
        fail(f"{' '.join(args[:2])} exited {result.returncode}: {result.stderr.strip()}")


def read_exclusions():
    entries = []
    if not EXCLUSIONS.is_file():
        fail(f"missing {EXCLUSIONS}")
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 1)
        where = fields[0].rsplit(":", 1)
        if len(fields) < 2 or len(where) != 2:
            fail(f"{EXCLUSIONS}:{number}: expected 'file:line[-line] reason'")
        first, _, last = where[1].partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            fail(f"{EXCLUSIONS}:{number}: bad line range {where[1]}")
        entries.append([where[0], int(first), int(last or first), fields[1], 0])
    return entries


def excluded(entries, name, line):
    for entry in entries:
        if entry[0] == name and entry[1] <= line <= entry[2]:
            entry[4] += 1
            return True
    return False


# LINES
# Each DA record is one source line, hit when any block on it ran.
def read_lines(info):
    lines = {}
    name = None
    for number, text in enumerate(info.read_text().splitlines(), 1):
        tag, _, value = text.partition(":")
        if tag == "SF":
            name = value
        elif tag == "DA":
            line, count = value.split(",")[:2]
            if not line.isdigit() or not count.isdigit() or name is None:
                fail(f"{info}:{number}: unparsed DA record")
            lines[(name, int(line))] = int(count)
        elif tag not in ("TN", "BRDA", "BRF", "BRH", "LF", "LH") and text != "end_of_record":
            fail(f"{info}:{number}: unparsed line")
    return lines


# BRANCHES
# Verilator 5.052 marks some decision arms as line points and others as branch points, and its
# BRDA records also list blocks that share a line. So the arms are taken from the merged data by
# their comment. One arm is one if, else, else-if, case item or ternary side, summed over every
# instance of its module.
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
BLOCKS = {"block"}


def read_branches(data):
    branches = defaultdict(int)
    for number, text in enumerate(data.read_text().splitlines(), 1):
        if text.startswith("#") or not text:
            continue
        head, _, count = text.rpartition("' ")
        if not text.startswith("C '") or not count.isdigit():
            fail(f"{data}:{number}: unparsed line")
        keys = {}
        for field in head[3:].split("\x01"):
            key, _, value = field.partition("\x02")
            keys[key] = value
        if keys.get("t") not in ("line", "branch"):
            continue
        comment = keys.get("o", "")
        if comment not in ARMS | BLOCKS or not keys.get("l", "").isdigit() or "f" not in keys:
            fail(f"{data}:{number}: unknown point {comment!r}")
        if comment in ARMS:
            branches[(keys["f"], int(keys["l"]), keys.get("n", ""), comment)] += int(count)
    return branches


def main():
    out = Path(sys.argv[1])
    runs = Path(sys.argv[2]).read_text().split()
    known = Path(sys.argv[3]).read_text().split() if len(sys.argv) > 3 else []
    entries = read_exclusions()

    # DATA FILES
    # A failed run may stop before it writes its data. Only runs listed as known issues are let
    # off, and they are named.
    for name in known:
        if (out / "dat" / f"{name}.dat").is_file():
            runs.append(name)
        else:
            print(f"coverage: known issue {name} left no data and is not counted")

    # verilator_coverage skips lines it cannot read, so every file is checked here first.
    files = []
    for name in runs:
        path = out / "dat" / f"{name}.dat"
        if not path.is_file():
            fail(f"missing coverage file {path}")
        text = path.read_text().splitlines()
        if not text or text[0] != "# SystemC::Coverage-3":
            fail(f"{path}: not a coverage file")
        for number, line in enumerate(text, 1):
            if not line.startswith("#") and not re.fullmatch(r"C '[^']*' \d+", line):
                fail(f"{path}:{number}: unparsed line")
        files.append(str(path))
    if not files:
        fail("no coverage files")

    # MERGE
    merged = out / "merged.dat"
    info = out / "merged.info"
    run(["verilator_coverage", "--write", str(merged)] + files)
    run(["verilator_coverage", "--write-info", str(info), str(merged)])

    lines = read_lines(info)
    branches = read_branches(merged)

    # TOTALS PER FILE
    table = defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    for (name, line), count in sorted(lines.items()):
        if not name.startswith(SOURCE) or excluded(entries, name, line):
            continue
        table[name][0] += 1
        table[name][1] += count > 0
        if not count:
            missed.append(f"{name}:{line} line")
    for (name, line, column, kind), count in sorted(branches.items()):
        if not name.startswith(SOURCE) or excluded(entries, name, line):
            continue
        table[name][2] += 1
        table[name][3] += count > 0
        if not count:
            missed.append(f"{name}:{line}:{column} {kind}")
    if not table:
        fail(f"no coverage points in {SOURCE}")

    (out / "missed.txt").write_text("".join(f"{text}\n" for text in missed))
    stale = [entry for entry in entries if entry[4] == 0]
    for entry in stale:
        print(f"coverage: exclusion {entry[0]}:{entry[1]}-{entry[2]} matches nothing")

    def percent(hit, found):
        return 100.0 * hit / found if found else 100.0

    print(f"{'file':32} {'lines':>15} {'branches':>15}")
    total = [0, 0, 0, 0]
    for name, (lines_found, lines_hit, arms_found, arms_hit) in sorted(table.items()):
        print(f"{name:32} {lines_hit:5}/{lines_found:<5} {percent(lines_hit, lines_found):5.1f}%"
              f" {arms_hit:5}/{arms_found:<5} {percent(arms_hit, arms_found):5.1f}%")
        total = [a + b for a, b in zip(total, (lines_found, lines_hit, arms_found, arms_hit))]
    line_percent = percent(total[1], total[0])
    branch_percent = percent(total[3], total[2])
    for name in sorted(set(map(str, Path(SOURCE).glob("*.sv"))) - set(table)):
        print(f"{name:32} {'no points':>15} {'no points':>15}")
    print(f"{'total':32} {total[1]:5}/{total[0]:<5} {line_percent:5.1f}%"
          f" {total[3]:5}/{total[2]:<5} {branch_percent:5.1f}%")
    print(f"coverage: {len(missed)} uncovered lines and branches listed in {out / 'missed.txt'}")

    if stale or line_percent < LIMIT or branch_percent < LIMIT:
        print(f"coverage: FAIL, lines and branches of {SOURCE} must each reach {LIMIT:.0f}%")
        sys.exit(1)
    print(f"coverage: PASS, lines {line_percent:.1f}%, branches {branch_percent:.1f}%")


if __name__ == "__main__":
    main()
