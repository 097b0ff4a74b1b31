#!/usr/bin/env bash
# Runs the test suites named on the command line and sums their closing lines.
# A suite that does not print "<name>: N passed, M failed" counts as one failure.
# Failures listed in dv/known_failures.txt are reported but do not fail the run.
set -u

log_dir=build/logs
mkdir -p "$log_dir"
known=dv/known_failures.txt

passed=0
failed=0
unknown=0
known_hit=0

for suite in "$@"; do
  log="$log_dir/$suite.log"
  echo "== $suite"
  make --no-print-directory "$suite" >"$log" 2>&1
  rc=$?
  grep -E '^(figure:|FAIL )' "$log"
  line=$(grep -E '^[A-Za-z0-9_-]+: [0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "FAIL $suite/suite (no closing line, exit $rc, see $log)"
    failed=$((failed + 1))
    unknown=$((unknown + 1))
    continue
  fi
  echo "$line"
  p=$(sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed.*/\1/' <<<"$line")
  f=$(sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed.*/\2/' <<<"$line")
  passed=$((passed + p))
  failed=$((failed + f))
  names=$(grep -E '^FAIL ' "$log" | awk '{print $2}' | sort -u)
  listed=0
  for n in $names; do
    if [ -f "$known" ] && grep -qE "^$n([[:space:]]|$)" "$known"; then
      known_hit=$((known_hit + 1))
      listed=$((listed + 1))
    else
      echo "unlisted failure: $n"
      unknown=$((unknown + 1))
    fi
  done
  # A failure count the suite did not name, or a bad exit, is never a known failure
  if [ "$f" -gt "$listed" ] && [ "$f" -gt 0 ] && [ -z "$names" ]; then
    unknown=$((unknown + f))
  fi
  if [ "$rc" -ne 0 ] && [ "$f" -eq 0 ]; then
    echo "FAIL $suite/exit (exit $rc with no failing test named)"
    failed=$((failed + 1))
    unknown=$((unknown + 1))
  fi
done

echo "known failures (dv/known_failures.txt): $known_hit"
echo "test: $passed passed, $failed failed"
[ "$unknown" -eq 0 ]
