#!/usr/bin/env bash
# Runs the default tasks of every formal/*/*.sby job and fails on anything but a pass.
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-$root/build/formal}
mkdir -p "$out"
out=$(cd "$out" && pwd)

shopt -s nullglob
jobs=("$root"/formal/*/*.sby)
if [ ${#jobs[@]} -eq 0 ]; then
  echo "FAIL no formal jobs found"
  exit 1
fi

failed=0
for job in "${jobs[@]}"; do
  dir=$(dirname "$job")
  file=$(basename "$job")
  name=${file%.sby}

  if ! tasks=$(cd "$dir" && sby --dumpdefaults "$file" 2> /dev/null); then
    echo "FAIL $name: the task list cannot be read"
    failed=1
    continue
  fi
  if [ -z "$tasks" ]; then
    tasks="-"
  fi

  for task in $tasks; do
    if [ "$task" = "-" ]; then
      label=$name
      task_arg=()
    else
      label=${name}_$task
      task_arg=("$task")
    fi
    work=$out/$label

    config=$(cd "$dir" && sby --dumpcfg "$file" "${task_arg[@]}" 2> /dev/null)
    mode=$(awk '$1 == "mode" { print $2; exit }' <<< "$config")
    depth=$(awk '$1 == "depth" { print $2; exit }' <<< "$config")
    mode=${mode:-unknown}
    depth=${depth:-default}

    (cd "$dir" && sby -f -d "$work" "$file" "${task_arg[@]}") > "$work.log" 2>&1
    status=$(awk 'NR == 1 { print $1 }' "$work/status" 2> /dev/null)
    status=${status:-ERROR}

    if [ "$status" = "PASS" ]; then
      echo "PASS $label mode $mode depth $depth"
    else
      echo "FAIL $label mode $mode depth $depth ($status, see $work.log)"
      failed=1
    fi
  done
done

exit $failed
