#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

FIELDS = ["cells", "macros", "area", "setup_WC", "hold_WC", "setup_BC", "hold_BC", "unrouted",
          "undelayed_ports"]
LINE = re.compile(r"^(\w+) (-?\d+(?:\.\d+)?)$")
PORT_EDGE = re.compile(r"^\s*\S+\s+\S+\s+clock port_clock \(rise edge\)$")
PORT_LATENCY = re.compile(r"^\s*(-?\d+\.\d+)\s+-?\d+\.\d+\s+clock (network delay|source latency)")


def port_latency(paths):
    # The line after each port clock edge gives its latency. Both paths must show one.
    lines = paths.read_text().splitlines()
    found = []
    for number, line in enumerate(lines[:-1]):
        if PORT_EDGE.match(line):
            match = PORT_LATENCY.match(lines[number + 1])
            if not match:
                raise ValueError(f"{paths}:{number + 2}: no port clock latency in '{lines[number + 1]}'")
            found.append(float(match.group(1)))
    if len(found) < 2:
        raise ValueError(f"{paths}: {len(found)} port clock edges, expected an input and an output path")
    return found[0]


def read_unit(work, name):
    base = Path(work) / name
    figures = {}

    # SIGNOFF FIGURES
    signoff = base / "reports" / "asap7" / name / "base" / "7_signoff.txt"
    for number, line in enumerate(signoff.read_text().splitlines(), 1):
        match = LINE.match(line)
        if not match or match.group(1) not in FIELDS or match.group(1) in figures:
            raise ValueError(f"{signoff}:{number}: cannot parse '{line}'")
        figures[match.group(1)] = float(match.group(2))
    missing = [field for field in FIELDS if field not in figures]
    if missing:
        raise ValueError(f"{signoff}: no {', '.join(missing)}")

    figures["port_latency"] = port_latency(signoff.with_name("7_port_paths.txt"))
    # The post-CTS hook records whether the latency was measured or kept from the budget.
    source = (base / "reports" / "asap7" / name / "base" / "4_port_latency.txt").read_text().strip()
    if source not in ("measured", "budget"):
        raise ValueError(f"{name}: port latency source '{source}'")
    figures["latency_source"] = source

    # ROUTER DRC
    metrics = json.loads((base / "logs" / "asap7" / name / "base" / "5_2_route.json").read_text())
    figures["drc"] = float(metrics["detailedroute__route__drc_errors"])
    return figures


def failures(figures):
    found = [key for key in ("setup_WC", "hold_WC", "setup_BC", "hold_BC") if figures[key] < 0]
    found += [key for key in ("drc", "unrouted", "undelayed_ports") if figures[key] != 0]
    return found


work = sys.argv[1]
names = sys.argv[2:]
if not names:
    sys.exit("usage: report.py WORK_DIR UNIT_RUN...")

header = ["unit", "cells", "macros", "area um2", "port latency", "WC setup", "WC hold",
          "BC setup", "BC hold", "DRC", "unrouted", "no delay", "result"]
print("| " + " | ".join(header) + " |")
print("|" + "---|" * len(header))
passed = True
for name in names:
    try:
        figures = read_unit(work, name)
    except (OSError, ValueError, KeyError, json.JSONDecodeError) as error:
        print(f"| {name} | " + " | ".join(["-"] * (len(header) - 2)) + f" | FAIL: {error} |")
        passed = False
        continue
    missed = failures(figures)
    passed = passed and not missed
    row = [name, f"{figures['cells']:,.0f}", f"{figures['macros']:.0f}", f"{figures['area']:,.1f}",
           f"{figures['port_latency']:.1f} {figures['latency_source']}"]
    row += [f"{figures[key]:+.1f}" for key in ("setup_WC", "hold_WC", "setup_BC", "hold_BC")]
    row += [f"{figures['drc']:.0f}", f"{figures['unrouted']:.0f}",
            f"{figures['undelayed_ports']:.0f}"]
    row += ["FAIL: " + ", ".join(missed) if missed else "pass"]
    print("| " + " | ".join(row) + " |")

sys.exit(0 if passed else 1)
