#!/usr/bin/env bash
# Mutation run
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=${TABLE:-$here/table.tsv}
out=$(mkdir -p "${OUT:-$root/build}/mutants" && cd "${OUT:-$root/build}/mutants" && pwd)
suite_logs=$(dirname "$out")/tests
jobs=${JOBS:-2}
cores=$(nproc)
threads=${SIM_THREADS:-$((cores / jobs > 0 ? cores / jobs : 1))}
timeout_factor=${TIMEOUT_FACTOR:-10}
max_waivers=2
target_rows=30

# Copy the snapshot of the repository that every run starts from
make_copy() {
  rm -rf "$1"
  cp -r "$out/source" "$1"
}

# Run one test in a copy with its own build folder, print its status and seconds
run_test() {
  local copy=$1 test=$2 seed=$3 build=$4 limit=$5 build_dir=$6 start status
  start=$(date +%s)
  (cd "$copy" && timeout --kill-after=10 "$limit" make --no-print-directory run-one \
    TEST="$test" SEED="$seed" BUILD="$build" OUT="$build_dir" SIM_THREADS="$threads") \
    >"$copy/make.$test.$seed.$build.log" 2>&1
  status=$?
  echo "$status $(($(date +%s) - start))"
}

# Judge a finished run from its status and log
judge() {
  local status=$1 log=$2 test=$3 seed=$4 build=$5
  local tag="TEST $test SEED $seed BUILD $build"
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    echo timeout
  elif [ ! -f "$log" ]; then
    echo unparsed
  elif ! grep -q "^$tag starting" "$log"; then
    [ "$status" -ne 0 ] && echo no-build || echo unparsed
  elif grep -q "^$tag FAILED" "$log" || [ "$status" -ne 0 ]; then
    echo failed
  elif grep -q "^$tag PASSED" "$log"; then
    echo passed
  else
    echo unparsed
  fi
}

# Read the rows of the table as id, file, line, old, new, test and waiver
table_rows() {
  awk -F'\t' '$1 ~ /^M[0-9]+$/ { print $1 "\t" $3 "\t" $4 "\t" $7 "\t" $8 "\t" $9 "\t" $11 }' "$table"
}

# Baseline: take the suite's pass of the line when no source has changed since,
# or else run the line on the unmutated copy
baseline_one() {
  local test=$1 seed=$2 build=$3 result status seconds
  local log=$suite_logs/$test.$seed.$build.log build_dir=$out/base/build
  if [ -f "$log" ] && grep -q "^TEST $test SEED $seed BUILD $build PASSED" "$log" \
      && grep -qx "simulator exit status 0" "$log" && grep -qE '^run time [0-9]+ s$' "$log" \
      && [ -z "$(find "$root/rtl" "$root/dv" "$root/tools" "$root/Makefile" -newer "$log" -print -quit)" ]; then
    seconds=$(awk '/^run time [0-9]+ s$/ { print $3 }' "$log" | tail -1)
    echo "$test $seed $build passed $seconds" >"$out/base/$test.$seed.$build.result"
    echo "baseline: $test seed $seed build $build passed in the suite run in ${seconds}s"
    return 0
  fi
  read -r status seconds < <(run_test "$out/base" "$test" "$seed" "$build" 1800 "$build_dir")
  result=$(judge "$status" "$build_dir/tests/$test.$seed.$build.log" "$test" "$seed" "$build")
  echo "$test $seed $build $result $seconds" >"$out/base/$test.$seed.$build.result"
  echo "baseline: $test seed $seed build $build $result in ${seconds}s"
}

# Mutant: plant one row in its own copy and run its test
mutant_one() {
  local id=$1 file line old new test seed build waiver copy found limit status seconds result
  IFS=$'\t' read -r _ file line old new test waiver < <(table_rows | awk -F'\t' -v id="$id" '$1 == id')
  read -r test seed build <<<"$test"
  copy=$out/$id
  make_copy "$copy"

  # Find the old text at its line, or as the one line that holds it
  found=$(awk -v line="$line" -v old="$old" '
    { text = $0; sub(/^ +/, "", text); sub(/ +$/, "", text) }
    text == old { hits[++count] = FNR; if (FNR == line) exact = FNR }
    END { if (exact) print exact; else if (count == 1) print hits[1] }' "$copy/$file" 2>/dev/null)
  if [ -z "$found" ]; then
    echo "$id gone 0" >"$out/$id.result"
    echo "mutant $id: line gone ($file:$line)"
    return 0
  fi

  # Replace the line, keeping its indentation
  awk -v line="$found" -v new="$new" '
    FNR == line { match($0, /^ */); $0 = substr($0, 1, RLENGTH) new }
    { print }' "$copy/$file" >"$copy/$file.new" && mv "$copy/$file.new" "$copy/$file"

  read -r _ _ _ _ seconds < "$out/base/$test.$seed.$build.result"
  limit=$((60 + timeout_factor * seconds))
  read -r status seconds < <(run_test "$copy" "$test" "$seed" "$build" "$limit" "$copy/build")
  result=$(judge "$status" "$copy/build/tests/$test.$seed.$build.log" "$test" "$seed" "$build")
  case "$result" in
    failed) result=killed ;;
    passed) result=survived ;;
  esac

  # Accept a waived survivor, and repeat the equivalence check of one that
  # the table calls equivalent
  if [ "$result" = survived ] && [ "${waiver%%.*}" = Waived ]; then
    result=waived
  elif [ "$result" = survived ] && [ "${waiver%%.*}" = Equivalent ]; then
    local unit reset=rst_n
    unit=$(basename "$file" .sv)
    grep -q "rst_n" "$copy/$file" || reset=
    if (cd "$copy" && make --no-print-directory equiv UNIT="$unit" EQUIV_RESET="$reset" \
        GOLDEN="$root" OUT="$copy/build") >"$copy/equiv.log" 2>&1; then
      result=equivalent
    else
      echo "mutant $id: listed as equivalent, but $unit did not prove equivalent, see $copy/equiv.log"
    fi
  fi
  echo "$id $result $seconds" >"$out/$id.result"
  echo "mutant $id: $result by $test seed $seed build $build in ${seconds}s ($file:$found)"
}

case "${1:-all}" in
  baseline-one) shift; baseline_one "$@"; exit 0 ;;
  mutant-one) shift; mutant_one "$@"; exit 0 ;;
  all) ;;
  *) echo "usage: run.sh [all]" >&2; exit 2 ;;
esac

export -f make_copy run_test judge table_rows baseline_one mutant_one
export root table out suite_logs threads timeout_factor

rows=$(table_rows)
echo "mutants: $(printf '%s\n' "$rows" | grep -c .) rows from $table, $jobs at a time," \
  "$threads simulator threads each, scratch copies in $out"
rm -f "$out"/*.result

# Take the parts of the repository that a test needs, once, so that edits
# made during the run do not reach later copies
rm -rf "$out/source"
mkdir -p "$out/source"
cp -r "$root/rtl" "$root/dv" "$root/tools" "$root/Makefile" "$out/source/" || exit 1

# Check every row's test on the unmutated copy, with the model library built
# once before the parallel runs
make_copy "$out/base"
(cd "$out/base" && make --no-print-directory OUT="$out/base/build" "$out/base/build/model/libmodel.so") \
  >"$out/base/model.log" 2>&1 || { echo "FAILED: the reference model does not build, see $out/base/model.log"; exit 1; }
printf '%s\n' "$rows" | cut -f6 | sort -u | xargs -r -P "$jobs" -L 1 bash -c 'baseline_one "$@"' _
bad_baseline=0
while read -r test seed build result _; do
  if [ "$result" != passed ]; then
    echo "FAILED: baseline: $test seed $seed build $build does not pass unmutated ($result), so it cannot judge a mutant"
    bad_baseline=$((bad_baseline + 1))
  fi
done < <(cat "$out"/base/*.result)

# Run the mutants of the rows whose test passed
printf '%s\n' "$rows" | while IFS=$'\t' read -r id _ _ _ _ test _; do
  read -r t s b <<<"$test"
  read -r _ _ _ result _ <"$out/base/$t.$s.$b.result"
  [ "$result" = passed ] && echo "$id"
done | xargs -r -P "$jobs" -n 1 bash -c 'mutant_one "$1"' _

# Tally the results and write them into the table
declare -A count=()
failures=0
waivers=0
summary=$(mktemp)
while IFS=$'\t' read -r id _ _ _ _ test waiver; do
  result=unrun
  [ -f "$out/$id.result" ] && read -r _ result _ <"$out/$id.result"
  [ "${waiver%%.*}" = Waived ] && waivers=$((waivers + 1))
  count[$result]=$((${count[$result]:-0} + 1))
  case "$result" in
    survived | timeout | unparsed | unrun)
      echo "FAILED: $id $result ($test)"
      failures=$((failures + 1))
      ;;
  esac
  printf '%s\t%s\n' "$id" "$result" >>"$summary"
done <<<"$rows"

awk -F'\t' -v OFS='\t' 'NR == FNR { result[$1] = $2; next }
  $1 in result { $10 = result[$1] } { print }' "$summary" "$table" >"$table.new" && mv "$table.new" "$table"
rm -f "$summary"

live=$(( $(printf '%s\n' "$rows" | grep -c .) - ${count[gone]:-0} - ${count[no-build]:-0} ))
echo "mutants: killed ${count[killed]:-0}, equivalent ${count[equivalent]:-0}," \
  "survived ${count[survived]:-0}, waived ${count[waived]:-0}," \
  "timeout ${count[timeout]:-0}, line gone ${count[gone]:-0}, does not build ${count[no-build]:-0}," \
  "unparsed ${count[unparsed]:-0}, not run ${count[unrun]:-0}"
if [ "$live" -lt "$target_rows" ]; then
  echo "mutants: $live rows still judge the tests, fewer than $target_rows; prune the table and draw more rows"
fi
if [ "$waivers" -gt "$max_waivers" ]; then
  echo "FAILED: $waivers waivers, at most $max_waivers are allowed"
  failures=$((failures + 1))
fi
[ "$bad_baseline" -eq 0 ] && [ "$failures" -eq 0 ]
