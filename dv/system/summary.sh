#!/bin/sh
# ============================================================================
# summary.sh : test totals with the listed known issues
# ============================================================================
# A log counts its PASS and FAIL lines. A log whose program did not exit 0,
# or that lacks its closing line, adds one failure. A failing run listed in
# known_issues.tsv is reported as a known issue and does not count as failed.

list="$(dirname "$0")/known_issues.tsv"
passed=0
failed=0
known=0
for log in "$@"; do
  name=$(basename "$log" .log)
  base=${name%%.*}
  reason=$(awk -F '\t' -v run="$base" '$1 == run { print $2 }' "$list")
  if [ ! -f "$log" ]; then
    echo "FAIL $name: no log"
    failed=$((failed + 1))
    continue
  fi
  p=$(grep -c '^PASS ' "$log")
  f=$(grep -c '^FAIL ' "$log")
  bad=$f
  if ! grep -Eq '^[0-9]+ passed, [0-9]+ failed$' "$log"; then
    echo "FAIL $name: no closing line ($(tail -1 "$log"))"
    bad=$((bad + 1))
  elif [ "$f" -eq 0 ] && ! grep -q '^exit 0$' "$log"; then
    echo "FAIL $name: $(grep '^exit ' "$log")"
    bad=$((bad + 1))
  fi
  if [ "$bad" -gt 0 ] && [ -n "$reason" ]; then
    grep '^FAIL ' "$log" | sed "s/^/KNOWN ISSUE $name: /"
    echo "KNOWN ISSUE $name: $reason"
    known=$((known + 1))
    continue
  fi
  grep '^FAIL ' "$log" | sed "s/^/$name: /"
  passed=$((passed + p))
  failed=$((failed + bad))
done
[ "$known" -gt 0 ] && echo "$known known issues, listed in dv/system/known_issues.tsv"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
