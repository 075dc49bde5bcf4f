#!/usr/bin/env python3
# ============================================================================
# synth_report.py : checks and summarizes a gatesyn synthesis run
# ============================================================================
"""Checks the reports of synth.tcl and prints the synthesis figures."""

import argparse
import gzip
import json
import math
import os
import re
import sys

# ----------------------------------------------------------------------------
# Word-level cells of the reference
# ----------------------------------------------------------------------------
DIVIDER_CELLS = {"$div", "$mod", "$divfloor", "$modfloor", "$pow"}
LATCH_CELLS = {"$dlatch", "$adlatch", "$dlatchsr", "$sr", "$_DLATCH_P_", "$_DLATCH_N_"}
LATCH_MESSAGES = ("SV-226", "SV-227")


class ReportError(Exception):
    pass


def read_text(path):
    if not os.path.isfile(path) or os.path.getsize(path) == 0:
        raise ReportError(f"missing or empty report: {path}")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


# ----------------------------------------------------------------------------
# Report parsers
# ----------------------------------------------------------------------------
def parse_summary(path):
    summary = {"macros": {}}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        words = line.split()
        if not words:
            continue
        key = words[0]
        if key == "macro" and len(words) == 3 and words[2].isdigit():
            summary["macros"][words[1]] = int(words[2])
        elif key in ("top", "parameters", "self_check"):
            summary[key] = " ".join(words[1:])
        elif key in ("period", "wns", "tns") and len(words) == 2:
            summary[key] = float(words[1])
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    for key in ("top", "period", "wns", "tns", "self_check"):
        if key not in summary:
            raise ReportError(f"{path}: no '{key}' line")
    if not math.isfinite(summary["wns"]) or abs(summary["wns"]) >= 1e29:
        raise ReportError(f"{path}: no timed path (worst slack {summary['wns']})")
    return summary


def parse_results(path):
    patterns = {
        "cells": r"^cells\s+(\d+)\s*$",
        "registers": r"^registers\s+(\d+)\s*$",
        "area": r"^area\s+([-\d.]+)\s*$",
        "worst_slack": r"^worst slack\s+([-\d.]+)\s*$",
        "total_negative_slack": r"^total negative slack\s+([-\d.]+)\s*$",
    }
    text = read_text(path)
    results = {}
    for key, pattern in patterns.items():
        match = re.search(pattern, text, re.MULTILINE)
        if not match:
            raise ReportError(f"{path}: no '{key.replace('_', ' ')}' line")
        results[key] = float(match.group(1))
    return results


def parse_cell_usage(path):
    cells = {}
    chip_area = None
    for line in read_text(path).splitlines():
        match = re.match(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)\s*$", line)
        if match:
            cells[match.group(3)] = cells.get(match.group(3), 0) + int(match.group(1))
            continue
        match = re.search(r"Chip area for module .*:\s*([\d.]+)", line)
        if match:
            chip_area = float(match.group(1))
    if chip_area is None or not cells:
        raise ReportError(f"{path}: no cell table or chip area")
    return cells, chip_area


def parse_units(path):
    units = []
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if not line.strip():
            continue
        match = re.match(r"^unit (\S+) registers (\d+)$", line)
        if match:
            units.append({"unit": match.group(1), "registers": int(match.group(2))})
            continue
        match = re.match(r"^Endpoint (\S+), slack (\S+), from (\S+)$", line)
        if match and units and "end" not in units[-1]:
            units[-1].update(end=match.group(1), slack=float(match.group(2)), start=match.group(3))
            continue
        raise ReportError(f"{path}:{number}: unparsed line: {line}")
    if not units:
        raise ReportError(f"{path}: no unit")
    for unit in units:
        if "end" not in unit:
            raise ReportError(f"{path}: unit {unit['unit']} has no timed path")
    return units


def parse_layout_estimate(path):
    text = read_text(path)
    match = re.search(r"\[FLOW-040\] (\d+) cells, .*?area ([\d.]+); the clock of ([\d.]+) ps "
                      r"is (met with|missed by) ([\d.]+) ps", text)
    if not match:
        raise ReportError(f"{path}: no FLOW-040 note with the slack of the layout estimate")
    margin = float(match.group(5))
    return margin if match.group(4) == "met with" else -margin


def parse_worst_paths(path):
    """Start, end and slack of each path of report_checks, in report order."""
    paths = []
    lines = read_text(path).splitlines()
    for index, line in enumerate(lines):
        match = re.match(r"^Endpoint (\S+), slack (\S+)$", line)
        if not match:
            continue
        start = None
        for follow in lines[index + 1:index + 3]:
            found = re.match(r"^Startpoint (\S+), ", follow)
            if found:
                start = found.group(1)
                break
        if start is None:
            raise ReportError(f"{path}:{index + 1}: endpoint without a startpoint line")
        paths.append({"start": start, "end": match.group(1), "slack": float(match.group(2))})
    if not paths:
        raise ReportError(f"{path}: no path")
    return sorted(paths, key=lambda path: path["slack"])


def unit_of(name):
    """Same rule as synth.tcl: the first instance whose name begins with u_."""
    parts = name.split(".")
    if len(parts) < 2:
        return "top"
    for index, part in enumerate(parts[:-1]):
        if part.startswith("u_"):
            return ".".join(parts[:index + 1])
    return parts[0]


def netlist_macros(path, macros):
    """Macro instances of the flat netlist, counted by unit and by kind."""
    if not macros:
        raise ReportError("no macro names given, so macros cannot be counted by unit")
    pattern = re.compile(r"^\s*(%s)\s+(\\\S+|[A-Za-z_]\S*)\s*\(" %
                         "|".join(re.escape(macro) for macro in macros))
    by_unit = {}
    by_kind = {}
    for line in read_text(path).splitlines():
        match = pattern.match(line)
        if not match:
            continue
        kind, name = match.group(1), match.group(2).lstrip("\\")
        unit = unit_of(name)
        by_unit[unit] = by_unit.get(unit, 0) + 1
        by_kind[kind] = by_kind.get(kind, 0) + 1
    return by_unit, by_kind


def parse_outputs(path):
    text = read_text(path)
    match = re.search(r"^Endpoint (\S+), slack (\S+), from (\S+)$", text, re.MULTILINE)
    if not match:
        raise ReportError(f"{path}: no path to an output")
    return {"unit": "outputs", "end": match.group(1), "slack": float(match.group(2)),
            "start": match.group(3), "registers": 0}


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
def is_constant(bits):
    return all(isinstance(bit, str) and bit in ("0", "1") for bit in bits)


def constant_value(bits):
    return sum(1 << index for index, bit in enumerate(bits) if bit == "1")


def reference_findings(path):
    text = read_text(path)
    try:
        design = json.loads(text)
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: not JSON ({error})")
    if "modules" not in design:
        raise ReportError(f"{path}: no modules")
    dividers = []
    latches = []
    for module_name, module in design["modules"].items():
        for cell_name, cell in module.get("cells", {}).items():
            kind = cell.get("type", "")
            if kind in DIVIDER_CELLS:
                divisor = cell.get("connections", {}).get("B", [])
                value = constant_value(divisor) if is_constant(divisor) else None
                if value is None or value == 0 or value & (value - 1):
                    dividers.append(f"{module_name}.{cell_name} ({kind})")
            elif kind in LATCH_CELLS:
                latches.append(f"{module_name}.{cell_name} ({kind})")
    return dividers, latches


def liberty_latch_cells(paths):
    latch_cells = set()
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        if not os.path.isfile(path):
            raise ReportError(f"missing library: {path}")
        current = None
        with opener(path, "rt", encoding="utf-8", errors="replace") as handle:
            for line in handle:
                match = re.match(r'^\s*cell\s*\(\s*"?([^")\s]+)"?\s*\)', line)
                if match:
                    current = match.group(1)
                    continue
                if current and re.match(r"^\s*latch(_bank)?\s*\(", line):
                    latch_cells.add(current)
    return latch_cells


def log_findings(path, allow_sdc):
    errors = []
    latches = []
    for line in read_text(path).splitlines():
        if line.startswith("ERROR"):
            errors.append(line)
        elif "[SDC-002]" in line and not allow_sdc:
            errors.append(line)
        elif any(f"[{code}]" in line for code in LATCH_MESSAGES):
            latches.append(line)
    return errors, latches


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder of synth.tcl's reports")
    parser.add_argument("--top", required=True)
    parser.add_argument("--log", required=True, help="log of the synthesis run")
    parser.add_argument("--liberty", nargs="*", default=[], help="all libraries read")
    parser.add_argument("--macros", nargs="*", default=[], help="macro cell names")
    parser.add_argument("--slice-instance", default=None,
                        help="instance name of an engine slice unit (last name of its path)")
    parser.add_argument("--slice-macro-limit", type=int, default=None,
                        help="most macros in any engine slice")
    parser.add_argument("--macro-limit", type=int, default=None, help="most macros in the design")
    parser.add_argument("--worst-paths", type=int, default=5,
                        help="worst paths of the unbuffered timing to list")
    parser.add_argument("--allow-sdc-warnings", action="store_true",
                        help="for a unit built alone under the top's constraints")
    args = parser.parse_args()

    failures = []
    try:
        summary = parse_summary(os.path.join(args.out, "summary.txt"))
        results = parse_results(os.path.join(args.out, "results.rpt"))
        cells, chip_area = parse_cell_usage(os.path.join(args.out, "cells.rpt"))
        units = parse_units(os.path.join(args.out, "units.rpt"))
        outputs = parse_outputs(os.path.join(args.out, "outputs.rpt"))
        worst_paths = parse_worst_paths(os.path.join(args.out, "worst_paths.rpt"))
        estimate_slack = parse_layout_estimate(args.log)
        read_text(os.path.join(args.out, "estimate.rpt"))
        unit_macros, netlist_kinds = netlist_macros(os.path.join(args.out, f"{args.top}.v"),
                                                    args.macros)
        dividers, reference_latches = reference_findings(os.path.join(args.out, "reference.json"))
        latch_types = liberty_latch_cells(args.liberty)
        log_errors, log_latches = log_findings(args.log, args.allow_sdc_warnings)
    except (ReportError, ValueError) as error:
        print(f"synthesis check: FAIL: {error}")
        return 1

    # Dividers: reference cells and operators in the estimate
    with open(os.path.join(args.out, "estimate.rpt"), encoding="utf-8") as handle:
        for line in handle:
            if re.search(r"\bbits, (quotient|remainder)\b", line):
                dividers.append("estimate: " + line.strip())
    if dividers:
        failures.append("inferred divider: " + "; ".join(dividers[:8]))

    # Latches: reference, log and cells of the netlist
    netlist_latches = sorted(cell for cell in cells if cell in latch_types)
    if reference_latches or log_latches or netlist_latches:
        failures.append("latch: " + "; ".join(
            reference_latches[:4] + log_latches[:4] + netlist_latches[:4]))
    if log_errors:
        failures.append("log: " + "; ".join(log_errors[:8]))

    # Macros: the summary's count against the cell table
    macro_total = sum(summary["macros"].values())
    for macro in args.macros:
        if macro not in summary["macros"]:
            failures.append(f"summary has no count for macro {macro}")
        elif summary["macros"][macro] != cells.get(macro, 0):
            failures.append(f"macro {macro}: {summary['macros'][macro]} registers-side, "
                            f"{cells.get(macro, 0)} in the cell table")

    # Macros by unit: the netlist against the summary, then the limits
    for macro in args.macros:
        if netlist_kinds.get(macro, 0) != summary["macros"].get(macro, 0):
            failures.append(f"macro {macro}: {netlist_kinds.get(macro, 0)} in the netlist, "
                            f"{summary['macros'].get(macro, 0)} in the summary")
    unit_names = {unit["unit"] for unit in units}
    for unit in sorted(set(unit_macros) - unit_names):
        failures.append(f"macros of unit {unit} ({unit_macros[unit]}), which units.rpt does not list")
    if args.slice_instance is not None or args.slice_macro_limit is not None:
        if args.slice_instance is None or args.slice_macro_limit is None:
            failures.append("--slice-instance and --slice-macro-limit go together")
        else:
            slices = [name for name in unit_names
                      if name.split(".")[-1] == args.slice_instance]
            if not slices:
                failures.append(f"no unit named {args.slice_instance}, so no slice was counted")
            for name in sorted(slices):
                if unit_macros.get(name, 0) > args.slice_macro_limit:
                    failures.append(f"unit {name} holds {unit_macros.get(name, 0)} macros, "
                                    f"over the slice limit of {args.slice_macro_limit}")
    if args.macro_limit is not None and macro_total > args.macro_limit:
        failures.append(f"the design holds {macro_total} macros, over the limit of {args.macro_limit}")

    print(f"synthesis of {summary['top']} ({summary.get('parameters', '')}), "
          f"period {summary['period']:.0f} ps")
    print(f"  slack, layout estimate      {estimate_slack:10.1f} ps (buffered wide nets, FLOW-040)")
    print(f"  worst negative slack        {min(summary['wns'], 0.0):10.1f} ps "
          f"(ideal clock, wires by area, before repair)")
    print(f"  total negative slack        {summary['tns']:10.1f} ps (same timing)")
    print(f"  area                        {chip_area:10.1f} um2")
    print(f"  cells                       {int(results['cells']):10d}")
    print(f"  registers                   {int(results['registers']):10d}")
    print(f"  macros                      {macro_total:10d}")
    for macro, count in sorted(summary["macros"].items()):
        if count:
            print(f"    {macro:<26s}{count:6d}")
    print(f"  self-check                  {summary['self_check']}")
    limits = []
    if args.slice_macro_limit is not None:
        limits.append(f"at most {args.slice_macro_limit} in a slice")
    if args.macro_limit is not None:
        limits.append(f"at most {args.macro_limit} in all")
    # units.rpt counts the macros among the registers
    print("  flops and macros by unit" + (f" ({', '.join(limits)})" if limits else ""))
    print(f"    {'unit':<24s}{'flops':>10s}{'macros':>8s}")
    for unit in units:
        macros = unit_macros.get(unit["unit"], 0)
        print(f"    {unit['unit']:<24s}{unit['registers'] - macros:10d}{macros:8d}")
    print(f"    {'all':<24s}{sum(unit['registers'] for unit in units) - macro_total:10d}"
          f"{macro_total:8d}")
    print("  worst path by unit (slack ps, same timing as the worst negative slack)")
    for unit in units + [outputs]:
        print(f"    {unit['unit']:<24s}{unit['slack']:9.1f}  {unit['start']} -> {unit['end']}")
    print(f"  worst {min(args.worst_paths, len(worst_paths))} paths (slack ps, same timing)")
    for path in worst_paths[:args.worst_paths]:
        print(f"    {path['slack']:9.1f}  {path['start']} -> {path['end']}")

    if failures:
        for failure in failures:
            print(f"synthesis check: FAIL: {failure}")
        return 1
    print("synthesis check: PASS (no divider, no latch, macros within their limits, "
          "every report section read)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
