#!/usr/bin/env bash
# ============================================================================
# mutant_equiv.sh : mutant copy of a unit proved equal with eqcheck
# ============================================================================
# Usage: mutant_equiv.sh OUT TOP "NAME=VALUE .." "INCLUDES" "LIBS" "DONT_USE"
#                        ORIGINAL_ROOT MUTANT_ROOT SOURCES..
# INCLUDES and SOURCES are paths below each root. The unit is synthesized
# from both trees, and two checks must each end with exit 0:
#   netlists  original netlist against mutant netlist
#   rtl       word-level reference of the original RTL against the mutant
#             netlist, so the proof does not rest on the synthesis alone
# Registers are compared one to one. Any other exit, a refused input or a
# reference finding other than the names in use fails the run.

set -u -o pipefail

if [ $# -lt 9 ]; then
  echo "mutant_equiv.sh: expected OUT TOP PARAMS INCLUDES LIBS DONT_USE ORIGINAL_ROOT MUTANT_ROOT SOURCES.." >&2
  exit 3
fi

out=$1
top=$2
params=$3
includes=$4
libs=$5
dont_use=$6
original_root=$7
mutant_root=$8
shift 8

SYNTH=${SYNTH:-gatesyn}
EQUIV=${EQUIV:-eqcheck}
THREADS=${EQUIV_THREADS:-2}
BUDGET=${EQUIV_BUDGET_S:-600}

for tool in "$SYNTH" "$EQUIV"; do
  command -v "$tool" > /dev/null 2>&1 || { echo "mutant_equiv.sh: $tool is not on PATH" >&2; exit 3; }
done

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
rm -rf "$out"
mkdir -p "$out/in"
out=$(realpath "$out")

# Sources and include folders of one tree, as flags
tree_flags() {
  local root=$1
  shift
  local dir source
  for dir in $includes; do
    test -d "$root/$dir" || { echo "mutant_equiv.sh: $root/$dir is missing" >&2; return 1; }
    printf '%s\n' -I "$(realpath "$root/$dir")"
  done
  for source in "$@"; do
    test -s "$root/$source" || { echo "mutant_equiv.sh: $root/$source is missing" >&2; return 1; }
    printf '%s\n' "$(realpath "$root/$source")"
  done
}

mapfile -t original_files < <(tree_flags "$original_root" "$@") || exit 3
mapfile -t mutant_files < <(tree_flags "$mutant_root" "$@") || exit 3
[ ${#original_files[@]} -gt 0 ] && [ ${#mutant_files[@]} -gt 0 ] || exit 3

if cmp -s <(cat "${@/#/$original_root/}") <(cat "${@/#/$mutant_root/}"); then
  echo "mutant_equiv.sh: the mutant sources equal the original, no mutant was applied" >&2
  exit 3
fi

design_flags=(--top "$top")
for param in $params; do
  design_flags+=(-G "$param")
done

lib_flags=()
lib_list=""
for lib in $libs; do
  test -s "$lib" || { echo "mutant_equiv.sh: $lib is missing" >&2; exit 3; }
  lib_flags+=(--lib "$lib")
  lib_list="$lib_list${lib_list:+, }'$lib'"
done

dont_use_flags=()
for pattern in $dont_use; do
  dont_use_flags+=(--dont-use "$pattern")
done

cd "$out" || exit 3

# ----------------------------------------------------------------------------
# Netlists and reference
# ----------------------------------------------------------------------------
for side in original mutant; do
  if [ "$side" = original ]; then files=("${original_files[@]}"); else files=("${mutant_files[@]}"); fi
  "$SYNTH" "${design_flags[@]}" "${lib_flags[@]}" "${dont_use_flags[@]}" \
    --same-polarity --threads "$THREADS" -o "in/$side.v" "${files[@]}" > "synth_$side.log" 2>&1 \
    || { tail -n 20 "synth_$side.log"; echo "mutant_equiv.sh: synthesis of the $side $top failed" >&2; exit 1; }
done

"$SYNTH" ref "${design_flags[@]}" --findings in/reference.findings -o in/reference.v \
  "${original_files[@]}" > reference.log 2>&1 \
  || { tail -n 20 reference.log; echo "mutant_equiv.sh: reference of $top failed" >&2; exit 1; }

# Names in use are expected, and so is an x of the reference, because the
# rtl check runs with golden_x: free and must hold for every value of it.
# Anything else would need a don't-care.
findings=$(grep -vE '^(wire|memory|module|file|box|x) ' in/reference.findings)
if [ -n "$findings" ]; then
  echo "$findings"
  echo "mutant_equiv.sh: the reference of $top has findings" >&2
  exit 1
fi

# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
cat > netlists.yaml << EOF
input_paths: ['in/original.v', 'in/mutant.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
registers: paired
report_json: 'netlists.json'
log_file: 'netlists.log'
budget_wall_s: $BUDGET
EOF

cat > rtl.yaml << EOF
input_paths:
  - ['in/reference.v', 'in/reference.v.boxes']
  - ['in/mutant.v', 'in/reference.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
coarse_cells: true
golden_x: free
registers: paired
report_json: 'rtl.json'
log_file: 'rtl.log'
budget_wall_s: $BUDGET
EOF

status=0
for check in netlists rtl; do
  "$EQUIV" --config "$check.yaml" > "$check.out" 2>&1
  code=$?
  verdict=$(grep -h 'Verdict' "$check.out" "$check.log" 2>/dev/null | tail -n 1 | sed 's/^.*Verdict: //')
  echo "$check: exit $code, ${verdict:-no verdict line}"
  if [ $code -ne 0 ]; then
    tail -n 10 "$check.out"
    status=1
  fi
done
if [ $status -ne 0 ]; then
  echo "mutant_equiv.sh: the mutant $top is not proved equal to the original" >&2
  exit 1
fi
exit 0
