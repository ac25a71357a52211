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
echo "suite: $total runs, $jobs at a time"

# Run the first line of each build alone, so that parallel runs never compile
# into one empty build cache at once; then run the rest in parallel. A missing
# PASSED line or a failing exit status is a failure.
first=$(printf '%s\n' "$selected" | awk '!seen[$3]++')
rest=$(printf '%s\n' "$selected" | awk 'seen[$3]++')
for lines in "$first" "$rest"; do
  [ -n "$lines" ] || continue
  printf '%s\n' "$lines" | xargs -P "$jobs" -L 1 sh -c \
    "$run_one TEST=\$0 SEED=\$1 BUILD=\$2 >/dev/null 2>&1; echo \"done: \$0 seed \$1 build \$2\""
done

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
