#!/usr/bin/env bash
# ============================================================================
# equiv.sh : gatesyn netlist against RTL with eqcheck
# ============================================================================
# Usage: equiv.sh OUT TOP "NAME=VALUE .." "INCLUDE_DIRS" "LIBS" "DONT_USE" SOURCES..
# EQUIV_BLACKBOX names modules (RAM wrappers) that both sides keep as boxes,
# so that the check compares them at their pins. EQUIV_ALLOW_X=1 accepts x
# findings of the reference (reads past the end of a table) and lets such an
# x take any value, which the unit's make rule must give a reason for.
# Only an eqcheck exit of 0 passes. A refused input, a finding that the
# check would have to waive, no answer and a fault all fail.

set -u -o pipefail

if [ $# -lt 7 ]; then
  echo "equiv.sh: expected OUT TOP PARAMS INCLUDES LIBS DONT_USE SOURCES.." >&2
  exit 3
fi

out=$1
top=$2
params=$3
includes=$4
libs=$5
dont_use=$6
shift 6

SYNTH=${SYNTH:-gatesyn}
EQUIV=${EQUIV:-eqcheck}
THREADS=${EQUIV_THREADS:-2}
BUDGET=${EQUIV_BUDGET_S:-600}

for tool in "$SYNTH" "$EQUIV"; do
  command -v "$tool" > /dev/null 2>&1 || { echo "equiv.sh: $tool is not on PATH" >&2; exit 3; }
done

# ----------------------------------------------------------------------------
# Inputs, one folder below the folder that the checker runs in
# ----------------------------------------------------------------------------
rm -rf "$out"
mkdir -p "$out/in"
out=$(realpath "$out")

sources=()
for source in "$@"; do
  test -s "$source" || { echo "equiv.sh: $source is missing" >&2; exit 3; }
  sources+=("$(realpath "$source")")
done

design_flags=(--top "$top")
# A box is named by its parameters, because the checker reads no
# parameters on an instance.
for box in ${EQUIV_BLACKBOX:-}; do
  design_flags+=(--blackbox "$box")
done
if [ -n "${EQUIV_BLACKBOX:-}" ]; then
  design_flags+=(--boxes-by-parameters)
fi
for param in $params; do
  design_flags+=(-G "$param")
done
for dir in $includes; do
  design_flags+=(-I "$(realpath "$dir")")
done

lib_flags=()
lib_list=""
for lib in $libs; do
  test -s "$lib" || { echo "equiv.sh: $lib is missing" >&2; exit 3; }
  lib_flags+=(--lib "$lib")
  lib_list="$lib_list${lib_list:+, }'$lib'"
done

dont_use_flags=()
for pattern in $dont_use; do
  dont_use_flags+=(--dont-use "$pattern")
done

cd "$out" || exit 3

# ----------------------------------------------------------------------------
# Netlist and reference
# ----------------------------------------------------------------------------
# Registers keep their polarity, so that the check can pair them.
"$SYNTH" "${design_flags[@]}" "${lib_flags[@]}" "${dont_use_flags[@]}" \
  --same-polarity --threads "$THREADS" --stages in/stages -o in/netlist.v \
  "${sources[@]}" > synth.log 2>&1 \
  || { tail -n 20 synth.log; echo "equiv.sh: synthesis of $top failed" >&2; exit 1; }

"$SYNTH" ref "${design_flags[@]}" --findings in/reference.findings -o in/reference.v \
  "${sources[@]}" > reference.log 2>&1 \
  || { tail -n 20 reference.log; echo "equiv.sh: reference of $top failed" >&2; exit 1; }

# Names in use are expected. Anything else would need a don't-care or a
# waiver, so it stops the check, unless x findings are accepted for the unit.
golden_x=free
expected='^(wire|memory|module|file|box) '
if [ "${EQUIV_ALLOW_X:-0}" = 1 ]; then
  expected='^(wire|memory|module|file|box|x|warning) '
  if grep -qE '^(x|warning) ' in/reference.findings; then
    golden_x=dont_care
    echo "equiv.sh: accepted x findings of the reference:"
    grep -E '^(x|warning) ' in/reference.findings
  fi
fi
findings=$(grep -vE "$expected" in/reference.findings)
if [ -n "$findings" ]; then
  echo "$findings"
  echo "equiv.sh: the reference of $top has findings" >&2
  exit 1
fi

# ----------------------------------------------------------------------------
# Check
# ----------------------------------------------------------------------------
cat > job.yaml << EOF
input_paths:
  - ['in/reference.v', 'in/reference.v.boxes']
  - ['in/netlist.v', 'in/reference.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $BUDGET
EOF

"$EQUIV" --config job.yaml > equiv.log 2>&1
status=$?
grep -E 'Verdict' equiv.log | tail -n 1
if [ $status -ne 0 ]; then
  tail -n 20 equiv.log
  echo "equiv.sh: $top is not proved equivalent (exit $status)" >&2
  exit 1
fi
exit 0
