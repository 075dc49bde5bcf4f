#!/usr/bin/env python3
# ============================================================================
# coverage.py : line and branch coverage of the shipped RTL
# ============================================================================
"""Verilator's line coverage places a point on every statement block and on
every arm of an if, else and case, and none on a continuous assignment. A line
counts when a point spans it, and a branch is one arm."""

import argparse
import concurrent.futures
import glob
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
SEQ_MAKEFILE = os.path.join(ROOT, "dv", "seq", "Makefile")
SYSTEM_MAKEFILE = os.path.join(ROOT, "dv", "system", "Makefile")
SEQ_KNOWN = os.path.join(ROOT, "dv", "seq", "known_failures.txt")
SYSTEM_KNOWN = os.path.join(ROOT, "dv", "system", "known_issues.tsv")
EXCLUSIONS = os.path.join(COVERAGE_DIR, "exclusions.tsv")
TEST_PLAN = os.path.join(ROOT, "doc", "test_plan.rst")
COVER_REASONS = os.path.join(COVERAGE_DIR, "cover_reasons.tsv")
DUMP_MODULE = [os.path.join(COVERAGE_DIR, "cq_coverage_dump.sv"), os.path.join(COVERAGE_DIR, "cq_coverage_dump.cpp")]
DUMP_DECODER = DUMP_MODULE + [os.path.join(COVERAGE_DIR, "cq_coverage_bind_decoder.sv")]
DUMP_SEQUENCER = DUMP_MODULE + [os.path.join(COVERAGE_DIR, "cq_coverage_bind_sequencer.sv")]

TARGET = 90.0
CONFIGS = ["d5z", "d5x", "d17z", "d5z-m32"]
GROUPS = ("default", "smoke")
# Builds that run the named tests alone, not their default list
NAMED_TESTS = {"d5z-m32": ["seam_overflow"]}
BRANCH_KINDS = {"if", "else", "elsif", "case"}
BLOCKS = ("decoder", "sequencer")
# Cover points of the sequencer carry this prefix, the decoder's do not
SEQ_PREFIX = "c_seq_"


def fail(message):
    print("error: " + message)
    sys.exit(1)


def section_title(block, part):
    return {"lines": "Line and branch coverage of the %s's RTL (target %.0f%%)" % (block, TARGET),
            "plan": "Cover points of the %s's test plan" % block}[part]


# ============================================================================
# Builds
# ============================================================================
def make_variable(makefile, name):
    command = ["make", "-s", "--no-print-directory", "-f", makefile, "--eval", "print-%: ; $(info $($*))@:", "print-" + name]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not result.stdout.strip():
        fail("cannot read %s from %s: %s" % (name, os.path.relpath(makefile, ROOT), result.stderr.strip()))
    return result.stdout.strip()


def with_build_jobs(vflags, jobs):
    if not jobs:
        return vflags
    if "--build-jobs" not in vflags:
        return vflags + " --build-jobs %d" % jobs
    return re.sub(r"--build-jobs\s+\d+", "--build-jobs %d" % jobs, vflags)


def make_target(makefile, target, variables):
    command = ["make", "--no-print-directory", "-f", makefile] + ["%s=%s" % item for item in variables.items()] + [target]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(target):
        return None, (result.stdout + result.stderr).strip()[-2000:]
    return target, ""


def build_jobs(build_dir, blocks, build_jobs_each):
    """(name, makefile, binary, make variables) of every coverage build."""
    jobs = []
    if "decoder" in blocks:
        vflags = with_build_jobs(make_variable(DV_MAKEFILE, "VFLAGS"), build_jobs_each)
        vflags += " --coverage-line --coverage-user " + " ".join(DUMP_DECODER)
        for config in CONFIGS:
            binary = os.path.join(build_dir, "top_" + config, "Vcq_decoder")
            jobs.append(("decoder " + config, DV_MAKEFILE, binary, {"BUILD": build_dir, "VFLAGS": vflags}))
    if "sequencer" in blocks:
        vflags = with_build_jobs(make_variable(SEQ_MAKEFILE, "VFLAGS"), build_jobs_each)
        vflags += " --coverage-line --coverage-user " + " ".join(DUMP_SEQUENCER)
        binary = os.path.join(build_dir, "seq", "rtl", "Vcq_sequencer")
        jobs.append(("sequencer", SEQ_MAKEFILE, binary, {"BUILD": os.path.join(build_dir, "seq"), "VFLAGS": vflags}))
        system = {"BUILD": os.path.join(build_dir, "system")}
        if build_jobs_each:
            system["JOBS"] = str(build_jobs_each)
        binary = os.path.join(build_dir, "system", "cov", "Vcq_system_top")
        jobs.append(("system", SYSTEM_MAKEFILE, binary, system))
    # Largest builds first, so that a limit on builds at once does not leave
    # one of them to the end
    order = {"system": 0, "decoder d17z": 1, "sequencer": 2}
    jobs.sort(key=lambda job: order.get(job[0], 3))
    return jobs


# ============================================================================
# Test lists and runs
# ============================================================================
def list_decoder_tests(binary, config):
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


def list_names(binary):
    result = subprocess.run([binary, "+list"], capture_output=True, text=True)
    names = [line.strip() for line in result.stdout.splitlines() if re.match(r"^[a-z0-9_]+$", line.strip())]
    if result.returncode != 0 or not names:
        fail("%s +list gave no tests (exit %d)" % (binary, result.returncode))
    return names


def known_names(path):
    """Test names of a known-failure list, first field of each row."""
    if not os.path.exists(path):
        fail("%s is missing" % path)
    names = set()
    with open(path) as handle:
        for text in handle:
            if text.strip() and not text.startswith("#"):
                names.add(text.split()[0])
    return names


def run_test(run, run_flags, data_dir, timeout):
    """(block, config, test, verdict) of one test run that writes its coverage files."""
    block, config, binary, test, known = run
    label = "%s_%s" % (config, test)
    work = os.path.join(data_dir, label)
    os.makedirs(work)
    log_path = os.path.join(data_dir, label + ".log")
    env = dict(os.environ, CQ_COVERAGE_PREFIX=os.path.join(work, "coverage"))
    command = [binary] + shlex.split(run_flags[block if block == "decoder" else config]) + ["+test=" + test]
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(command, cwd=work, stdout=log, stderr=subprocess.STDOUT, env=env, timeout=timeout)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = None
    with open(log_path, errors="replace") as log:
        text = log.read()
    if code is None:
        return block, config, test, "time-out"
    if re.search(r"^PASS ", text, re.M) and code == 0:
        return block, config, test, "pass"
    if test in known and re.search(r"^FAIL ", text, re.M) and re.search(r"^\d+ passed, \d+ failed$", text, re.M):
        return block, config, test, "known failure"
    return block, config, test, "fail (exit %s)" % code


def plan_runs(built, blocks):
    runs = []
    if "decoder" in blocks:
        for config in CONFIGS:
            binary = built["decoder " + config]
            runs.extend(("decoder", config, binary, test, set()) for test in list_decoder_tests(binary, config))
    if "sequencer" in blocks:
        known = known_names(SEQ_KNOWN)
        binary = built["sequencer"]
        runs.extend(("sequencer", "seq", binary, test, known) for test in list_names(binary))
        # The system list names runs of the lockstep build, top_CASE
        known = {name[4:] for name in known_names(SYSTEM_KNOWN) if name.startswith("top_")}
        binary = built["system"]
        listed = set(list_names(binary))
        # The cases of make test; the stream and burst runs reach no line or
        # point beyond them and this testbench, and take longest
        cases = make_variable(SYSTEM_MAKEFILE, "CASES").split()
        missing = [case for case in cases if case not in listed]
        if missing:
            fail("%s +list lacks %s" % (binary, " ".join(missing)))
        runs.extend(("sequencer", "system", binary, case, known) for case in cases)
    # Longest runs first, so that they overlap the short ones
    order = {"system": 0, "d17z": 1, "seq": 2}
    runs.sort(key=lambda run: order.get(run[1], 3))
    return runs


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
    return "sequencer" if name.startswith(SEQ_PREFIX) else "decoder"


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
        block, len(mine) - len(missed), len(mine), ", missed " + " ".join(missed) if missed else ""))
    return lines, bad


def shipped_files(block):
    if block == "decoder":
        with open(os.path.join(ROOT, "rtl", "cq_decoder.f")) as handle:
            return [line.strip() for line in handle if line.strip().startswith("rtl/") and line.strip().endswith(".v")]
    files = sorted(os.path.relpath(path, ROOT) for path in glob.glob(os.path.join(ROOT, "rtl", "cq_seq_*.v")))
    return files + ["rtl/cq_sequencer.v"]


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
    parser.add_argument("--builds", type=int, default=0, help="builds at once, 0 for all")
    parser.add_argument("--build-jobs", type=int, default=0, help="compile jobs of each build, 0 for the makefiles' own")
    parser.add_argument("--blocks", default=",".join(BLOCKS), help="decoder, sequencer or both, comma separated")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds of one test run")
    parser.add_argument("--report-only", action="store_true", help="report the merged data of an earlier run")
    args = parser.parse_args()
    begin = time.time()
    blocks = [block for block in BLOCKS if block in args.blocks.split(",")]
    if not blocks or set(args.blocks.split(",")) - set(BLOCKS):
        fail("--blocks takes %s" % " or ".join(BLOCKS))

    for tool in ("make", "verilator", "verilator_coverage"):
        if shutil.which(tool) is None:
            fail("%s is not on PATH" % tool)
    exclusions = read_exclusions(EXCLUSIONS)
    data_dir = os.path.join(args.build, "data")
    merged = {block: os.path.join(args.build, "coverage_%s.dat" % block) for block in blocks}
    verdicts = []
    timing = []

    if not args.report_only:
        # Builds
        jobs = build_jobs(args.build, blocks, args.build_jobs)
        workers = args.builds if args.builds > 0 else len(jobs)
        step = time.time()
        with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
            results = list(pool.map(lambda job: make_target(job[1], job[2], job[3]), jobs))
        built = {}
        for job, (binary, message) in zip(jobs, results):
            if binary is None:
                print(message)
                fail("coverage build %s failed" % job[0])
            built[job[0]] = binary
        timing.append("builds %.0f s" % (time.time() - step))

        # Runs, one process per test
        step = time.time()
        if os.path.exists(data_dir):
            shutil.rmtree(data_dir)
        os.makedirs(data_dir)
        run_flags = {"decoder": make_variable(DV_MAKEFILE, "RUN_FLAGS")}
        if "sequencer" in blocks:
            run_flags["seq"] = make_variable(SEQ_MAKEFILE, "RUN_FLAGS")
            run_flags["system"] = make_variable(SYSTEM_MAKEFILE, "RUN_FLAGS")
        runs = plan_runs(built, blocks)
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            verdicts = list(pool.map(lambda run: run_test(run, run_flags, data_dir, args.timeout), runs))
        timing.append("runs %.0f s" % (time.time() - step))

        # Merge, one file per block
        for block in blocks:
            files = sorted(glob.glob(os.path.join(data_dir, "*", "*.dat")))
            mine = [path for path in files if (os.path.basename(os.path.dirname(path)).split("_")[0] in ("seq", "system")) == (block == "sequencer")]
            merge(mine, merged[block])
            subprocess.run(["verilator_coverage", "--write-info", os.path.join(args.build, "coverage_%s.info" % block), merged[block]],
                           capture_output=True)

    # Report, every section of each block
    lines = []
    problems = []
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
            problems.append("%d cover points of the %s's plan are neither hit nor given a reason" % (len(bad), block))
    uncovered(tables, os.path.join(args.build, "uncovered.txt"))

    failed = [verdict for verdict in verdicts if verdict[3] not in ("pass", "known failure")]
    known = [verdict for verdict in verdicts if verdict[3] == "known failure"]
    if not verdicts:
        lines.append("report of the merged data of an earlier run")
    else:
        lines.append("%d test runs, %d did not pass%s" % (len(verdicts), len(failed),
                     ": " + ", ".join("%s %s %s" % verdict[1:] for verdict in failed) if failed else ""))
        if known:
            lines.append("known failures, listed with their reasons: " + ", ".join("%s %s" % verdict[1:3] for verdict in known))
        lines.append("wall time %.0f s (%s)" % (time.time() - begin, ", ".join(timing)))
    problems += ["test run %s %s: %s" % verdict[1:] for verdict in failed]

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
