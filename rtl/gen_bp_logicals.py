#!/usr/bin/env python3
# ============================================================================
# gen_bp_logicals.py : writes the BP+OSD logical operator table
# ============================================================================
"""Writes rtl/cq_bp_logicals.vh, the logical operators of both codes and both
check types, as rows over the data qubits (bit q is qubit q). Rows are taken
from the null space of the other type's check matrix in reduced row-echelon
order and kept when independent of the decoded type's row space and of the
rows already kept. The table is checked before it is written."""

import argparse
import os
import sys

LOGICALS = 12
WIDTH = 144
CODES = {0: (12, 6), 1: (6, 6)}

# A = x^3 + y + y^2, B = y^3 + x + x^2, as (x, y) exponents
POLY_A = ((3, 0), (0, 1), (0, 2))
POLY_B = ((0, 3), (1, 0), (2, 0))

SCRIPT = "rtl/gen_bp_logicals.py"
OUTPUT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "cq_bp_logicals.vh")


# ----------------------------------------------------------------------------
# Check matrices
# ----------------------------------------------------------------------------
def check_rows(code, check_type):
    """Rows of H_X (check_type 1) or H_Z (check_type 0) as integers."""
    l, m = CODES[code]
    checks = l * m
    rows = []
    for c in range(checks):
        i, j = divmod(c, m)
        row = 0
        if check_type == 1:
            left, right, sign = POLY_A, POLY_B, 1
        else:
            left, right, sign = POLY_B, POLY_A, -1
        for block, poly in ((0, left), (1, right)):
            for a, b in poly:
                qubit = block * checks + ((i + sign * a) % l) * m + (j + sign * b) % m
                row ^= 1 << qubit
        rows.append(row)
    return rows


# ----------------------------------------------------------------------------
# GF(2) algebra
# ----------------------------------------------------------------------------
def reduced_echelon(rows, width):
    """Reduced row-echelon form as a list of (pivot column, row)."""
    pivots = []
    for row in rows:
        for column, pivot_row in pivots:
            if row >> column & 1:
                row ^= pivot_row
        if row == 0:
            continue
        column = (row & -row).bit_length() - 1
        pivots = [(c, r ^ row if r >> column & 1 else r) for c, r in pivots]
        pivots.append((column, row))
    pivots.sort()
    assert all(c < width for c, _ in pivots)
    return pivots


def null_space(rows, width):
    """One vector per free column, free columns ascending."""
    pivots = reduced_echelon(rows, width)
    pivot_columns = {c for c, _ in pivots}
    basis = []
    for free in range(width):
        if free in pivot_columns:
            continue
        vector = 1 << free
        for column, row in pivots:
            if row >> free & 1:
                vector |= 1 << column
        basis.append(vector)
    return basis


class Span:
    """Incremental GF(2) span with membership test."""

    def __init__(self):
        self.pivots = {}

    def reduce(self, vector):
        while vector:
            top = vector.bit_length() - 1
            if top not in self.pivots:
                return vector
            vector ^= self.pivots[top]
        return 0

    def add(self, vector):
        vector = self.reduce(vector)
        if vector:
            self.pivots[vector.bit_length() - 1] = vector
        return vector != 0


def parity(value):
    return bin(value).count("1") & 1


# ----------------------------------------------------------------------------
# Logical table
# ----------------------------------------------------------------------------
def logicals(code, check_type):
    l, m = CODES[code]
    qubits = 2 * l * m
    decoded = check_rows(code, check_type)
    other = check_rows(code, 1 - check_type)

    span = Span()
    for row in decoded:
        span.add(row)
    kept = []
    for vector in null_space(other, qubits):
        if span.add(vector):
            kept.append(vector)
    check_table(code, check_type, kept)
    return kept


def check_table(code, check_type, rows):
    l, m = CODES[code]
    qubits = 2 * l * m
    decoded = check_rows(code, check_type)
    other = check_rows(code, 1 - check_type)
    name = "CODE %d CHECK_TYPE %d" % (code, check_type)

    if len(rows) != LOGICALS:
        sys.exit("error: %s has %d logical operators, not %d" % (name, len(rows), LOGICALS))
    for index, row in enumerate(rows):
        if row >> qubits:
            sys.exit("error: %s row %d has bits past qubit %d" % (name, index, qubits - 1))
        for check, check_row in enumerate(other):
            if parity(row & check_row):
                sys.exit("error: %s row %d is not in the kernel (check %d)" % (name, index, check))

    # the two check types commute
    for check, check_row in enumerate(decoded):
        if any(parity(check_row & other_row) for other_row in other):
            sys.exit("error: %s check %d anticommutes with the other type" % (name, check))

    # independent modulo the decoded row space
    span = Span()
    for row in decoded:
        span.add(row)
    for index, row in enumerate(rows):
        if not span.add(row):
            sys.exit("error: %s row %d depends on the row space and earlier rows" % (name, index))

    # every kernel vector is a stabilizer plus a combination of the table
    for vector in null_space(other, qubits):
        if span.reduce(vector):
            sys.exit("error: %s table does not span the kernel modulo the row space" % name)


# ----------------------------------------------------------------------------
# Output
# ----------------------------------------------------------------------------
def render():
    digits = WIDTH // 4
    lines = [
        "// " + "=" * 76,
        "// cq_bp_logicals.vh : BP+OSD logical operators, generated",
        "// " + "=" * 76,
        "// Generated by %s. Do not edit, run make bp-logicals." % SCRIPT,
        "// Included inside a module body that declares CODE and CHECK_TYPE. Row i",
        "// has bit q set when data qubit q is in logical operator i. Rows are",
        "// BP_LOGICAL_WIDTH bits wide at both codes, with the bits past the",
        "// build's last qubit zero.",
        "",
        "localparam integer BP_LOGICAL_COUNT = %d;" % LOGICALS,
        "localparam integer BP_LOGICAL_WIDTH = %d;" % WIDTH,
        "",
        "function [BP_LOGICAL_WIDTH-1:0] bp_logical;",
        "  input integer index;",
        "  begin",
        "    bp_logical = {BP_LOGICAL_WIDTH{1'b0}};",
    ]
    first = True
    for code in sorted(CODES):
        for check_type in (0, 1):
            rows = logicals(code, check_type)
            keyword = "if" if first else "end else if"
            first = False
            lines.append("    %s (CODE == %d && CHECK_TYPE == %d) begin" % (keyword, code, check_type))
            lines.append("      case (index)")
            for index, row in enumerate(rows):
                lines.append(
                    "        %2d: bp_logical = %d'h%0*x;" % (index, WIDTH, digits, row)
                )
            lines.append("        default: bp_logical = {BP_LOGICAL_WIDTH{1'b0}};")
            lines.append("      endcase")
    lines.append("    end")
    lines.append("  end")
    lines.append("endfunction")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("-o", "--output", default=OUTPUT, help="file to write, - for stdout")
    parser.add_argument("--check", action="store_true", help="compare with the file instead of writing it")
    args = parser.parse_args()

    text = render()
    if args.check:
        try:
            with open(args.output) as handle:
                committed = handle.read()
        except OSError as error:
            sys.exit("error: %s" % error)
        if committed != text:
            sys.exit("error: %s differs from the output of %s" % (args.output, SCRIPT))
        print("%s matches %s" % (args.output, SCRIPT))
        return
    if args.output == "-":
        sys.stdout.write(text)
    else:
        with open(args.output, "w") as handle:
            handle.write(text)


if __name__ == "__main__":
    main()
