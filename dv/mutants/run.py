#!/usr/bin/env python3
# ============================================================================
# run.py : runs every mutant of the table against its test
# ============================================================================
"""A row is killed when a test that passes on the unchanged RTL fails on the
mutated RTL, by a mismatch, the cycle watchdog, a bound assertion or a crash.
A build error and a wall-clock time-out are no kill. The test column may name
several runs joined by + (top_d5z_all+top_d5x_all); any one of them kills the
row, each judged against its own baseline, and they run in table order.
Sequencer rows (seq_d17_all) build through dv/seq/Makefile, BP+OSD rows
(bp_c1z_all, or bp_c1z_NAME for one test) through dv/bposd/Makefile, the
decoder's through dv/Makefile.

The rows are deliberate test bugs, applied to copies of rtl/ under
build/mutants/ and never to rtl/ itself. Each configuration of the test column
(top_d5z, engine_d5z, seq_d17, bp_c1z, ...) gets one copy, built once, that
holds every row of that configuration. Each row's line there carries both its
old and its new text behind a selector, (cq_mutant == 75) ? (new) : (old),
and each mutated module declares cq_mutant and reads it at start-up from the
file cq_mutant.sel in the folder the simulation runs in. Only row N's own run
folder holds that file, with N in it, so every other run of the copy, and
any run without the file, behaves exactly as the RTL. A row whose line shape
the selector does not take (a line of a function used for a parameter, or a
right shift, divide or power whose width the other branch could change) is
applied alone to a copy of its own, as is every row with --own-copies. When a
configuration's copy does not build, its rows fall back to copies of their
own, and results.txt says so.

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

from draw import match_paren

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
# Schemata
# ============================================================================
# Every row of one configuration (top_d5z, seq_d17, bp_c1z, ...) is written
# into one copy of rtl/ under build/mutants/, behind a selector that is off
# unless the run names that row. The testbenches pass on no plusarg of their
# own, so the selector is read from a file in the run folder, which only the
# row's own run folder holds.
SELECTOR = "cq_mutant"
SELECTOR_FILE = "cq_mutant.sel"
SELECTOR_DECLARATION = [
    "integer %s;" % SELECTOR,
    "integer %s_file;" % SELECTOR,
    "initial begin",
    "  %s = 0;" % SELECTOR,
    "  %s_file = $fopen(\"%s\", \"r\");" % (SELECTOR, SELECTOR_FILE),
    "  if (%s_file != 0) begin" % SELECTOR,
    "    if ($fscanf(%s_file, \"%%d\", %s) != 1) %s = 0;" % (SELECTOR, SELECTOR, SELECTOR),
    "    $fclose(%s_file);" % SELECTOR,
    "  end",
    "end",
]

LVALUE = r"[A-Za-z_]\w*(?:\s*\[[^\]\[]*\])*"
IF_HEAD = re.compile(r"^((?:end\s+)?(?:else\s+)?if\s*)\(")
CONTINUOUS = re.compile(r"^(assign\s+%s\s*=(?!=)|wire\b[^=;]*[A-Za-z_]\w*\s*=(?!=))\s*(.*);$" % LVALUE)
PROCEDURAL = re.compile(r"^(%s\s*(?:<=|=)(?!=))\s*(.*);$" % LVALUE)
# A right shift, divide, modulo or power takes its low bits from the width of
# its operands, which the other branch of the selector could widen.
WIDTH_BOUND = re.compile(r">>|/|%|\*\*")


def selector_of(row):
    """The number that selects the row, from its id (m75 gives 75), or None."""
    match = re.match(r"^m0*(\d+)$", row["id"])
    return int(match.group(1)) if match and int(match.group(1)) > 0 else None


def expression(text):
    """True when text is one whole expression: balanced and without a statement end."""
    depth = 0
    for char in text:
        depth += {"(": 1, ")": -1}.get(char, 0)
        if depth < 0:
            return False
    return depth == 0 and ";" not in text and not re.search(r"\b(begin|end|if|else)\b", text) and text.strip() != ""


def choose(number, new, old):
    return "((%s == %d) ? (%s) : (%s))" % (SELECTOR, number, new.strip(), old.strip())


def selected_line(old, new, number):
    """The line that holds both texts behind selector number, or None when the
    line shape is not one the schemata take."""
    old, new = old.strip(), new.strip()
    if WIDTH_BOUND.search(old) or WIDTH_BOUND.search(new):
        return None

    # if (condition), alone, before begin or before one statement
    heads = [IF_HEAD.match(old), IF_HEAD.match(new)]
    if heads[0] or heads[1]:
        if not (heads[0] and heads[1]) or heads[0].group(1) != heads[1].group(1):
            return None
        ends = [match_paren(old, heads[0].end() - 1), match_paren(new, heads[1].end() - 1)]
        if min(ends) < 0:
            return None
        conditions = [old[heads[0].end() : ends[0]], new[heads[1].end() : ends[1]]]
        rests = [old[ends[0] + 1 :].strip(), new[ends[1] + 1 :].strip()]
        if not all(expression(condition) for condition in conditions):
            return None
        head = heads[0].group(1)
        if rests[0] == rests[1] and rests[0] in ("", "begin"):
            return "%s(%s)%s" % (head, choose(number, conditions[1], conditions[0]), " " + rests[0] if rests[0] else "")
        if rests[0] == rests[1] and conditions[0] != conditions[1]:
            if not PROCEDURAL.match(rests[0]):
                return None
            return "%s(%s) %s" % (head, choose(number, conditions[1], conditions[0]), rests[0])
        if conditions[0] == conditions[1]:
            statement = selected_line(rests[0], rests[1], number)
            if statement is None or IF_HEAD.match(statement):
                return None
            return "%s(%s) %s" % (head, conditions[0], statement)
        return None

    # assign, wire with initialiser, procedural assignment
    for shape in (CONTINUOUS, PROCEDURAL):
        texts = [shape.match(old), shape.match(new)]
        if texts[0] and texts[1]:
            if texts[0].group(1) != texts[1].group(1):
                return None
            if not (expression(texts[0].group(2)) and expression(texts[1].group(2))):
                return None
            return "%s %s;" % (texts[0].group(1), choose(number, texts[1].group(2), texts[0].group(2)))
        if texts[0] or texts[1]:
            return None
    return None


def module_scope(lines, number):
    """(end of the port list, function name) of line number: the index of the
    line that closes the module header, and the function that holds the line,
    if any."""
    header_end = None
    depth = 0
    started = False
    function = None
    for index, text in enumerate(lines[: number - 1]):
        code = re.sub(r"//.*", "", text)
        if header_end is None:
            if not started and re.match(r"^\s*module\b", code):
                started = True
            if started:
                for char in code:
                    depth += {"(": 1, ")": -1}.get(char, 0)
                    if char == ";" and depth == 0:
                        header_end = index
                        break
            continue
        opening = re.match(r"^\s*function\b(?:\s+automatic)?(?:\s+(?:integer|signed|reg))?(?:\s*\[[^\]]*\])?\s*(\w+)", code)
        if opening:
            function = opening.group(1)
        if re.search(r"\bendfunction\b", code):
            function = None
        if re.match(r"^\s*task\b", code):
            function = "task"
        if re.search(r"\bendtask\b", code):
            function = None
    return header_end, function


def schema_line(row, lines):
    """(new text of the row's line, None) for a row the schemata take, or
    (None, reason) for one that keeps a copy of its own."""
    number = selector_of(row)
    if number is None:
        return None, "id is not mN"
    line = int(row["line"])
    if line > len(lines) or lines[line - 1].strip() != row["old"]:
        return None, "line gone"
    header_end, function = module_scope(lines, line)
    if header_end is None:
        return None, "line is not inside a module body"
    if function:
        # A function called for a parameter must stay constant, so it cannot
        # read the selector.
        calls = re.compile(r"\b%s\s*\(" % re.escape(function))
        if function == "task" or any(re.search(r"\b(localparam|parameter)\b", text) and calls.search(text)
                                     for text in lines):
            return None, "line is in a function used for a parameter"
    text = selected_line(row["old"], row["new"], number)
    if text is None:
        return None, "line shape not taken by the schemata"
    indent = lines[line - 1][: len(lines[line - 1]) - len(lines[line - 1].lstrip())]
    return indent + text, None


class Schema:
    """One copy of rtl/ for one configuration, with its rows behind selectors."""

    def __init__(self, kind, config, rows):
        self.kind = kind
        self.config = config
        self.name = "%s_%s" % (kind, config)
        self.copy_dir = os.path.join(WORK, "schema_" + self.name)
        self.rows = {}
        self.left = {}
        self.future = None
        self.build_seconds = 0.0
        self.ok = None
        self.message = ""
        self.plan(rows)

    def plan(self, rows):
        texts = {}
        taken = set()
        for row in rows:
            path = os.path.join(ROOT, row["file"])
            if row["file"] not in texts:
                with open(path) as handle:
                    texts[row["file"]] = handle.read().split("\n")
            line, reason = schema_line(row, texts[row["file"]])
            if line is not None and (row["file"], row["line"]) in taken:
                line, reason = None, "its line carries another row of the copy"
            if line is None:
                self.left[row["id"]] = reason
                continue
            taken.add((row["file"], row["line"]))
            self.rows[row["id"]] = (row, line)

    def write(self):
        """Writes the copy with every row behind its selector."""
        prepare(self.copy_dir)
        files = {}
        for row, line in self.rows.values():
            files.setdefault(row["file"], []).append((int(row["line"]), line))
        for name, changes in files.items():
            path = os.path.join(self.copy_dir, name)
            with open(path) as handle:
                lines = handle.read().split("\n")
            for number, text in changes:
                lines[number - 1] = text
            header_end, _ = module_scope(lines, len(lines))
            indent = "  "
            lines[header_end + 1 : header_end + 1] = ["", indent + "// Mutant selector"] + [
                indent + text for text in SELECTOR_DECLARATION
            ]
            with open(path, "w") as handle:
                handle.write("\n".join(lines))

    def binary(self):
        return binary_of(self.copy_dir, self.kind, self.config)

    def build(self, vflags, timeout):
        begin = time.time()
        if vflags is None:
            self.ok, self.message = False, missing_makefile(self.kind)
        else:
            self.ok, self.message = build(self.copy_dir, self.kind, self.config, vflags, timeout)
        self.build_seconds = time.time() - begin
        return self.ok


def plan_schemata(rows):
    """A schema for each configuration of the test column, over the rows
    that run a test of it."""
    grouped = {}
    for row in rows:
        if proof_of(row):
            continue
        for name in tests_of(row):
            kind, config, _ = split_test(name)
            grouped.setdefault((kind, config), [])
            if row not in grouped[(kind, config)]:
                grouped[(kind, config)].append(row)
    return {key: Schema(key[0], key[1], members) for key, members in sorted(grouped.items())}



# ============================================================================
# One mutant
# ============================================================================
def mutate(row, run_flags, vflags, passing, schemata, args):
    begin = time.time()
    result = dict(row)
    result.update(status="", detail="", seconds=0.0, found="-", way="-")
    run_dir = os.path.join(WORK, row["id"])

    # A proved row runs its proof, and its test is not built
    target = proof_of(row)
    if target:
        status, detail = prove(target, args)
        result.update(status=status, detail=detail, way="proof")
        return finish(result, begin)

    with open(os.path.join(ROOT, row["file"])) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        result.update(status="line gone", detail="line %s is not the old text" % row["line"])
        return finish(result, begin)
    if os.path.exists(run_dir):
        shutil.rmtree(run_dir)
    os.makedirs(run_dir)

    # The row's selector in its run folder, read by every schema copy it runs
    number = selector_of(row)
    if number is not None:
        with open(os.path.join(run_dir, SELECTOR_FILE), "w") as handle:
            handle.write("%d\n" % number)

    # The binary of one test: the schema copy of its configuration when the
    # row is in it and the copy built, or else a copy of the row's own
    copy_dir = os.path.join(run_dir, "copy")
    ways = []

    def binary_for(name):
        kind, config, _ = split_test(name)
        schema = schemata.get((kind, config))
        if schema is not None and row["id"] in schema.rows:
            if schema.future.result():
                ways.append("schema " + schema.name)
                return True, "", schema.binary()
        if not os.path.exists(copy_dir):
            prepare(copy_dir)
            apply(row, copy_dir)
        ways.append("own copy " + "%s_%s" % (kind, config))
        ok, message = build(copy_dir, kind, config, vflags[kind], args.build_timeout)
        return ok, message, binary_of(copy_dir, kind, config)

    # Build and run each test, the run of the recorded kill first; the first
    # that kills decides the row
    kill = kill_of(row)
    names = tests_of(row)
    if kill:
        names = [kill[0]] + [name for name in names if name != kill[0]]
    verdicts = []
    for name in names:
        first = kill[1] if kill and kill[0] == name else None
        verdict = judge(run_dir, name, binary_for, run_flags, vflags, passing, args, first)
        verdicts.append((name, verdict[:2]))
        if verdict[0] == "killed":
            if verdict[2]:
                result["found"] = "%s:%s" % (name, verdict[2])
            break
    result["way"] = ", ".join(sorted(set(ways))) or "-"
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


def judge(run_dir, name, binary_for, run_flags, vflags, passing, args, first=None):
    """(status, detail, killing test) of one test of a row on its mutated binary.

    With first, that test runs alone before the whole run."""
    kind, config, test = split_test(name)
    if vflags[kind] is None:
        return "no baseline", missing_makefile(kind), None
    ok, message, binary = binary_for(name)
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
            run_dir, kind, config, first, run_flags[kind], args.timeout, name + ".kill.log", {first}, binary
        )
        if status == "stopped" or tests.get(first) == "FAIL":
            why = reasons.get(first)
            return "killed", "%s%s" % (first, ": " + why if why else ""), first
        if status == "crashed":
            return "killed", "simulation crashed in %s, %s" % (first, reason), first

    # Run; a failure seen before a time-out still kills
    status, tests, reasons, reason = run(
        run_dir, kind, config, test, run_flags[kind], args.timeout, name + ".log", set(good), binary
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
def report(results, passing, schemata, elapsed, out):
    lines = []
    for name, (good, note) in sorted(passing.items()):
        count = len(good) if good else 0
        lines.append("baseline %s: %d tests pass%s" % (name, count, ", " + note if note else ""))
    lines.append("")
    for schema in schemata.values():
        if schema.rows:
            state = "built in %.0f s" % schema.build_seconds if schema.ok else "does not build, " + schema.message
            lines.append("schema %s: %d rows behind selectors, %s" % (schema.name, len(schema.rows), state))
        if schema.ok is False:
            lines.append("  its rows ran in copies of their own")
        for row_id, reason in sorted(schema.left.items()):
            lines.append("  %s in a copy of its own: %s" % (row_id, reason))
    if schemata:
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
    global WORK, KILLS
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
    parser.add_argument("--own-copies", action="store_true", help="build every row in a copy of its own")
    parser.add_argument("--work", default=WORK, help="folder of the copies, logs and results")
    parser.add_argument("--results", default="", help="results file, WORK/results.txt by default")
    parser.add_argument("--apply-to", default="", help="write a copy of rtl/ with the row of --only applied, and stop")
    parser.add_argument("--record", action="store_true", help="write the kills of the last run into the kill column")
    args = parser.parse_args()
    WORK = os.path.abspath(args.work)
    KILLS = os.path.join(WORK, "kills.tsv")
    args.results = args.results or os.path.join(WORK, "results.txt")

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

    # One schema copy per configuration, unless every row is to keep a copy
    # of its own. The largest builds go first.
    schemata = {} if args.own_copies else plan_schemata(rows)
    for schema in schemata.values():
        if schema.rows:
            schema.write()
    cost = {"bp": 0, "top": 1, "seq": 2, "engine": 3}
    order = sorted((s for s in schemata.values() if s.rows), key=lambda s: (cost.get(s.kind, 4), s.name))

    # The baseline builds beside the first mutants and is waited for before
    # judging. The schema builds are queued ahead of the rows, so a row that
    # waits for its schema never holds up that schema's build.
    with concurrent.futures.ThreadPoolExecutor(max_workers=1) as single:
        passing = single.submit(baseline, needed, run_flags, args)
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            for schema in order:
                schema.future = pool.submit(schema.build, vflags.get(schema.kind), args.build_timeout)
            futures = [pool.submit(mutate, row, run_flags, vflags, passing, schemata, args) for row in rows]
            results = []
            for future in futures:
                result = future.result()
                print("  %s %s (%s) %s" % (result["id"], result["status"], result["way"], result["detail"]), flush=True)
                results.append(result)
        passing = passing.result()
    with open(KILLS, "w") as handle:
        for result in results:
            if result["found"] != "-":
                handle.write("%s\t%s\n" % (result["id"], result["found"]))
    ok = report(results, passing, schemata, time.time() - begin, args.results)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
