#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-$root/build/formal}
mkdir -p "$out"
out=$(cd "$out" && pwd)
parallel=${FORMAL_JOBS:-$(nproc)}

run_task() {
  local job=$1 task=$2 dir name label config mode depth limit start status
  dir=$(dirname "$job")
  name=$(basename "$job" .sby)
  label=${name}_$task
  config=$(cd "$dir" && sby --dumpcfg "$name.sby" "$task" 2> /dev/null)
  mode=$(awk '$1 == "mode" { print $2; exit }' <<< "$config")
  depth=$(awk '$1 == "depth" { print $2; exit }' <<< "$config")
  limit=$(awk '$1 == "timeout" { print $2; exit }' <<< "$config")

  # the outer limit only catches a hung tool, the task's own timeout is the one that counts
  start=$(date +%s)
  (cd "$dir" && timeout $((${limit:-600} + 120)) sby -f -d "$out/$label" "$name.sby" "$task") \
    > "$out/$label.log" 2>&1
  status=$(awk 'NR == 1 { print $1 }' "$out/$label/status" 2> /dev/null)
  echo "${status:-ERROR} $label mode ${mode:-?} depth ${depth:-default} $(($(date +%s) - start)) s" \
    > "$out/$label.result"
}
export -f run_task
export out

# longest time limit first, so that the slow tasks start at once, and jobs in their listed order
rm -f "$out"/*.result
list=$out/tasks
: > "$list"
for job in "$root"/formal/*/*.sby; do
  dir=$(dirname "$job")
  tasks=$(cd "$dir" && sby --dumpdefaults "$(basename "$job")")
  [ -n "$tasks" ] || { echo "FAIL $job: no default task"; exit 1; }
  for task in $tasks; do
    limit=$(cd "$dir" && sby --dumpcfg "$(basename "$job")" "$task" | awk '$1 == "timeout" { print $2 }')
    echo "${limit:-0} $job $task" >> "$list"
  done
done
started=$(date +%s)
sort -s -k 1,1rn "$list" | cut -d ' ' -f 2- | xargs -P "$parallel" -L 1 bash -c 'run_task "$@"' _

passed=0
failed=0
while read -r job task; do
  label=$(basename "$job" .sby)_$task
  read -r status rest < "$out/$label.result" 2> /dev/null || { status=ERROR; rest=$label; }
  if [ "$status" = PASS ]; then
    echo "PASS $rest"
    passed=$((passed + 1))
  else
    echo "FAIL $rest ($status, see $out/$label.log)"
    failed=$((failed + 1))
  fi
done < <(cut -d ' ' -f 2- "$list")
echo "formal: $(wc -l < "$list") tasks, $passed passed, $failed failed in $(($(date +%s) - started)) s with $parallel jobs"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
