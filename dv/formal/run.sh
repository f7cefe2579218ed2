#!/usr/bin/env bash
set -uo pipefail

out=${1:-build/formal}
limit=${FORMAL_TIME_LIMIT:-2400}
jobs=${FORMAL_JOBS:-3}
mkdir -p "$out"

run_task() {
  local job=$1 task=$2 out=$3 limit=$4
  local name started code seconds status config mode depth
  name=$(basename "$job" .sby)
  started=$(date +%s)
  timeout "$limit" sby -f --prefix "$out/$task/$name" "$job" "$task" >"$out/${name}_$task.log" 2>&1
  code=$?
  seconds=$(($(date +%s) - started))
  status=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$out/${name}_$task.log" | tail -n 1)
  if [ "$code" -eq 124 ]; then
    status=TIMEOUT
  elif [ "$code" -ne 0 ] && [ "$status" = PASS ]; then
    status=ERROR
  fi

  # mode and depth as sby resolved them for this task
  config="$out/$task/${name}_$task/config.sby"
  mode=$(sed -n 's/^mode \([a-z]*\).*/\1/p' "$config" 2>/dev/null | head -n 1)
  depth=$(sed -n 's/^depth \([0-9]*\).*/\1/p' "$config" 2>/dev/null | head -n 1)
  if [ "$mode" = prove ] && grep -q '^abc pdr' "$config" 2>/dev/null; then
    depth=unbounded
  fi
  printf '%-8s %-10s %-6s depth %-9s %-8s %5ds\n' "$name" "$task" "${mode:-?}" "${depth:-20}" \
    "${status:-ERROR}" "$seconds"
}
export -f run_task

# one line per task, then the tally
for job in dv/formal/*.sby; do
  for task in $(sby --dumptasks "$job"); do
    echo "$job $task"
  done
done >"$out/tasks.txt"

xargs -P "$jobs" -L 1 bash -c 'run_task "$0" "$1" "'"$out"'" "'"$limit"'"' \
  <"$out/tasks.txt" >"$out/summary.txt"
cat "$out/summary.txt"

# a task that printed no line was killed or never ran, and counts as failed
expected=$(wc -l <"$out/tasks.txt")
passed=$(awk '$6 == "PASS"' "$out/summary.txt" | wc -l)
failed=$((expected - passed))
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
