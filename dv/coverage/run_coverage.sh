#!/usr/bin/env bash
# Coverage run under Verilator
set -u

out=$1
jobs=$2
suite=dv/tests/suite.txt
runs=${COVERAGE_RUNS:-dv/coverage/runs.txt}
builds="default min"
limit=${COVERAGE_TEST_TIMEOUT:-900}

mkdir -p "$out"
out=$(cd "$out" && pwd)
start=$(date +%s)

# Check the list against the suite: every line must be a suite line, and every
# test and build of the suite must have a line
[ -f "$runs" ] || { echo "coverage: no list of runs $runs"; exit 1; }
stray=$(awk 'NR == FNR { if ($0 !~ /^[[:space:]]*(#|$)/) suite[$1 " " $2 " " $3] = 1; next }
  /^[[:space:]]*(#|$)/ { next }
  !(($1 " " $2 " " $3) in suite) { print "  " $1 " seed " $2 " build " $3 }' "$suite" "$runs")
missing=$(awk 'NR == FNR { if ($0 !~ /^[[:space:]]*(#|$)/) listed[$1 " " $3] = 1; next }
  /^[[:space:]]*(#|$)/ { next }
  !(($1 " " $3) in listed) && !seen[$1 " " $3]++ { print "  " $1 " build " $3 }' "$runs" "$suite")
if [ -n "$stray" ] || [ -n "$missing" ]; then
  [ -z "$stray" ] || printf 'coverage: lines of %s not in the suite:\n%s\n' "$runs" "$stray"
  [ -z "$missing" ] || printf 'coverage: tests of the suite without a line in %s:\n%s\n' "$runs" "$missing"
  exit 1
fi

# Compile the reference model once for both builds
echo "coverage: compiling the reference model"
mkdir -p "$out/model"
rm -f "$out/model"/*.o "$out/model/libmodel.a"
for source in dv/model/*.c; do
  case $(basename "$source") in test_*) continue ;; esac
  gcc -O2 -fPIC -c "$source" -o "$out/model/$(basename "$source" .c).o" || exit 1
done
ar rcs "$out/model/libmodel.a" "$out/model"/*.o || exit 1

# Build both configurations side by side, sharing the jobs. Verilator skips a
# build whose inputs have not changed since the last run in the same folder.
build_jobs=$(( jobs / 2 > 0 ? jobs / 2 : 1 ))
declare -A builder
for build in $builds; do
  define=
  [ "$build" = min ] && define=+define+LMF_BUILD_MIN
  rm -rf "$out/$build/runs"
  mkdir -p "$out/$build/runs"

  # Relink every time, because the binary does not depend on the model library
  rm -f "$out/$build/obj/Vlmf_tb"
  echo "coverage: building $build with $build_jobs jobs"
  verilator --binary --timing -j "$build_jobs" \
    --coverage-line --coverage-user --x-initial unique \
    --output-split 5000 --output-split-cfuncs 1000 \
    -Wno-fatal -Wno-lint -Wno-style -Wno-ZERODLY -Wno-SYMRSVDWORD \
    -CFLAGS -O1 $define --top-module lmf_tb -f dv/tb/tb.f "$out/model/libmodel.a" \
    -Mdir "$out/$build/obj" > "$out/$build/build.log" 2>&1 &
  builder[$build]=$!
done
status=0
for build in $builds; do
  if ! wait "${builder[$build]}"; then
    echo "coverage: build $build failed, log $out/$build/build.log"
    tail -20 "$out/$build/build.log"
    status=1
  fi
done
[ "$status" -eq 0 ] || exit 1

# Take the suite lines of the list, with their flags from the suite
selected=$(awk 'NR == FNR { if ($0 !~ /^[[:space:]]*(#|$)/) listed[$1 " " $2 " " $3] = 1; next }
  /^[[:space:]]*(#|$)/ { next }
  ($1 " " $2 " " $3) in listed' "$runs" "$suite")
total=$(printf '%s\n' "$selected" | grep -c .)
echo "coverage: builds done after $(( $(date +%s) - start )) s; $total runs from $runs, $jobs at a time"
export out limit
printf '%s\n' "$selected" | xargs -P "$jobs" -L 1 sh -c '
  test=$0 seed=$1 build=$2
  extra=
  [ "$test" = random_start ] && extra=+verilator+rand+reset+2
  log="$out/$build/runs/$test.$seed.log"
  timeout "$limit" "$out/$build/obj/Vlmf_tb" +TEST="$test" +verilator+seed+"$seed" $extra \
    +verilator+coverage+file+"$out/$build/runs/$test.$seed.dat" > "$log" 2>&1
  echo "simulator exit status $?" >> "$log"
  echo "done: $test seed $seed build $build"
'

# Judge each run as the suite does, with the known failures under Verilator
passed=0
failed=0
known=0
while read -r test seed build flag; do
  log="$out/$build/runs/$test.$seed.log"
  if grep -qE "^TEST $test SEED $seed BUILD $build PASSED" "$log" \
      && grep -qx "simulator exit status 0" "$log"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    if [ "${flag:-}" = known ]; then
      known=$((known + 1))
      echo "FAILED (known issue): $test seed $seed build $build"
    elif grep -qE "^$test $seed $build \|" dv/coverage/known.txt; then
      known=$((known + 1))
      echo "FAILED (known under Verilator): $test seed $seed build $build, log $log"
    else
      echo "FAILED: $test seed $seed build $build, log $log"
    fi
  fi
done <<< "$selected"
echo "coverage: runs done after $(( $(date +%s) - start )) s"
echo "coverage: $passed passed, $failed failed, $known of them known issues"

# Merge each build's data, annotate the sources and report the figures
for build in $builds; do
  echo "coverage: merging $build"
  verilator_coverage --write "$out/$build/merged.dat" "$out/$build/runs"/*.dat \
    > "$out/$build/merge.log" 2>&1 || { echo "coverage: merge of $build failed"; status=1; continue; }
  rm -rf "$out/$build/annotated"
  verilator_coverage --annotate "$out/$build/annotated" --annotate-min 1 \
    "$out/$build/merged.dat" > "$out/$build/annotate.log" 2>&1 \
    || { echo "coverage: annotation of $build failed"; status=1; }
done
[ "$status" -eq 0 ] || exit 1

python3 dv/coverage/report.py --exclusions dv/coverage/exclusions.txt --target 90 \
  --report "$out/report.txt" \
  --build default "$out/default/merged.dat" "$out/default/runs" \
  --build min "$out/min/merged.dat" "$out/min/runs" || status=1

echo "coverage: finished after $(( $(date +%s) - start )) s"
[ "$failed" -eq "$known" ] || status=1
exit "$status"
