#!/usr/bin/env python3
# ============================================================================
# run.py : runs every mutant of the table against its test
# ============================================================================
"""A row is killed when a test that passes on the unchanged RTL fails on the
copy, by a mismatch, the cycle watchdog, a bound assertion or a crash. A build
error and a wall-clock time-out are no kill. The test column may name several
runs joined by + (top_d5z_all+top_d5x_all); any one of them kills the row, each
judged against its own baseline, and they run in table order. Sequencer rows
(seq_d17_all) build through dv/seq/Makefile, BP+OSD rows (bp_c1z_all, or
bp_c1z_NAME for one test) through dv/bposd/Makefile, the decoder's through
dv/Makefile.
The kill column names the test that killed the row on its last recorded run,
as RUN:TEST. That test runs first and alone, and only when it does not kill
does the whole run follow, which stops at its first failing test. The baseline
is taken from the shared builds and logs of make test. A row whose waiver
column begins "equivalent, proved by make -C dv/mutants equiv-ID" runs that
target in place of its test, and is equivalent only when the target exits 0."""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WORK = os.path.join(ROOT, "build", "mutants")
DV_MAKEFILE = os.path.join(ROOT, "dv", "Makefile")
SEQ_MAKEFILE = os.path.join(ROOT, "dv", "seq", "Makefile")
BP_MAKEFILE = os.path.join(ROOT, "dv", "bposd", "Makefile")
MUTANTS_DIR = os.path.join(ROOT, "dv", "mutants")

COLUMNS = ["id", "file", "line", "unit", "class", "operator", "old", "new", "test", "waiver", "kill"]

# Makefile, build folder in the copy and binary of each kind of run
KINDS = {
    "top": (DV_MAKEFILE, "dv", "top_%s/Vcq_decoder"),
    "engine": (DV_MAKEFILE, "dv", "engine_%s/Vcq_cluster_engine"),
    "seq": (SEQ_MAKEFILE, "dv", "rtl/Vcq_sequencer"),
    "bp": (BP_MAKEFILE, "dv", "%s/Vcq_bposd"),
}

# dv/seq/Makefile builds the sequencer at its shipped size only.
SEQ_CONFIGS = {"d17"}

# dv/bposd/Makefile builds each code (c0, c1) with each check type (z, x).
BP_CONFIGS = {"c0z", "c0x", "c1z", "c1x"}

# Options of the copies' builds, which run few tests each: fast code at -O1
# and slow code at the makefiles' -O0. Modules are kept apart and their files
# are not grouped, so a one-line fault changes only its own module's files
# and the compiler cache serves the rest. The precompiled header is left out
# because it is rebuilt in every copy and would defeat the cache.
COPY_OPT = "-O1"
COPY_VFLAGS = ' -fno-inline --output-groups 0 -MAKEFLAGS "VK_PCH_I_FAST= VK_PCH_I_SLOW="'

# Logs of make test that serve as the baseline of a run, under build/
SHARED_LOGS = {"seq_d17_all": "seq/logs/run_d17.log"}
SHARED_LOGS.update({"bp_%s_all" % config: "bposd/logs/run_%s.log" % config for config in BP_CONFIGS})
KILLS = os.path.join(WORK, "kills.tsv")
SHARED = {"top": "build/dv", "engine": "build/dv", "seq": "build/seq", "bp": "build/bposd"}

# Unit name prefixes of each block, for --block; a unit that matches none is
# the decoder's
BLOCK_UNITS = {"sequencer": ("cq_seq_", "cq_sequencer"), "bposd": ("cq_bp_", "cq_osd_", "cq_bposd")}
BLOCKS = ("decoder",) + tuple(BLOCK_UNITS)

RESULT_LINE = re.compile(r"^(PASS|FAIL) (\S+)")
CLOSING_LINE = re.compile(r"^\d+ passed, \d+ failed$")
REASON_LINE = re.compile(r"(error at cycle.*|watchdog.*|mismatch.*|%Error.*|Assertion failed.*)")
SEQ_REASON_LINE = re.compile(r"^\s+(MISMATCH .*|\S+ seed \d+ cycle \d+: .*)")
PROOF_TEXT = re.compile(r"^equivalent, proved by make -C dv/mutants (equiv-[\w-]+)\b")


# ============================================================================
# Table
# ============================================================================
def read_table(path):
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            fields = text.split("\t")
            if fields[0] == "id":
                if fields != COLUMNS:
                    raise SystemExit("error: %s:%d: columns are not %s" % (path, number, " ".join(COLUMNS)))
                continue
            if len(fields) != len(COLUMNS):
                raise SystemExit("error: %s:%d: %d fields, expected %d" % (path, number, len(fields), len(COLUMNS)))
            rows.append(dict(zip(COLUMNS, fields)))
    if not rows:
        raise SystemExit("error: %s holds no rows" % path)
    return rows


def tests_of(row):
    """The tests of a row, in table order; several are joined by +."""
    names = row["test"].split("+")
    if any(not name for name in names):
        raise SystemExit("error: row %s: empty test in %s" % (row["id"], row["test"]))
    return names


def kill_of(row):
    """(run, test) of the kill column, or None when it is empty."""
    text = row.get("kill", "-")
    if text in ("", "-"):
        return None
    name, _, test = text.partition(":")
    if not test or name not in tests_of(row):
        raise SystemExit("error: row %s: kill %s is not RUN:TEST of a run in its test column" % (row["id"], text))
    return name, test


def split_test(name):
    """top_d5z_all gives (top, d5z, all), as the run names of dv/Makefile."""
    parts = name.split("_", 2)
    if len(parts) != 3 or parts[0] not in KINDS:
        raise SystemExit("error: test %s is not KIND_CONFIG_TEST" % name)
    if parts[0] == "seq" and parts[1] not in SEQ_CONFIGS:
        raise SystemExit("error: test %s: the sequencer builds as %s only" % (name, ", ".join(sorted(SEQ_CONFIGS))))
    if parts[0] == "bp" and parts[1] not in BP_CONFIGS:
        raise SystemExit("error: test %s: BP+OSD builds are %s" % (name, ", ".join(sorted(BP_CONFIGS))))
    return parts[0], parts[1], parts[2]


def proof_of(row):
    """The make target that proves the row equivalent, or None."""
    match = PROOF_TEXT.match(row["waiver"])
    if match and match.group(1) != "equiv-" + row["id"]:
        raise SystemExit("error: row %s names the proof %s" % (row["id"], match.group(1)))
    return match.group(1) if match else None


def block_of(unit):
    return next((block for block, prefixes in BLOCK_UNITS.items() if unit.startswith(prefixes)), "decoder")


# ============================================================================
# Build and run through dv/Makefile and dv/seq/Makefile
# ============================================================================
def make_variable(name, makefile=DV_MAKEFILE):
    command = ["make", "-s", "--no-print-directory", "-f", makefile, "--eval", "print-%: ; $(info $($*))@:", "print-" + name]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not result.stdout.strip():
        raise SystemExit(
            "error: cannot read %s from %s: %s" % (name, os.path.relpath(makefile, ROOT), result.stderr.strip())
        )
    return result.stdout.strip()


def prepare(copy_dir):
    """A copy of rtl/ beside links to the sources that the makefiles read from ROOT."""
    if os.path.exists(copy_dir):
        shutil.rmtree(copy_dir)
    os.makedirs(copy_dir)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(copy_dir, "rtl"))
    for name in ("include", "tools"):
        os.symlink(os.path.join(ROOT, name), os.path.join(copy_dir, name))


def kinds_of(names):
    return {split_test(name)[0] for name in names}


def binary_of(copy_dir, kind, config):
    _, folder, program = KINDS[kind]
    return os.path.join(copy_dir, folder, program % config if "%s" in program else program)


def build(copy_dir, kind, config, vflags, timeout):
    """(ok, message) of one build of the copy through the kind's makefile.

    The copies build without coverage, and with the faster compile of
    MUTANT_CXX_OPT, because a row runs few tests."""
    makefile, folder, _ = KINDS[kind]
    target = binary_of(copy_dir, kind, config)
    command = [
        "make",
        "--no-print-directory",
        "-f",
        makefile,
        "ROOT=" + copy_dir,
        "BUILD=" + os.path.join(copy_dir, folder),
        "VFLAGS=" + vflags,
        "COVERAGE_CONFIGS=",
        "COVERAGE_BUILDS=",
        target,
    ]
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, "build time-out after %d s" % timeout
    if result.returncode != 0 or not os.path.exists(target):
        lines = [line for line in (result.stdout + result.stderr).splitlines() if "%Error" in line or "error:" in line]
        return False, (lines[0] if lines else "build failed").strip()[:160]
    return True, ""


def read_log(path):
    """Results of a finished log in run order, and whether it closed."""
    tests = {}
    closed = False
    with open(path, errors="replace") as handle:
        for line in handle:
            line = line.rstrip("\n")
            match = RESULT_LINE.match(line)
            if match:
                tests[match.group(2)] = match.group(1)
            closed = closed or bool(CLOSING_LINE.match(line))
    return tests, closed


def run(copy_dir, kind, config, test, run_flags, timeout, log_name, stop_on=None, binary=None):
    """(status, tests, reasons, reason): status is done, crashed, stopped or timeout.

    With stop_on, the run ends at the first of those tests that fails, since
    that failure already decides the row."""
    command = [binary or binary_of(copy_dir, kind, config)] + shlex.split(run_flags) + ["+test=" + test]
    log_path = os.path.join(copy_dir, log_name)
    tests = {}
    reasons = {}
    current = []
    text = []
    state = {"timeout": False}
    with open(log_path, "w") as log:
        process = subprocess.Popen(
            command, cwd=copy_dir, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, errors="replace"
        )

        def expire():
            state["timeout"] = True
            process.kill()

        timer = threading.Timer(timeout, expire)
        timer.start()
        stopped = False
        try:
            for line in process.stdout:
                log.write(line)
                line = line.rstrip("\n")
                text.append(line)
                match = RESULT_LINE.match(line)
                if match:
                    tests[match.group(2)] = match.group(1)
                    reasons[match.group(2)] = next((r for r in current if r), "")
                    current = []
                    if stop_on is not None and match.group(1) == "FAIL" and match.group(2) in stop_on:
                        stopped = True
                        process.kill()
                        break
                else:
                    found = SEQ_REASON_LINE.match(line) if kind == "seq" else None
                    found = found or REASON_LINE.search(line)
                    current.append(found.group(1).strip()[:160] if found else "")
            code = process.wait()
        finally:
            timer.cancel()
    if stopped:
        return "stopped", tests, reasons, ""
    if state["timeout"]:
        return "timeout", tests, reasons, "wall-clock time-out after %d s" % timeout
    closed = any(CLOSING_LINE.match(line) for line in text)
    if not closed or code not in (0, 1):
        tail = next((line for line in reversed(text) if line.strip()), "no output")
        return "crashed", tests, reasons, "exit %s: %s" % (code, tail.strip()[:160])
    return "done", tests, reasons, ""


# ============================================================================
# Baseline
# ============================================================================
def shared_binary(kind, config):
    _, _, program = KINDS[kind]
    return os.path.join(ROOT, SHARED[kind], program % config if "%s" in program else program)


def baseline(tests_needed, run_flags, args):
    """Per test name, the tests that pass on the unchanged RTL in run order,
    or None, and a note.

    The binaries are those of make test, built by its makefiles when they are
    not up to date, and a log of make test newer than its binary is read in
    place of a run."""
    copy_dir = os.path.join(WORK, "baseline")
    if os.path.exists(copy_dir):
        shutil.rmtree(copy_dir)
    os.makedirs(copy_dir)
    passing = {}
    for name in sorted(tests_needed):
        kind, config, test = split_test(name)
        makefile = KINDS[kind][0]
        binary = shared_binary(kind, config)
        if not os.path.exists(makefile):
            passing[name] = (None, "baseline does not build: " + missing_makefile(kind))
            continue
        current = subprocess.run(["make", "-q", "--no-print-directory", "-f", makefile, binary], cwd=ROOT,
                                 capture_output=True).returncode == 0
        if not current:
            result = subprocess.run(["make", "--no-print-directory", "-f", makefile, binary], cwd=ROOT,
                                    capture_output=True, text=True)
            if result.returncode != 0 or not os.path.exists(binary):
                lines = [line for line in (result.stdout + result.stderr).splitlines() if "rror" in line]
                passing[name] = (None, "baseline does not build: " + (lines[0] if lines else "build failed")[:160])
                continue
        log = os.path.join(ROOT, "build", SHARED_LOGS.get(name, "dv/logs/%s.log" % name))
        tests, closed = {}, False
        if os.path.exists(log) and os.path.getmtime(log) >= os.path.getmtime(binary):
            tests, closed = read_log(log)
        status, reason = "done", ""
        if not closed:
            log = os.path.join(copy_dir, name + ".log")
            status, tests, _, reason = run(copy_dir, kind, config, test, run_flags[kind], args.timeout, name + ".log",
                                           binary=binary)
        good = [test_name for test_name, result in tests.items() if result == "PASS"]
        failing = sorted(test_name for test_name, result in tests.items() if result == "FAIL")
        note = "from " + os.path.relpath(log, ROOT)
        if status != "done":
            note = "baseline %s: %s" % (status, reason)
        elif failing:
            note += ", fails on the unchanged RTL, not counted: " + ", ".join(failing)
        passing[name] = (good if good else None, note)
    return passing


# ============================================================================
# One mutant
# ============================================================================
def mutate(row, run_flags, vflags, passing, args):
    begin = time.time()
    result = dict(row)
    result.update(status="", detail="", seconds=0.0, found="-")
    copy_dir = os.path.join(WORK, row["id"])

    # A proved row runs its proof, and its test is not built
    target = proof_of(row)
    if target:
        status, detail = prove(target, args)
        result.update(status=status, detail=detail)
        return finish(result, begin)

    prepare(copy_dir)
    if not apply(row, copy_dir):
        result.update(status="line gone", detail="line %s is not the old text" % row["line"])
        return finish(result, begin)

    # Build and run each test, the run of the recorded kill first; the first
    # that kills decides the row
    kill = kill_of(row)
    names = tests_of(row)
    if kill:
        names = [kill[0]] + [name for name in names if name != kill[0]]
    verdicts = []
    for name in names:
        verdict = judge(copy_dir, name, run_flags, vflags, passing, args, kill[1] if kill and kill[0] == name else None)
        verdicts.append((name, verdict[:2]))
        if verdict[0] == "killed":
            if verdict[2]:
                result["found"] = "%s:%s" % (name, verdict[2])
            break
    killed = [(name, v) for name, v in verdicts if v[0] == "killed"]
    several = "+" in row["test"]
    if killed:
        name, (status, detail) = killed[0]
        result.update(status=status, detail=(name + ": " + detail) if several else detail)
    else:
        # A row survives only when every test ran to its end
        order = ("does not build", "no baseline", "timeout", "survived")
        status = min((v[0] for _, v in verdicts), key=order.index)
        details = [(name + ": " + v[1]) if several else v[1] for name, v in verdicts if v[0] == status]
        result.update(status=status, detail="; ".join(details))
    if not args.keep:
        shutil.rmtree(os.path.join(copy_dir, "dv"), ignore_errors=True)
    return finish(result, begin)


def apply(row, copy_dir):
    """Writes the row's new line into the copy; False when the old line is gone."""
    path = os.path.join(copy_dir, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return False
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def prove(target, args):
    """(status, detail) of a row's equivalence target: equivalent on exit 0 only."""
    command = ["make", "--no-print-directory", "-C", MUTANTS_DIR, target]
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=args.build_timeout)
    except subprocess.TimeoutExpired:
        return "not proved", "make %s: time-out after %d s" % (target, args.build_timeout)
    lines = [line.strip() for line in (result.stdout + result.stderr).splitlines() if line.strip()]
    if result.returncode != 0:
        causes = [line for line in lines if re.match(r"^(error:|FAIL |\S+\.sh: |(netlists|rtl): exit)", line)]
        cause = causes[0] if causes else (lines[-1] if lines else "no output")
        return "not proved", "make %s: exit %d, %s" % (target, result.returncode, cause[:160])
    checks = [line for line in lines if re.match(r"^(netlists|rtl): exit 0,", line)]
    return "equivalent", "make %s: %d checks exit 0" % (target, len(checks))


def judge(copy_dir, name, run_flags, vflags, passing, args, first=None):
    """(status, detail, killing test) of one test of a row on the mutated copy.

    With first, that test runs alone before the whole run."""
    kind, config, test = split_test(name)
    if vflags[kind] is None:
        return "no baseline", missing_makefile(kind), None
    ok, message = build(copy_dir, kind, config, vflags[kind], args.build_timeout)
    if not ok:
        # A build that fails on the unchanged RTL as well says nothing of the row.
        good, note = passing.result()[name]
        if good is None and note.startswith("baseline does not build"):
            return "no baseline", note, None
        return "does not build", message, None
    good, note = passing.result()[name]
    if good is None:
        return "no baseline", note, None

    # The recorded kill alone; a time-out or a pass leaves the row to the whole run
    if first in good:
        status, tests, reasons, reason = run(
            copy_dir, kind, config, first, run_flags[kind], args.timeout, name + ".kill.log", {first}
        )
        if status == "stopped" or tests.get(first) == "FAIL":
            why = reasons.get(first)
            return "killed", "%s%s" % (first, ": " + why if why else ""), first
        if status == "crashed":
            return "killed", "simulation crashed in %s, %s" % (first, reason), first

    # Run; a failure seen before a time-out still kills
    status, tests, reasons, reason = run(
        copy_dir, kind, config, test, run_flags[kind], args.timeout, name + ".log", set(good)
    )
    if status in ("timeout", "stopped"):
        failed = [test_name for test_name in good if tests.get(test_name) == "FAIL"]
    else:
        failed = [test_name for test_name in good if tests.get(test_name) != "PASS"]
    if status == "timeout" and not failed:
        return "timeout", reason, None
    if failed:
        first = failed[0]
        why = reasons.get(first) or ("not reached, " + reason if status == "crashed" else "")
        names = first if len(failed) == 1 else "%s and %d more" % (first, len(failed) - 1)
        if status == "timeout":
            names += " (later tests cut by the wall-clock time-out)"
        return "killed", "%s%s" % (names, ": " + why if why else ""), first
    if status == "crashed":
        return "killed", "simulation crashed, " + reason, None
    return "survived", "%d tests pass" % len(good), None


def missing_makefile(kind):
    return "%s is missing" % os.path.relpath(KINDS[kind][0], ROOT)


def finish(result, begin):
    result["seconds"] = time.time() - begin
    return result


# ============================================================================
# Report
# ============================================================================
def report(results, passing, elapsed, out):
    lines = []
    for name, (good, note) in sorted(passing.items()):
        count = len(good) if good else 0
        lines.append("baseline %s: %d tests pass%s" % (name, count, ", " + note if note else ""))
    lines.append("")
    lines.append("%-4s %-18s %-7s %-16s %-15s %6s  %s" % ("id", "unit", "class", "operator", "result", "time", "detail"))
    for result in results:
        status = result["status"]
        if status == "survived" and result["waiver"] not in ("", "-"):
            status = "survived, waived"
        lines.append(
            "%-4s %-18s %-7s %-16s %-15s %5.0fs  %s"
            % (
                result["id"],
                result["unit"],
                result["class"],
                result["operator"],
                status,
                result["seconds"],
                result["detail"],
            )
        )
    survivors = [r for r in results if r["status"] != "killed"]
    survivors.sort(key=lambda r: r["status"] == "equivalent")
    if survivors:
        lines.append("")
        lines.append("not killed:")
        for result in survivors:
            lines.append("  %s %s:%s %s" % (result["id"], result["file"], result["line"], result["status"]))
            lines.append("    old: %s" % result["old"])
            lines.append("    new: %s" % result["new"])
            if proof_of(result):
                lines.append("    proof: %s" % result["waiver"])
            elif result["waiver"] not in ("", "-"):
                lines.append("    waiver: %s" % result["waiver"])

    killed = sum(1 for r in results if r["status"] == "killed")
    equivalent = sum(1 for r in results if r["status"] == "equivalent")
    waived = sum(1 for r in results if r["status"] == "survived" and r["waiver"] not in ("", "-"))
    duds = sum(1 for r in results if r["status"] in ("does not build", "line gone"))
    failed = len(results) - killed - equivalent - waived - duds
    lines.append("")
    lines.append(
        "%d killed, %d proved equivalent, %d not proved, %d survived, %d waived, %d timed out, "
        "%d without baseline, %d do not build, %d lines gone, %.0f s"
        % (
            killed,
            equivalent,
            sum(1 for r in results if r["status"] == "not proved"),
            sum(1 for r in results if r["status"] == "survived") - waived,
            waived,
            sum(1 for r in results if r["status"] == "timeout"),
            sum(1 for r in results if r["status"] == "no baseline"),
            sum(1 for r in results if r["status"] == "does not build"),
            sum(1 for r in results if r["status"] == "line gone"),
            elapsed,
        )
    )
    if duds:
        lines.append("rows that do not build or whose line is gone must leave the table")
    lines.append("%d passed, %d failed" % (killed + equivalent, failed))
    text = "\n".join(lines) + "\n"
    sys.stdout.write(text)
    with open(out, "w") as handle:
        handle.write(text)
    return failed == 0 and duds == 0


def record(path):
    """Rewrites the kill column of the table from the last run's kills, every
    other field and line as it was."""
    if not os.path.exists(KILLS):
        print("error: %s is missing, run make mutants first" % KILLS)
        return 1
    with open(KILLS) as handle:
        kills = dict(line.rstrip("\n").split("\t") for line in handle if line.strip())
    lines = []
    changed = 0
    with open(path) as handle:
        for text in handle:
            fields = text.rstrip("\n").split("\t")
            if not text.startswith("#") and len(fields) == len(COLUMNS) and fields[0] in kills:
                changed += fields[-1] != kills[fields[0]]
                fields[-1] = kills[fields[0]]
                text = "\t".join(fields) + "\n"
            lines.append(text)
    with open(path, "w") as handle:
        handle.writelines(lines)
    print("%d kills written, %d changed" % (len(kills), changed))
    return 0


def main():
    parser = argparse.ArgumentParser(description="Run the mutant table.")
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1, help="mutants at once")
    parser.add_argument("--only", default="", help="comma separated row ids")
    parser.add_argument("--units", default="", help="comma separated units whose rows run")
    parser.add_argument("--block", default="", choices=("",) + BLOCKS, help="rows of one block only")
    # Wide limits, because make ci runs the mutants beside the other steps and a
    # time-out is never a kill.
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock seconds of one test run")
    parser.add_argument("--build-timeout", type=int, default=2400, help="wall-clock seconds of one build")
    parser.add_argument("--keep", action="store_true", help="keep the build folders of the mutants")
    parser.add_argument("--results", default=os.path.join(WORK, "results.txt"))
    parser.add_argument("--apply-to", default="", help="write a copy of rtl/ with the row of --only applied, and stop")
    parser.add_argument("--record", action="store_true", help="write the kills of the last run into the kill column")
    args = parser.parse_args()

    if args.record:
        return record(args.table)

    if args.apply_to:
        rows = [row for row in read_table(args.table) if row["id"] == args.only]
        if len(rows) != 1:
            print("error: --apply-to needs --only with one row id of the table")
            return 1
        prepare(os.path.abspath(args.apply_to))
        if not apply(rows[0], os.path.abspath(args.apply_to)):
            print("error: row %s: line %s of %s is not the old text" % (args.only, rows[0]["line"], rows[0]["file"]))
            return 1
        print("row %s applied to %s" % (args.only, os.path.join(args.apply_to, rows[0]["file"])))
        return 0

    # The copies share the compiler cache of make mutants when run.py is run
    # on its own.
    if shutil.which("ccache"):
        os.environ.setdefault("OBJCACHE", "ccache")
        os.environ.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
        os.environ.setdefault("CCACHE_BASEDIR", ROOT)

    begin = time.time()
    for tool in ("make", "verilator"):
        if shutil.which(tool) is None:
            print("error: %s is not on PATH" % tool)
            print("0 passed, 1 failed")
            return 1
    rows = read_table(args.table)
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if args.units:
        wanted = set(args.units.split(","))
        rows = [row for row in rows if row["unit"] in wanted]
    if args.block:
        rows = [row for row in rows if block_of(row["unit"]) == args.block]
    if not rows:
        print("error: no row selected")
        print("0 passed, 1 failed")
        return 1

    # One build at a time per job, so each build compiles on one core. A kind
    # whose makefile is missing has no flags, and its rows have no baseline.
    needed = {name for row in rows if not proof_of(row) for name in tests_of(row)}
    run_flags = {}
    full_vflags = {}
    vflags = {}
    for kind in sorted(kinds_of(needed)):
        makefile = KINDS[kind][0]
        if not os.path.exists(makefile):
            run_flags[kind] = full_vflags[kind] = vflags[kind] = None
            continue
        run_flags[kind] = make_variable("RUN_FLAGS", makefile)
        full_vflags[kind] = make_variable("VFLAGS", makefile)
        vflags[kind] = re.sub(r"--build-jobs\s+\d+", "--build-jobs 1", full_vflags[kind])
        vflags[kind] = re.sub(r"\bOPT_(FAST|GLOBAL)=[^\s\"']+", lambda m: "OPT_%s=%s" % (m.group(1), COPY_OPT), vflags[kind])
        vflags[kind] += COPY_VFLAGS
    os.makedirs(WORK, exist_ok=True)

    # The baseline builds beside the first mutants and is waited for before judging
    with concurrent.futures.ThreadPoolExecutor(max_workers=1) as single:
        passing = single.submit(baseline, needed, run_flags, args)
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            futures = [pool.submit(mutate, row, run_flags, vflags, passing, args) for row in rows]
            results = []
            for future in futures:
                result = future.result()
                print("  %s %s %s" % (result["id"], result["status"], result["detail"]), flush=True)
                results.append(result)
        passing = passing.result()
    with open(KILLS, "w") as handle:
        for result in results:
            if result["found"] != "-":
                handle.write("%s\t%s\n" % (result["id"], result["found"]))
    ok = report(results, passing, time.time() - begin, args.results)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
