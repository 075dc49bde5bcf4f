#!/usr/bin/env python3
# ============================================================================
# coverage.py : line and branch coverage of the shipped RTL
# ============================================================================
"""Verilator's line coverage places a point on every statement block and on
every arm of an if, else and case, and none on a continuous assignment. A line
counts when a point spans it, and a branch is one arm.

The data comes from the coverage builds of make test. Each testbench makefile
names the runs to merge (COVERAGE_RUNS), whose data is in
BUILD/coverage/RUN, and judges their logs (coverage-check). With --reuse the
data of an earlier make test is read, and must be newer than the RTL;
otherwise the runs are made first (coverage-runs)."""

import argparse
import glob
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
COVERAGE_DIR = os.path.join(ROOT, "dv", "coverage")
EXCLUSIONS = os.path.join(COVERAGE_DIR, "exclusions.tsv")
TEST_PLAN = os.path.join(ROOT, "doc", "test_plan.rst")
COVER_REASONS = os.path.join(COVERAGE_DIR, "cover_reasons.tsv")
TARGET = 90.0
BRANCH_KINDS = {"if", "else", "elsif", "case"}
# Each block's RTL, as a file list or as file patterns, and the prefix of its
# cover points; the decoder's points are those of no other block
BLOCK_RTL = {"decoder": "rtl/cq_decoder.f", "sequencer": ["rtl/cq_seq_*.v", "rtl/cq_sequencer.v"],
             "bposd": ["rtl/cq_bp_*.v", "rtl/cq_osd_*.v", "rtl/cq_bposd.v"]}
POINT_PREFIXES = {"sequencer": "c_seq_", "bposd": "c_bp_"}
BLOCKS = tuple(BLOCK_RTL)
# Testbenches whose coverage runs feed each block
SUITES = "decoder:dv,sequencer:dv/seq,sequencer:dv/system,bposd:dv/bposd"


def fail(message):
    print("error: " + message)
    sys.exit(1)


BLOCK_TITLES = {"bposd": "BP+OSD decoder"}


def section_title(block, part):
    title = BLOCK_TITLES.get(block, block)
    return {"lines": "Line and branch coverage of the %s's RTL (target %.0f%%)" % (title, TARGET),
            "plan": "Cover points of the %s's test plan" % title}[part]


# ============================================================================
# Runs of the testbenches
# ============================================================================
def make_variable(makefile, name):
    command = ["make", "-s", "--no-print-directory", "-f", makefile, "--eval", "print-%: ; $(info $($*))@:", "print-" + name]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not result.stdout.strip():
        fail("cannot read %s from %s: %s" % (name, os.path.relpath(makefile, ROOT), result.stderr.strip()))
    return result.stdout.strip()


def parse_suites(text):
    """(block, folder) of each testbench, from BLOCK:FOLDER words."""
    suites = []
    for word in text.split(","):
        block, _, folder = word.partition(":")
        if block not in BLOCKS or not folder:
            fail("--suites takes BLOCK:FOLDER words, with a block of %s: %r" % (" or ".join(BLOCKS), word))
        makefile = os.path.join(ROOT, folder, "Makefile")
        if not os.path.exists(makefile):
            fail("%s is missing" % os.path.relpath(makefile, ROOT))
        suites.append((block, folder))
    return suites


def newest_rtl():
    return max(os.path.getmtime(path) for path in glob.glob(os.path.join(ROOT, "rtl", "*.v*")))


def collect(block, folder, reuse, jobs, problems):
    """The data files of one testbench's coverage runs, with their verdicts
    checked; (files, count of runs)."""
    makefile = os.path.join(ROOT, folder, "Makefile")
    if not reuse:
        result = subprocess.run(["make", "--no-print-directory", "-C", folder, "coverage-runs", "JOBS=%d" % jobs],
                                cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0:
            print((result.stdout + result.stderr).strip()[-2000:])
    result = subprocess.run(["make", "--no-print-directory", "-C", folder, "coverage-check"], cwd=ROOT,
                            capture_output=True, text=True)
    if result.returncode != 0:
        print((result.stdout + result.stderr).strip()[-2000:])
        problems.append("the coverage runs of %s did not pass" % folder)
    build = make_variable(makefile, "BUILD")
    runs = make_variable(makefile, "COVERAGE_RUNS").split()
    files = []
    oldest = newest_rtl()
    for run in runs:
        found = sorted(glob.glob(os.path.join(build, "coverage", run, "*.dat")))
        if not found:
            problems.append("%s run %s wrote no coverage data" % (folder, run))
        stale = [path for path in found if os.path.getmtime(path) < oldest]
        if stale:
            problems.append("%s run %s: coverage data older than the RTL, run make test" % (folder, run))
        files += found
    return files, len(runs)


# ============================================================================
# Coverage data
# ============================================================================
def parse_point(key):
    fields = {}
    for part in key.split("\x01"):
        if "\x02" in part:
            name, value = part.split("\x02", 1)
            fields[name] = value
    return fields


def read_points(path):
    """Line points as (file, line, column, kind) to (first line, last line,
    count), and the hits of each cover property by label."""
    points = {}
    covers = {}
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                fail("%s:%d: cannot parse %r" % (path, number, text[:80]))
            fields = parse_point(match.group(1))
            if "f" not in fields or "l" not in fields:
                fail("%s:%d: point without file or line" % (path, number))
            page = fields.get("page", "")
            if page.startswith("v_user"):
                name = fields.get("o", "")
                covers[name] = covers.get(name, 0) + int(match.group(2))
                continue
            if not page.startswith("v_line") and not page.startswith("v_branch"):
                continue
            line = int(fields["l"])
            span = fields.get("S", str(line))
            first, _, last = span.partition("-")
            first = int(first) if first.isdigit() else line
            last = int(last) if last.isdigit() else first
            kind = fields.get("o", "")
            key = (os.path.normpath(fields["f"]), line, fields.get("n", ""), kind)
            old = points.get(key, (min(first, line), max(last, line), 0))
            points[key] = (old[0], old[1], old[2] + int(match.group(2)))
    return points, covers


def read_exclusions(path):
    exclusions = {}
    if not os.path.exists(path):
        fail("%s is missing" % path)
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            fields = text.split("\t")
            if fields[0] == "file":
                continue
            if len(fields) not in (3, 4) or not fields[2].strip():
                fail("%s:%d: an exclusion is file, line, reason and optionally the source text" % (path, number))
            first, _, last = fields[1].partition("-")
            # The source text, when given, must still be on the first line
            if len(fields) == 4:
                with open(os.path.join(ROOT, fields[0])) as source:
                    text_lines = source.read().splitlines()
                at = int(first)
                if at > len(text_lines) or fields[3].strip() not in text_lines[at - 1]:
                    fail("%s:%d: %s line %d no longer reads '%s'" % (path, number, fields[0], at, fields[3].strip()))
            for line in range(int(first), int(last or first) + 1):
                exclusions[(fields[0], line)] = fields[2]
    return exclusions


def plan_points(path):
    """Cover point names of the test plan, c_name, or c_name[first..last] for c_name0 and on."""
    if not os.path.exists(path):
        fail("%s is missing" % path)
    points = []
    with open(path) as handle:
        for text in handle:
            for name, first, last in re.findall(r"``(c_[a-z0-9_]+)(?:\[(\d+)\.\.(\d+)\])?``", text):
                if first:
                    points.extend("%s%d" % (name, index) for index in range(int(first), int(last) + 1))
                else:
                    points.append(name)
    if not points:
        fail("%s lists no cover point" % path)
    return list(dict.fromkeys(points))


def block_of_point(name):
    return next((block for block, prefix in POINT_PREFIXES.items() if name.startswith(prefix)), "decoder")


def read_cover_reasons(path):
    reasons = {}
    if not os.path.exists(path):
        fail("%s is missing" % path)
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            fields = text.split("\t")
            if fields[0] == "point":
                continue
            if len(fields) != 2 or not fields[1].strip():
                fail("%s:%d: a row is the cover point and the reason" % (path, number))
            reasons[fields[0]] = fields[1]
    return reasons


def plan_report(block, covers):
    """Lines on the block's cover points, and the names that failed."""
    points = [name for name in plan_points(TEST_PLAN) if block_of_point(name) == block]
    reasons = {name: reason for name, reason in read_cover_reasons(COVER_REASONS).items() if block_of_point(name) == block}
    lines = ["", section_title(block, "plan"), ""]
    lines.append("%-40s %10s  %s" % ("point", "hits", "result"))
    bad = []
    if not points:
        lines.append("FAIL: the test plan names no cover point of the %s" % block)
        bad.append("(none)")
    for name in points:
        if name not in covers:
            lines.append("%-40s %10s  %s" % (name, "-", "FAIL: not in the coverage data"))
            bad.append(name)
        elif covers[name] > 0:
            lines.append("%-40s %10d  %s" % (name, covers[name], "hit"))
        elif name in reasons:
            lines.append("%-40s %10d  %s" % (name, 0, "not hit: " + reasons[name]))
        else:
            lines.append("%-40s %10d  %s" % (name, 0, "FAIL: not hit and no reason given"))
            bad.append(name)
    for name in sorted(set(reasons) - set(points)):
        lines.append("%-40s %10s  %s" % (name, "-", "FAIL: reason for a point outside the plan"))
        bad.append(name)
    for name in sorted(set(reasons) & set(points)):
        if covers.get(name, 0) > 0:
            lines.append("%-40s %10d  %s" % (name, covers[name], "note: hit, its reason is stale"))
    hit = sum(1 for name in points if covers.get(name, 0) > 0)
    reasoned = sum(1 for name in points if covers.get(name, -1) == 0 and name in reasons)
    lines.append("")
    lines.append("plan cover points: %d of %d hit, %d not hit with a reason, %d failed" % (hit, len(points), reasoned, len(bad)))
    mine = [name for name in covers if block_of_point(name) == block]
    missed = sorted(name for name in mine if covers[name] == 0)
    lines.append("cover properties of the %s's checkers: %d of %d hit%s" % (
        BLOCK_TITLES.get(block, block), len(mine) - len(missed), len(mine), ", missed " + " ".join(missed) if missed else ""))
    return lines, bad


def shipped_files(block):
    source = BLOCK_RTL[block]
    if isinstance(source, str):
        with open(os.path.join(ROOT, source)) as handle:
            return [line.strip() for line in handle if line.strip().startswith("rtl/") and line.strip().endswith(".v")]
    files = []
    for pattern in source:
        files += sorted(os.path.relpath(path, ROOT) for path in glob.glob(os.path.join(ROOT, pattern)))
    return files


def summarise(block, points, exclusions):
    """Per RTL file: lines hit, lines, branches hit, branches, excluded."""
    files = shipped_files(block)
    table = {name: {"lines": {}, "branches": {}, "excluded": set()} for name in files}
    for (path, line, column, kind), (first, last, count) in points.items():
        name = os.path.relpath(os.path.join(ROOT, path), ROOT) if not os.path.isabs(path) else os.path.relpath(path, ROOT)
        if name not in table:
            continue
        entry = table[name]
        if (name, line) in exclusions:
            entry["excluded"].update(range(first, last + 1))
            continue
        for covered in range(first, last + 1):
            if (name, covered) in exclusions:
                entry["excluded"].add(covered)
                continue
            entry["lines"][covered] = entry["lines"].get(covered, 0) + count
        if kind in BRANCH_KINDS:
            branch = (line, column, kind)
            entry["branches"][branch] = entry["branches"].get(branch, 0) + count
    return table


def has_blocks(name):
    """A file of continuous assignments and instances alone has no points."""
    with open(os.path.join(ROOT, name)) as handle:
        return re.search(r"^\s*(always|initial)\b", handle.read(), re.M) is not None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def line_report(block, table, exclusions):
    """Lines of the block's file table, and its problems."""
    lines = [section_title(block, "lines"), ""]
    lines.append("%-28s %7s %7s %8s %7s %7s %8s %9s" % ("file", "lines", "hit", "line %", "branch", "hit", "branch %", "excluded"))
    totals = [0, 0, 0, 0, 0]
    problems = []
    for name in sorted(table):
        entry = table[name]
        line_total = len(entry["lines"])
        line_hit = sum(1 for count in entry["lines"].values() if count > 0)
        branch_total = len(entry["branches"])
        branch_hit = sum(1 for count in entry["branches"].values() if count > 0)
        excluded = len(entry["excluded"])
        if line_total == 0 and excluded == 0 and has_blocks(name):
            problems.append("%s has statement blocks but no coverage points" % name)
        for i, value in enumerate((line_total, line_hit, branch_total, branch_hit, excluded)):
            totals[i] += value
        lines.append(
            "%-28s %7d %7d %7.1f%% %7d %7d %7.1f%% %9d"
            % (os.path.basename(name), line_total, line_hit, percent(line_hit, line_total),
               branch_total, branch_hit, percent(branch_hit, branch_total), excluded)
        )
    line_pct = percent(totals[1], totals[0])
    branch_pct = percent(totals[3], totals[2])
    lines.append(
        "%-28s %7d %7d %7.1f%% %7d %7d %7.1f%% %9d"
        % ("total", totals[0], totals[1], line_pct, totals[2], totals[3], branch_pct, totals[4])
    )
    lines.append("")
    if totals[0] == 0 or totals[2] == 0:
        problems.append("no coverage points in the %s's RTL" % block)
    for label, value in (("lines", line_pct), ("branches", branch_pct)):
        verdict = "meets target" if value >= TARGET else "below target"
        lines.append("%s %s: %.1f%% against %.0f%%, %s" % (block, label, value, TARGET, verdict))
        if value < TARGET:
            problems.append("%s %s coverage %.1f%% is below %.0f%%" % (block, label[:-1] if label == "lines" else "branch", value, TARGET))
    listed = sorted((name, line) for (name, line) in exclusions if name in table)
    lines.append("%d lines listed in exclusions.tsv, %d left out with the points that start on them" % (len(listed), totals[4]))
    # A run of listed lines that no point starts on or spans has moved, so its
    # row is stale
    runs = []
    for name, line in listed:
        if runs and runs[-1][0] == name and runs[-1][2] == line - 1:
            runs[-1][2] = line
        else:
            runs.append([name, line, line])
    for name, first, last in runs:
        if not any(line in table[name]["excluded"] for line in range(first, last + 1)):
            problems.append("exclusion %s:%d-%d names no line with a coverage point" % (name, first, last))
    return lines, problems


def uncovered(tables, path):
    with open(path, "w") as handle:
        for table in tables:
            for name in sorted(table):
                entry = table[name]
                missed = sorted(line for line, count in entry["lines"].items() if count == 0)
                arms = sorted("%d %s" % (line, kind) for (line, _, kind), count in entry["branches"].items() if count == 0)
                handle.write("%s lines: %s\n" % (name, " ".join(map(str, missed))))
                handle.write("%s branches: %s\n" % (name, ", ".join(arms)))


def merge(files, merged):
    if not files:
        fail("the test runs wrote no coverage data for %s" % os.path.basename(merged))
    result = subprocess.run(["verilator_coverage", "--write", merged] + files, capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        fail("verilator_coverage could not merge: " + result.stderr.strip()[-400:])


# ============================================================================
# Main
# ============================================================================
def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage of the shipped RTL.")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1, help="test runs at once")
    parser.add_argument("--blocks", default=",".join(BLOCKS), help="decoder, sequencer, bposd or several, comma separated")
    parser.add_argument("--suites", default=SUITES, help="BLOCK:FOLDER of each testbench, comma separated")
    parser.add_argument("--reuse", action="store_true", help="read the data of an earlier make test")
    parser.add_argument("--report-only", action="store_true", help="report the merged data of an earlier run")
    args = parser.parse_args()
    begin = time.time()
    blocks = [block for block in BLOCKS if block in args.blocks.split(",")]
    if not blocks or set(args.blocks.split(",")) - set(BLOCKS):
        fail("--blocks takes %s" % " or ".join(BLOCKS))

    for tool in ("make", "verilator_coverage"):
        if shutil.which(tool) is None:
            fail("%s is not on PATH" % tool)
    exclusions = read_exclusions(EXCLUSIONS)
    os.makedirs(args.build, exist_ok=True)
    merged = {block: os.path.join(args.build, "coverage_%s.dat" % block) for block in blocks}
    problems = []
    counts = []

    # Data of the coverage runs, merged into one file per block
    if not args.report_only:
        suites = [suite for suite in parse_suites(args.suites) if suite[0] in blocks]
        for block in blocks:
            files = []
            for owner, folder in suites:
                if owner != block:
                    continue
                found, runs = collect(block, folder, args.reuse, args.jobs, problems)
                files += found
                counts.append("%s %d runs" % (folder, runs))
            merge(files, merged[block])
            subprocess.run(["verilator_coverage", "--write-info", os.path.join(args.build, "coverage_%s.info" % block), merged[block]],
                           capture_output=True)

    # Report, every section of each block
    lines = []
    tables = []
    for block in blocks:
        if not os.path.exists(merged[block]):
            fail("%s is missing" % merged[block])
        points, covers = read_points(merged[block])
        table = summarise(block, points, exclusions)
        tables.append(table)
        section, trouble = line_report(block, table, exclusions)
        lines += section
        problems += trouble
        section, bad = plan_report(block, covers)
        lines += section + [""]
        if bad:
            problems.append("%d cover points of the %s's plan are neither hit nor given a reason" % (
                len(bad), BLOCK_TITLES.get(block, block)))
    uncovered(tables, os.path.join(args.build, "uncovered.txt"))

    if args.report_only:
        lines.append("report of the merged data of an earlier run")
    else:
        lines.append("data of %s%s, wall time %.0f s" % (", ".join(counts), " from make test" if args.reuse else "",
                                                         time.time() - begin))

    text = "\n".join(lines) + "\n"
    sys.stdout.write(text)
    report_path = os.path.join(args.build, "report.txt")
    with open(report_path, "w") as handle:
        handle.write(text)

    # Every section must be in the written report
    with open(report_path) as handle:
        written = handle.read()
    for block in blocks:
        for part in ("lines", "plan"):
            if section_title(block, part) not in written:
                problems.append("the report lacks the section '%s'" % section_title(block, part))
    if problems:
        fail("; ".join(problems))
    return 0


if __name__ == "__main__":
    sys.exit(main())
