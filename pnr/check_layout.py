#!/usr/bin/env python3
# ============================================================================
# check_layout.py : checks and summarizes one unit's layout run
# ============================================================================
"""Reads the layout reports of one unit, or prints the table of several."""

import argparse
import json
import os
import re
import sys

# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------
SIGNOFF_KEYS = (
    "cells", "macros", "cell_area", "macro_area", "area", "die_area",
    "nets_routed", "nets_unrouted",
    "setup_wns_WC", "setup_tns_WC", "hold_wns_WC", "hold_tns_WC",
    "setup_wns_BC", "setup_tns_BC", "hold_wns_BC", "hold_tns_BC",
)
ROUTE_DRC_METRIC = "detailedroute__route__drc_errors"


class ReportError(Exception):
    pass


def read_text(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report: {path}")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


# ----------------------------------------------------------------------------
# Report parsers
# ----------------------------------------------------------------------------
def parse_signoff(path):
    text = read_text(path)
    figures = {}
    for number, line in enumerate(text.splitlines(), 1):
        match = re.fullmatch(r"(\w+) (-?\d+(?:\.\d+)?)", line.strip())
        if not match or match.group(1) not in SIGNOFF_KEYS:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        figures[match.group(1)] = float(match.group(2))
    missing = [key for key in SIGNOFF_KEYS if key not in figures]
    if missing:
        raise ReportError(f"{path}: no line for {', '.join(missing)}")
    return figures


# The router writes one block per violation: a 'violation type' line and
# indented lines of sources, congestion and the box.
def count_route_drc(path):
    count = 0
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if not line.strip():
            continue
        if line.startswith("violation type:"):
            count += 1
        elif not line[0].isspace():
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    return count


# Ports of the routed netlist, one name for each bit
def read_ports(path):
    ports = {}
    for line in read_text(path).splitlines():
        match = re.match(r"\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?([\w$]+)\s*;", line)
        if not match:
            continue
        direction, high, low, name = match.groups()
        if high is None:
            ports[name] = direction
        else:
            for bit in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
                ports[f"{name}[{bit}]"] = direction
    if not ports:
        raise ReportError(f"{path}: no port declarations")
    return ports


# Every port but the clock has a minimum and a maximum delay in the final
# constraints, the reset included.
def check_port_delays(sdc_path, netlist_path):
    ports = read_ports(netlist_path)
    clocks = set()
    delays = {}
    for number, line in enumerate(read_text(sdc_path).splitlines(), 1):
        clock = re.match(r"create_clock .*\[get_ports \{(.+?)\}\]", line)
        if clock:
            clocks.update(clock.group(1).split())
        if not line.startswith(("set_input_delay", "set_output_delay")):
            continue
        match = re.fullmatch(r"set_(input|output)_delay \S+ -clock \[get_clocks \{clk\}\] "
                             r"(-min|-max) -add_delay \[get_ports \{(.+)\}\]", line)
        if not match:
            raise ReportError(f"{sdc_path}:{number}: unparsed line: {line}")
        for port in match.group(3).split():
            delays.setdefault((match.group(1), port), set()).add(match.group(2))
    missing = [f"{direction} {port}" for port, direction in sorted(ports.items())
               if port not in clocks and delays.get((direction, port)) != {"-min", "-max"}]
    return missing


def read_metric(path, key):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: not JSON: {error}") from error
    if key not in metrics:
        raise ReportError(f"{path}: no metric {key}")
    return metrics[key]


# ----------------------------------------------------------------------------
# One unit
# ----------------------------------------------------------------------------
def check_unit(args):
    figures = parse_signoff(os.path.join(args.reports, "6_signoff.rpt"))
    drc = count_route_drc(os.path.join(args.reports, "5_route_drc.rpt"))
    drc_metric = read_metric(os.path.join(args.logs, "5_2_route.json"), ROUTE_DRC_METRIC)
    if drc_metric != drc:
        raise ReportError(f"router DRC count {drc_metric} in the metrics, {drc} in the report")
    for name in ("6_final.v", "6_final.def", "6_final.gds"):
        if not os.path.isfile(os.path.join(args.results, name)):
            raise ReportError(f"missing result: {os.path.join(args.results, name)}")
    figures["drc"] = drc
    missing_delays = check_port_delays(os.path.join(args.results, "6_final.sdc"),
                                       os.path.join(args.results, "6_final.v"))

    # Setup and hold are both met at both corners.
    unmet = []
    if figures["nets_unrouted"] != 0:
        unmet.append(f"{figures['nets_unrouted']:.0f} nets unrouted")
    if drc != 0:
        unmet.append(f"{drc} router DRC violations")
    if missing_delays:
        unmet.append(f"{len(missing_delays)} ports without a minimum and a maximum delay, "
                     f"first {missing_delays[0]}")
    for check in ("setup", "hold"):
        for corner in ("WC", "BC"):
            wns = figures[f"{check}_wns_{corner}"]
            tns = figures[f"{check}_tns_{corner}"]
            if wns < 0 or tns < 0:
                unmet.append(f"{check} at {corner}: worst slack {wns:.1f} ps, total {tns:.1f} ps")
    figures["unit"] = args.unit
    figures["unmet"] = unmet

    with open(args.json, "w", encoding="utf-8") as handle:
        json.dump(figures, handle, indent=1)

    print(f"{args.unit}: area {figures['area']:.1f} um2, {figures['cells']:.0f} cells, "
          f"{figures['macros']:.0f} macros, setup WC {figures['setup_wns_WC']:.1f} ps, "
          f"hold BC {figures['hold_wns_BC']:.1f} ps, setup BC {figures['setup_wns_BC']:.1f} ps, "
          f"hold WC {figures['hold_wns_WC']:.1f} ps, {drc} DRC, "
          f"{figures['nets_routed']:.0f} nets routed, {figures['nets_unrouted']:.0f} unrouted")
    for item in unmet:
        print(f"{args.unit}: unmet: {item}")
    return 1 if unmet else 0


# ----------------------------------------------------------------------------
# Table of units
# ----------------------------------------------------------------------------
def print_table(paths):
    header = ("Unit", "Area um2", "Cells", "Macros", "Setup WC", "Hold BC", "Setup BC",
              "Hold WC", "DRC", "Unrouted", "Layout", "Equivalence", "Minutes")
    rows = []
    status = 0
    for path in paths:
        unit = os.path.basename(os.path.dirname(os.path.abspath(path)))
        status_file = os.path.join(os.path.dirname(path), "status.txt")
        steps = {}
        if os.path.isfile(status_file):
            for line in read_text(status_file).splitlines():
                words = line.split()
                if len(words) == 2:
                    steps[words[0]] = words[1]
        minutes = steps.get("seconds")
        minutes = f"{int(minutes) / 60:.1f}" if minutes and minutes.isdigit() else "-"
        if not os.path.isfile(path):
            rows.append((unit,) + ("-",) * 9 + (steps.get("layout", "not run"),
                                                 steps.get("equivalence", "not run"), minutes))
            status = 1
            continue
        figures = json.loads(read_text(path))
        rows.append((
            unit, f"{figures['area']:,.1f}", f"{figures['cells']:,.0f}", f"{figures['macros']:.0f}",
            f"{figures['setup_wns_WC']:.1f}", f"{figures['hold_wns_BC']:.1f}",
            f"{figures['setup_wns_BC']:.1f}", f"{figures['hold_wns_WC']:.1f}",
            f"{figures['drc']}", f"{figures['nets_unrouted']:.0f}",
            steps.get("layout", "not run"), steps.get("equivalence", "not run"), minutes))
        if steps.get("layout") != "met" or steps.get("equivalence") != "proved":
            status = 1
    widths = [max(len(row[index]) for row in rows + [header]) for index in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    print("Slacks in ps, worst over all endpoints at each corner.")
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit")
    parser.add_argument("--reports", help="the flow's reports folder")
    parser.add_argument("--logs", help="the flow's logs folder")
    parser.add_argument("--results", help="the flow's results folder")
    parser.add_argument("--json", help="figures of the unit, written")
    parser.add_argument("--table", nargs="+", metavar="JSON", help="print the figures of these units")
    args = parser.parse_args()

    try:
        if args.table:
            return print_table(args.table)
        if not all((args.unit, args.reports, args.logs, args.results, args.json)):
            parser.error("--unit, --reports, --logs, --results and --json are needed")
        return check_unit(args)
    except ReportError as error:
        print(f"check_layout.py: {error}", file=sys.stderr)
        return 1


if __name__ == "__main__":
    sys.exit(main())
