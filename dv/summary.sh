#!/bin/sh
# ============================================================================
# summary.sh : test totals over testbench logs
# ============================================================================
# A log counts its PASS and FAIL lines. A log whose program did not exit 0,
# or that lacks its closing "N passed, N failed" line, adds one failure.

passed=0
failed=0
for log in "$@"; do
  name=$(basename "$log" .log)
  if [ ! -f "$log" ]; then
    echo "FAIL $name: no log"
    failed=$((failed + 1))
    continue
  fi
  p=$(grep -c '^PASS ' "$log")
  f=$(grep -c '^FAIL ' "$log")
  passed=$((passed + p))
  failed=$((failed + f))
  grep '^FAIL ' "$log" | sed "s/^/$name: /"
  if ! grep -Eq '^[0-9]+ passed, [0-9]+ failed$' "$log"; then
    echo "FAIL $name: no closing line ($(tail -1 "$log"))"
    failed=$((failed + 1))
  elif [ "$f" -eq 0 ] && ! grep -q '^exit 0$' "$log"; then
    echo "FAIL $name: $(grep '^exit ' "$log")"
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
