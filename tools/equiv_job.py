#!/usr/bin/env python3
# ============================================================================
# equiv_job.py : eqcheck job file of one unit
# ============================================================================
"""Writes the eqcheck job that proves a routed netlist against its RTL."""

import argparse
import os
import sys

# Findings of `gatesyn ref` that need the golden's x taken as don't care,
# and the one that means no reference was written.
DONT_CARE_KINDS = {"x", "z", "undriven", "full_case", "parallel_case"}
NAME_KINDS = {"wire", "memory", "module", "file", "box"}
KNOWN_KINDS = NAME_KINDS | DONT_CARE_KINDS | {
    "init", "latch", "async", "case_equality", "timing", "checks", "library", "warning", "stop"}


def read_findings(path):
    kinds = {}
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            if words[0] not in KNOWN_KINDS:
                sys.exit(f"equiv_job.py: {path}:{number}: unparsed finding: {line.strip()}")
            kinds.setdefault(words[0], []).append(" ".join(words[1:]))
    return kinds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--inputs", required=True, help="folder of ref.v, net.v and stages, relative to the job")
    parser.add_argument("--findings", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--wall", type=int, default=1800, help="wall-clock budget in seconds")
    parser.add_argument("libs", nargs="+")
    args = parser.parse_args()

    kinds = read_findings(args.findings)
    if "stop" in kinds:
        sys.exit(f"equiv_job.py: no reference was written: {kinds['stop']}")
    for kind in ("latch", "async", "init", "warning"):
        for place in kinds.get(kind, []):
            print(f"equiv_job.py: finding {kind} {place}")

    # An x of the RTL may take any value only where the findings name one.
    dont_care = sorted(DONT_CARE_KINDS & kinds.keys())
    golden_x = "dont_care" if dont_care else "free"
    if dont_care:
        print(f"equiv_job.py: golden_x dont_care for findings {', '.join(dont_care)}")

    inputs = args.inputs.rstrip("/")
    libs = ", ".join(f"'{os.path.abspath(lib)}'" for lib in args.libs)
    lines = [
        "input_paths:",
        f"  - ['{inputs}/ref.v', '{inputs}/ref.v.boxes']",
        f"  - ['{inputs}/net.v', '{inputs}/ref.v.boxes']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: [{libs}]",
        "mode: replace",
        f"golden_x: {golden_x}",
        "coarse_cells: true",
        "clock: ['clk']",
        f"hints: ['{inputs}/stages']",
        f"budget_wall_s: {args.wall}",
        "report_json: 'report.json'",
        "log_file: 'equiv.log'",
    ]
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
