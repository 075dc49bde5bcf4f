#!/usr/bin/env python3
# ============================================================================
# coverage.py : line and branch coverage of the shipped RTL
# ============================================================================
"""Verilator's line coverage places a point on every statement block and on
every arm of an if, else and case, and none on a continuous assignment. A line
counts when a point spans it, and a branch is one arm."""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
COVERAGE_DIR = os.path.join(ROOT, "dv", "coverage")
DV_MAKEFILE = os.path.join(ROOT, "dv", "Makefile")
EXCLUSIONS = os.path.join(COVERAGE_DIR, "exclusions.tsv")
TEST_PLAN = os.path.join(ROOT, "doc", "test_plan.rst")
COVER_REASONS = os.path.join(COVERAGE_DIR, "cover_reasons.tsv")
DUMP_SOURCES = [os.path.join(COVERAGE_DIR, "cq_coverage_dump.sv"), os.path.join(COVERAGE_DIR, "cq_coverage_dump.cpp")]

TARGET = 90.0
CONFIGS = ["d5z", "d5x", "d17z", "d5z-m32"]
GROUPS = ("default", "smoke")
# Builds that run the named tests alone, not their default list
NAMED_TESTS = {"d5z-m32": ["seam_overflow"]}
BRANCH_KINDS = {"if", "else", "elsif", "case"}


def fail(message):
    print("error: " + message)
    sys.exit(1)


# ============================================================================
# Build and runs
# ============================================================================
def make_variable(name):
    command = ["make", "-s", "--no-print-directory", "-f", DV_MAKEFILE, "--eval", "print-%: ; $(info $($*))@:", "print-" + name]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not result.stdout.strip():
        fail("cannot read %s from dv/Makefile: %s" % (name, result.stderr.strip()))
    return result.stdout.strip()


def build(build_dir, config, vflags):
    target = os.path.join(build_dir, "top_" + config, "Vcq_decoder")
    command = ["make", "--no-print-directory", "-f", DV_MAKEFILE, "BUILD=" + build_dir, "VFLAGS=" + vflags, target]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(target):
        return None, (result.stdout + result.stderr).strip()[-2000:]
    return target, ""


def list_tests(binary, config):
    result = subprocess.run([binary, "+list"], capture_output=True, text=True)
    listed = []
    tests = []
    for line in result.stdout.splitlines():
        fields = line.split()
        if len(fields) == 2:
            listed.append(fields[0])
            if fields[1] in GROUPS:
                tests.append(fields[0])
    if result.returncode != 0:
        fail("%s +list exited with %d" % (binary, result.returncode))
    if config in NAMED_TESTS:
        missing = [name for name in NAMED_TESTS[config] if name not in listed]
        if missing:
            fail("%s +list lacks %s" % (binary, " ".join(missing)))
        return list(NAMED_TESTS[config])
    if not tests:
        fail("%s +list gave no tests" % binary)
    return tests


def run_test(binary, config, test, run_flags, data_dir, timeout):
    """(config, test, verdict) of one test run that writes its coverage files."""
    log_path = os.path.join(data_dir, "%s_%s.log" % (config, test))
    env = dict(os.environ, CQ_COVERAGE_PREFIX=os.path.join(data_dir, "%s_%s" % (config, test)))
    command = [binary] + shlex.split(run_flags) + ["+test=" + test]
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(command, cwd=data_dir, stdout=log, stderr=subprocess.STDOUT, env=env, timeout=timeout)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = None
    with open(log_path, errors="replace") as log:
        text = log.read()
    if code is None:
        return config, test, "time-out"
    if re.search(r"^PASS ", text, re.M) and code == 0:
        return config, test, "pass"
    return config, test, "fail (exit %s)" % code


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


# Cover properties of the bound checkers, by file and line, and by label
COVER_POINTS = {}
COVER_NAMES = {}


def read_points(path):
    """(file, line, column, kind) to (first line, last line, count)."""
    points = {}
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
                key = ("cover", os.path.normpath(fields["f"]), int(fields["l"]))
                COVER_POINTS[key[1:]] = COVER_POINTS.get(key[1:], 0) + int(match.group(2))
                name = fields.get("o", "")
                COVER_NAMES[name] = COVER_NAMES.get(name, 0) + int(match.group(2))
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
    return points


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
            if len(fields) != 3 or not fields[2].strip():
                fail("%s:%d: an exclusion is file, line and reason" % (path, number))
            first, _, last = fields[1].partition("-")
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


def plan_report(out_path):
    """Lines on the plan's cover points, and whether every one is hit or has a reason."""
    points = plan_points(TEST_PLAN)
    reasons = read_cover_reasons(COVER_REASONS)
    lines = ["", "Cover points of the test plan", ""]
    lines.append("%-40s %10s  %s" % ("point", "hits", "result"))
    bad = []
    for name in points:
        if name not in COVER_NAMES:
            lines.append("%-40s %10s  %s" % (name, "-", "FAIL: not in the coverage data"))
            bad.append(name)
        elif COVER_NAMES[name] > 0:
            lines.append("%-40s %10d  %s" % (name, COVER_NAMES[name], "hit"))
        elif name in reasons:
            lines.append("%-40s %10d  %s" % (name, 0, "not hit: " + reasons[name]))
        else:
            lines.append("%-40s %10d  %s" % (name, 0, "FAIL: not hit and no reason given"))
            bad.append(name)
    for name in sorted(set(reasons) - set(points)):
        lines.append("%-40s %10s  %s" % (name, "-", "FAIL: reason for a point outside the plan"))
        bad.append(name)
    hit = sum(1 for name in points if COVER_NAMES.get(name, 0) > 0)
    reasoned = sum(1 for name in points if COVER_NAMES.get(name, -1) == 0 and name in reasons)
    lines.append("")
    lines.append("plan cover points: %d of %d hit, %d not hit with a reason, %d failed" % (hit, len(points), reasoned, len(bad)))
    text = "\n".join(lines) + "\n"
    sys.stdout.write(text)
    with open(out_path, "a") as handle:
        handle.write(text)
    return not bad


def shipped_files():
    with open(os.path.join(ROOT, "rtl", "cq_decoder.f")) as handle:
        return [line.strip() for line in handle if line.strip().startswith("rtl/") and line.strip().endswith(".v")]


def summarise(points, exclusions):
    """Per RTL file: lines hit, lines, branches hit, branches, excluded."""
    files = shipped_files()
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


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(table, verdicts, elapsed, out_path, exclusions):
    lines = []
    lines.append("Line and branch coverage of the shipped RTL (target %.0f%%)" % TARGET)
    lines.append("")
    lines.append("%-28s %7s %7s %8s %7s %7s %8s %9s" % ("file", "lines", "hit", "line %", "branch", "hit", "branch %", "excluded"))
    totals = [0, 0, 0, 0, 0]
    for name in sorted(table):
        entry = table[name]
        line_total = len(entry["lines"])
        line_hit = sum(1 for count in entry["lines"].values() if count > 0)
        branch_total = len(entry["branches"])
        branch_hit = sum(1 for count in entry["branches"].values() if count > 0)
        excluded = len(entry["excluded"])
        for i, value in enumerate((line_total, line_hit, branch_total, branch_hit, excluded)):
            totals[i] += value
        lines.append(
            "%-28s %7d %7d %7.1f%% %7d %7d %7.1f%% %9d"
            % (
                os.path.basename(name),
                line_total,
                line_hit,
                percent(line_hit, line_total),
                branch_total,
                branch_hit,
                percent(branch_hit, branch_total),
                excluded,
            )
        )
    line_pct = percent(totals[1], totals[0])
    branch_pct = percent(totals[3], totals[2])
    lines.append(
        "%-28s %7d %7d %7.1f%% %7d %7d %7.1f%% %9d"
        % ("total", totals[0], totals[1], line_pct, totals[2], totals[3], branch_pct, totals[4])
    )
    lines.append("")
    if totals[0] == 0 or totals[2] == 0:
        fail("no coverage points in the shipped RTL")
    for label, value in (("lines", line_pct), ("branches", branch_pct)):
        verdict = "meets target" if value >= TARGET else "below target"
        lines.append("%s: %.1f%% against %.0f%%, %s" % (label, value, TARGET, verdict))
    missed = sorted("%s:%d" % (os.path.basename(f), l) for (f, l), count in COVER_POINTS.items() if count == 0)
    lines.append(
        "cover properties of the checkers: %d of %d hit%s"
        % (len(COVER_POINTS) - len(missed), len(COVER_POINTS), ", missed " + " ".join(missed) if missed else "")
    )
    failed = [v for v in verdicts if v[2] != "pass"]
    if not verdicts:
        lines.append("report of the merged data of an earlier run, %d excluded lines" % len(exclusions))
    else:
        lines.append(
            "%d test runs (%s), %d did not pass%s, %d excluded lines, %.0f s"
            % (
                len(verdicts),
                ", ".join(CONFIGS),
                len(failed),
                ": " + ", ".join("%s %s %s" % v for v in failed) if failed else "",
                len(exclusions),
                elapsed,
            )
        )
    text = "\n".join(lines) + "\n"
    sys.stdout.write(text)
    with open(out_path, "w") as handle:
        handle.write(text)
    problems = ["%s coverage %.1f%% is below %.0f%%" % (label, value, TARGET)
                for label, value in (("line", line_pct), ("branch", branch_pct)) if value < TARGET]
    problems += ["test run %s %s: %s" % verdict for verdict in failed]
    return problems


def uncovered(table, path):
    with open(path, "w") as handle:
        for name in sorted(table):
            entry = table[name]
            missed = sorted(line for line, count in entry["lines"].items() if count == 0)
            arms = sorted("%d %s" % (line, kind) for (line, _, kind), count in entry["branches"].items() if count == 0)
            handle.write("%s lines: %s\n" % (name, " ".join(map(str, missed))))
            handle.write("%s branches: %s\n" % (name, ", ".join(arms)))


# ============================================================================
# Main
# ============================================================================
def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage of the shipped RTL.")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds of one test run")
    parser.add_argument("--report-only", action="store_true", help="report the merged data of an earlier run")
    args = parser.parse_args()
    begin = time.time()

    for tool in ("make", "verilator", "verilator_coverage"):
        if shutil.which(tool) is None:
            fail("%s is not on PATH" % tool)
    exclusions = read_exclusions(EXCLUSIONS)
    data_dir = os.path.join(args.build, "data")
    merged = os.path.join(args.build, "coverage.dat")
    verdicts = []

    if not args.report_only:
        # Builds
        vflags = make_variable("VFLAGS") + " --coverage-line --coverage-user " + " ".join(DUMP_SOURCES)
        run_flags = make_variable("RUN_FLAGS")
        with concurrent.futures.ThreadPoolExecutor(max_workers=len(CONFIGS)) as pool:
            built = dict(zip(CONFIGS, pool.map(lambda c: build(args.build, c, vflags), CONFIGS)))
        for config, (binary, message) in built.items():
            if binary is None:
                print(message)
                fail("coverage build %s failed" % config)

        # Runs, one process per test
        if os.path.exists(data_dir):
            shutil.rmtree(data_dir)
        os.makedirs(data_dir)
        jobs = []
        for config in CONFIGS:
            for test in list_tests(built[config][0], config):
                jobs.append((built[config][0], config, test))
        jobs.sort(key=lambda job: job[1] != "d17z")
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            verdicts = list(
                pool.map(lambda job: run_test(job[0], job[1], job[2], run_flags, data_dir, args.timeout), jobs)
            )

        # Merge
        files = sorted(os.path.join(data_dir, name) for name in os.listdir(data_dir) if name.endswith(".dat"))
        if not files:
            fail("the test runs wrote no coverage data")
        result = subprocess.run(["verilator_coverage", "--write", merged] + files, capture_output=True, text=True)
        if result.returncode != 0 or not os.path.exists(merged):
            fail("verilator_coverage could not merge: " + result.stderr.strip()[-400:])
        subprocess.run(["verilator_coverage", "--write-info", os.path.join(args.build, "coverage.info"), merged], capture_output=True)

    if not os.path.exists(merged):
        fail("%s is missing" % merged)
    table = summarise(read_points(merged), exclusions)
    uncovered(table, os.path.join(args.build, "uncovered.txt"))
    problems = report(table, verdicts, time.time() - begin, os.path.join(args.build, "report.txt"), exclusions)
    if not plan_report(os.path.join(args.build, "report.txt")):
        problems.append("a cover point of the test plan is neither hit nor given a reason")
    if problems:
        fail("; ".join(problems))
    return 0


if __name__ == "__main__":
    sys.exit(main())
