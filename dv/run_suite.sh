#!/usr/bin/env bash
# Run a test suite in parallel and summarize
set -u

suite=$1
build=$2
jobs=$3
logs=$4
run_one=$5

# Select the suite's lines for the build
selected=$(grep -vE '^\s*(#|$)' "$suite" | awk -v build="$build" 'build == "" || $3 == build')
total=$(printf '%s\n' "$selected" | grep -c . || true)
if [ "$total" -eq 0 ]; then
  echo "suite: no test selected for build '${build:-all}'"
  exit 1
fi

# Share the cores between the parallel runs
cores=$(nproc)
threads=${SIM_THREADS:-$((cores / jobs > 0 ? cores / jobs : 1))}
echo "suite: $total runs, $jobs at a time, $threads simulator threads each"

# Run the lines in parallel and add each run's time to its log. A log left
# from an earlier run is removed first, so that it cannot pass for this one. A
# missing PASSED line or a failing exit status is a failure.
export logs
printf '%s\n' "$selected" | xargs -P "$jobs" -L 1 sh -c \
  "rm -f \"\$logs/\$0.\$1.\$2.log\"; start=\$(date +%s); $run_one TEST=\$0 SEED=\$1 BUILD=\$2 SIM_THREADS=$threads >/dev/null 2>&1; \
  seconds=\$((\$(date +%s) - start)); echo \"run time \$seconds s\" >> \"\$logs/\$0.\$1.\$2.log\"; \
  echo \"done: \$0 seed \$1 build \$2, \$seconds s\""

passed=0
failed=0
known=0
while read -r test seed runbuild flag; do
  log="$logs/$test.$seed.$runbuild.log"
  if [ -f "$log" ] && grep -qE "^TEST $test SEED $seed BUILD $runbuild PASSED" "$log" \
      && grep -qx "simulator exit status 0" "$log"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    if [ "${flag:-}" = "known" ]; then
      known=$((known + 1))
      echo "FAILED (known issue): $test seed $seed build $runbuild"
    else
      echo "FAILED: $test seed $seed build $runbuild, log $log"
    fi
  fi
done <<< "$selected"

echo "known issues among the failures: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq "$known" ]
