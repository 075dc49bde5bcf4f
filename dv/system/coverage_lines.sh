#!/bin/sh
# ============================================================================
# coverage_lines.sh : covered lines per file from annotated sources
# ============================================================================
# Verilator marks each instrumented line with its count, and a line never
# reached with a count of zero. A file without an annotation fails unless
# the coverage data holds no point of it.

dir=$1
data=$2
shift 2
status=0
for source in "$@"; do
  file="$dir/$(basename "$source")"
  if [ ! -f "$file" ]; then
    if grep -q "$(basename "$source")" "$data"; then
      echo "FAIL coverage $(basename "$source"): no annotated file"
      status=1
    else
      echo "coverage $(basename "$source"): no coverage points"
    fi
    continue
  fi
  total=$(grep -Ec '^[ %][0-9]{6}' "$file")
  missed=$(grep -Ec '^%0{6}' "$file")
  echo "coverage $(basename "$source"): $((total - missed)) of $total lines"
done
exit $status
