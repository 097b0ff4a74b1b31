#!/usr/bin/env bash
# Runs the test suites named on the command line and sums their closing lines.
# A suite that does not print "<name>: N passed, M failed" counts as one failure.
# Failures listed in dv/known_failures.txt are reported but do not fail the run.
set -u

log_dir=build/logs
mkdir -p "$log_dir"
known=dv/known_failures.txt
# Suites side by side: one per core, but no more than the free memory holds at
# JOB_MEM_MB each, about the peak of the largest testbench build (1.9 GB for the top
# level at -O0 with two compile jobs)
job_mem=${JOB_MEM_MB:-2000}
cores=$(nproc)
free_mb=$(awk '/^MemAvailable:/ { print int($2 / 1024) }' /proc/meminfo)
jobs=$((free_mb / job_mem))
[ "$jobs" -le "$cores" ] || jobs=$cores
[ "$jobs" -ge 1 ] || jobs=1
jobs=${TEST_JOBS:-$jobs}
echo "== $jobs suites at once ($cores cores, $free_mb MB free, $job_mem MB a build)"

# Processor seconds of the finished children of this shell. The times builtin must run
# in this shell, because a subshell starts with no children of its own.
cpu_seconds() {
  times >"$1"
  tail -n 1 "$1" | awk '{ t = 0; for (i = 1; i <= 2; i++) { split($i, p, /[ms]/); t += p[1] * 60 + p[2] } printf "%.0f", t }'
}

# Models that more than one suite runs are built once, before the suites start
start=$SECONDS
make --no-print-directory -j"$jobs" test-models >"$log_dir/models.log" 2>&1 ||
  echo "note: a shared model did not build (see $log_dir/models.log); its suites report it"
cpu_seconds "$log_dir/models.times" >"$log_dir/models.cpu"
echo "== shared models ($((SECONDS - start)) s, $(cat "$log_dir/models.cpu") s CPU)"

# Suites side by side, up to $jobs at once
for suite in "$@"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  rm -f "$log_dir/$suite.rc"
  (
    start=$SECONDS
    make --no-print-directory "$suite" >"$log_dir/$suite.log" 2>&1
    rc=$?
    cpu_seconds "$log_dir/$suite.times" >"$log_dir/$suite.cpu"
    echo "$rc $((SECONDS - start)) $(cat "$log_dir/$suite.cpu")" >"$log_dir/$suite.rc"
  ) &
done
wait

passed=0
failed=0
unknown=0
known_hit=0

for suite in "$@"; do
  log="$log_dir/$suite.log"
  read -r rc seconds cpu <"$log_dir/$suite.rc" 2>/dev/null || { rc=255; seconds=0; cpu=0; }
  echo "== $suite (${seconds} s, ${cpu} s CPU)"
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
