#!/bin/sh
# ============================================================================
# summary.sh : sequencer test totals with known failures
# ============================================================================
# Arguments: the known-failure list, then the logs. A FAIL line of a listed
# test is reported as KNOWN and is not counted as a failure. An entry
# NAME@BUILD holds only in that build's logs (run_BUILD*.log). A log whose
# program crashed or lacks its closing line adds one failure, and so does a
# nonzero exit that no FAIL line explains.

known_list=$1
shift
if [ ! -r "$known_list" ]; then
  echo "FAIL known list $known_list missing"
  echo "0 passed, 1 failed"
  exit 1
fi

is_known() {
  grep -v '^#' "$known_list" | awk -v name="$1" -v qualified="$1@$2" \
    '$1 == name || $1 == qualified { found = 1 } END { exit !found }'
}

known_reason() {
  grep -v '^#' "$known_list" | awk -v name="$1" -v qualified="$1@$2" \
    '$1 == name || $1 == qualified { $1 = ""; sub(/^ +/, ""); print; exit }'
}

passed=0
failed=0
known=0
for log in "$@"; do
  name=$(basename "$log" .log)
  build=$(echo "$name" | sed -n 's/^run_\([^_]*\).*/\1/p')
  if [ ! -f "$log" ]; then
    echo "FAIL $name: no log"
    failed=$((failed + 1))
    continue
  fi
  passed=$((passed + $(grep -c '^PASS ' "$log")))
  unknown=0
  for test in $(awk '/^FAIL / {print $2}' "$log"); do
    line=$(grep "^FAIL $test " "$log" | head -1)
    if is_known "$test" "$build"; then
      reason=$(known_reason "$test" "$build")
      echo "KNOWN $name: ${line#FAIL } : $reason"
      known=$((known + 1))
    else
      echo "$name: $line"
      grep -E "^  (MISMATCH test $test |$test seed)" "$log" | head -3 | sed "s/^/$name:/"
      unknown=$((unknown + 1))
    fi
  done
  failed=$((failed + unknown))
  if ! grep -Eq '^[0-9]+ passed, [0-9]+ failed$' "$log"; then
    echo "FAIL $name: no closing line, the run ended with: $(grep -v '^exit ' "$log" | tail -1)"
    failed=$((failed + 1))
  elif ! grep -q '^exit ' "$log"; then
    echo "FAIL $name: no exit code"
    failed=$((failed + 1))
  elif [ "$unknown" -eq 0 ] && [ "$(grep -c '^FAIL ' "$log")" -eq 0 ] && ! grep -q '^exit 0$' "$log"; then
    echo "FAIL $name: $(grep '^exit ' "$log")"
    failed=$((failed + 1))
  fi
done
# Runs against the model alone pass every test, so only RTL logs count here
rtl_logs=$(for log in "$@"; do case $(basename "$log") in *_model*) ;; *) echo "$log" ;; esac; done)
for entry in $(grep -v '^#' "$known_list" | awk 'NF {print $1}'); do
  test=${entry%@*}
  logs=$rtl_logs
  [ "$test" != "$entry" ] && logs=$(for log in $rtl_logs; do case $(basename "$log") in run_${entry#*@}[_.]*) echo "$log" ;; esac; done)
  if [ -n "$logs" ] && cat $logs 2>/dev/null | grep -q "^PASS $test "; then
    echo "NOTE $entry is listed as a known failure but passed"
  fi
done
[ "$known" -gt 0 ] && echo "known failures, not counted: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
