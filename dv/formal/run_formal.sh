#!/usr/bin/env bash
# Run every proof in dv/formal and summarize
set -u

out=$1
time_limit=${FORMAL_TIME_LIMIT:-300}
parallel=${FORMAL_JOBS:-2}
here=$(cd "$(dirname "$0")" && pwd)

command -v sby > /dev/null || { echo "formal: sby not found on PATH"; exit 1; }
mkdir -p "$out"

# List each job and task as FILE TASK
proofs=()
for file in "$here"/*.sby; do
  tasks=$(awk '/^\[tasks\]/ { inside = 1; next } /^\[/ { inside = 0 } inside && NF { print $1 }' "$file")
  if [ -z "$tasks" ]; then
    proofs+=("$file -")
  else
    for task in $tasks; do proofs+=("$file $task"); done
  fi
done
if [ "${#proofs[@]}" -eq 0 ]; then
  echo "formal: no proof found in $here"
  exit 1
fi
echo "formal: ${#proofs[@]} proofs, $parallel at a time, at most $time_limit s each"

# Describe how a job was proved from its log
describe() {
  local file=$1 dir=$2 engine depth last frame
  engine=$(awk '/^\[engines\]/ { getline; print; exit }' "$file")
  case $engine in
    "abc pdr"*)
      frame=$(grep -oE 'Proved output [0-9]+ in frame [0-9]+' "$dir/logfile.txt" | awk '$NF > max { max = $NF } END { print max + 0 }')
      [ "$frame" -eq 0 ] && frame=$(grep -oE 'engine_0: [0-9]+ : ' "$dir/logfile.txt" | tail -1 | grep -oE '[0-9]+')
      echo "$engine, unbounded, invariant by frame ${frame:-?}" ;;
    smtbmc*)
      depth=$(awk '$1 == "depth" { print $2 }' "$file")
      last=$(grep -oE 'Trying induction in step [0-9]+' "$dir/logfile.txt" | tail -1 | grep -oE '[0-9]+$')
      echo "$engine, unbounded, k-induction with k = $((${depth:-20} - ${last:-0})), base case ${depth:-20} steps" ;;
    *)
      echo "$engine" ;;
  esac
}

# Run one proof and write its summary line to NAME.result
run_job() {
  local file=$1 task=$2 name dir args start code seconds status reason
  name=$(basename "$file" .sby)
  args=()
  if [ "$task" != "-" ]; then
    name="${name}_$task"
    args=("$task")
  fi
  dir="$out/$name"
  rm -rf "$dir" "$out/$name.result"
  start=$(date +%s.%N)
  (cd "$here" && timeout "$time_limit" sby -f -d "$dir" "$(basename "$file")" "${args[@]}") \
      > "$out/$name.log" 2>&1
  code=$?
  seconds=$(printf '%.1f' "$(echo "$(date +%s.%N) - $start" | bc)")
  status=$(awk '{ print $1; exit }' "$dir/status" 2> /dev/null)
  if [ "$code" -eq 124 ]; then
    status=TIMEOUT
  elif [ -z "$status" ]; then
    status=ERROR
  fi
  {
    if [ "$status" = PASS ] && [ "$code" -eq 0 ]; then
      printf '%-8s %-22s %s, %s s\n' PASS "$name" "$(describe "$file" "$dir")" "$seconds"
    elif [ "$status" = ERROR ] && grep -q 'Design elaboration failed' "$dir/model/design.log" 2> /dev/null; then
      reason=$(grep -m1 -E 'error:|ERROR:' "$dir/model/design.log")
      printf '%-8s %-22s the harness does not elaborate: %s\n' "NOT RUN" "$name" "$reason"
    else
      printf '%-8s %-22s %s s, log %s\n' "$status" "$name" "$seconds" "$out/$name.log"
      grep -E 'failed assertion' "$out/$name.log" | sed 's/^.*summary: */         /' | head -5
    fi
  } > "$out/$name.result"
  echo "formal: done $name"
}

# Run the proofs two at a time
for job in "${proofs[@]}"; do
  read -r file task <<< "$job"
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do wait -n; done
  run_job "$file" "$task" &
done
wait

# Summarize in job order; anything but a proof is a failure
passed=0
failed=0
for job in "${proofs[@]}"; do
  read -r file task <<< "$job"
  name=$(basename "$file" .sby)
  [ "$task" != "-" ] && name="${name}_$task"
  if [ ! -s "$out/$name.result" ]; then
    printf '%-8s %-22s no result\n' ERROR "$name"
    failed=$((failed + 1))
  elif grep -q '^PASS ' "$out/$name.result"; then
    passed=$((passed + 1))
    cat "$out/$name.result"
  else
    failed=$((failed + 1))
    cat "$out/$name.result"
  fi
done

echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
