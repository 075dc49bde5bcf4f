#!/usr/bin/env python3
# ============================================================================
# budget_report.py : engine-test windows against the cycle budget
# ============================================================================
"""Reads engine-slice logs run with +window_counts. The testbench prints the
model's counts and the measured cycles of each peeled window, and the bound
engine checker prints the RTL's own counts at each peel start, so the k-th
checker line of a test belongs to peel k of that test."""

import argparse
import os
import re
import sys

CHECKER = re.compile(r"^engine budget: seq (\d+) cycles (\d+) defects (\d+) rounds (\d+) visits (\d+) full (\d+)$")
WINDOW = re.compile(
    r"^window counts: peel (\d+) seq (\d+) defects (\d+) rounds (\d+) visits (\d+) full (\d+) nodes (\d+) "
    r"engine (\d+) peeler (\d+)$"
)
BUILD = re.compile(r"^engine build D=(\d+) ")
CLOSING = re.compile(r"^\d+ passed, \d+ failed$")
HEADER = re.compile(r"^  \S+\s+windows\s+cycles\s+max\s")
NUMBER = re.compile(r"^[0-9.]+$")

# Bounds of the Decoder Specification, section 9
ENGINE = {"defects": 4, "visits": 6, "full": 12, "rounds": 6, "fixed": 100}
PEELER = {"nodes": 9, "defects": 2, "fixed": 100}

# Coefficients of the tightest fit given there, without its fixed term
FIT = {"defects": 3, "visits": 5, "full": 10, "rounds": 4}


def bound(coefficients, window):
    return coefficients.get("fixed", 0) + sum(
        value * window[name] for name, value in coefficients.items() if name != "fixed"
    )


def read_log(path):
    """(D, all windows, peeled windows, problems) of one log."""
    windows = []
    total = 0
    in_table = False
    problems = []
    checker = []
    in_windows = False
    distance = None
    closed = False
    with open(path, errors="replace") as handle:
        for line in handle:
            line = line.rstrip("\n")

            # Window counts of the testbench's report table
            if HEADER.match(line):
                in_table = True
                continue
            fields = line.split()
            if in_table and line.startswith("  ") and len(fields) >= 14 and all(NUMBER.match(f) for f in fields[-13:]):
                total += int(fields[-13])
                continue
            in_table = False

            match = BUILD.match(line)
            if match:
                distance = int(match.group(1))
            if CLOSING.match(line):
                closed = True
            match = CHECKER.match(line)
            if match:
                # A checker line after a test's window lines starts the next test
                if in_windows:
                    checker = []
                    in_windows = False
                checker.append([int(value) for value in match.groups()])
                continue
            match = WINDOW.match(line)
            if not match:
                continue
            in_windows = True
            values = [int(value) for value in match.groups()]
            peel, seq = values[0], values[1]
            window = dict(zip(("defects", "rounds", "visits", "full", "nodes", "engine", "peeler"), values[2:]))
            if peel >= len(checker) or checker[peel][0] != seq:
                problems.append("%s: peel %d (seq %d) has no checker line" % (os.path.basename(path), peel, seq))
                continue
            window["rtl_visits"] = checker[peel][4]
            windows.append(window)
    if distance is None:
        problems.append("%s: no build line" % os.path.basename(path))
    if not closed:
        problems.append("%s: no closing line" % os.path.basename(path))
    if not windows:
        problems.append("%s: no window counts" % os.path.basename(path))
    return distance, total, windows, problems


def summary(total, windows):
    engine = max(window["engine"] / bound(ENGINE, window) for window in windows)
    peeler = max(window["peeler"] / bound(PEELER, window) for window in windows)
    excess = [window["rtl_visits"] - window["visits"] for window in windows]
    fixed = max(window["engine"] - bound(FIT, window) for window in windows)
    return {
        "total": total,
        "windows": len(windows),
        "engine": engine,
        "peeler": peeler,
        "more": sum(1 for value in excess if value > 0),
        "fewer": sum(1 for value in excess if value < 0),
        "most": max(excess),
        "fixed": fixed,
    }


def row(name, figures):
    return "%-22s %7d %7d %7.0f%% %7.0f%% %6d %6d %6d %6d" % (
        name,
        figures["total"],
        figures["windows"],
        100 * figures["engine"],
        100 * figures["peeler"],
        figures["more"],
        figures["most"],
        figures["fewer"],
        figures["fixed"],
    )


def main():
    parser = argparse.ArgumentParser(description="Engine-test windows against the cycle budget.")
    parser.add_argument("logs", nargs="+")
    args = parser.parse_args()

    problems = []
    by_distance = {}
    every = []
    totals = 0
    print("%-22s %7s %7s %8s %8s %6s %6s %6s %6s"
          % ("run", "windows", "peeled", "engine", "peeler", "more", "most", "fewer", "fixed"))
    for path in args.logs:
        if not os.path.exists(path):
            problems.append("%s is missing" % path)
            continue
        distance, total, windows, found = read_log(path)
        problems += found
        if not windows:
            continue
        print(row(os.path.basename(path)[:-4], summary(total, windows)))
        group = by_distance.setdefault(distance, [0, []])
        group[0] += total
        group[1] += windows
        totals += total
        every += windows
    for distance in sorted(by_distance):
        print(row("all at D = %d" % distance, summary(*by_distance[distance])))
    if every:
        print(row("all", summary(totals, every)))
    print("")
    print("windows, peeled: windows of the report tables, and those with a peel and window counts")
    print("engine and peeler: largest share of the section 9 bound in the model's counts")
    print("more, most, fewer: windows whose RTL grow requests exceed the model's frontier visits, the largest")
    print("  excess, and windows with fewer grow requests than visits")
    print("fixed: fixed term that the fit 3, 5, 10, 4 of defects, visits, newly full and rounds needs")
    for problem in problems:
        print("error: " + problem)
    return 1 if problems or not every else 0


if __name__ == "__main__":
    sys.exit(main())
