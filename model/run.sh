#!/bin/sh
set -eu

root=$(cd "$(dirname "$0")/.." && pwd)
out=${MODEL_BUILD:-$root/build/model}
mkdir -p "$out"

status=0
for name in order pipe; do
  rumur --deadlock-detection stuck --output "$out/$name.c" "$root/model/$name.m"
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread

  # a run that needs more than five minutes counts as a failure
  if timeout 300 "$out/$name" > "$out/$name.log" 2>&1 && grep -q "No error found" "$out/$name.log"; then
    echo "$name: pass, $(grep -E '^[[:space:]]*[0-9]+ states' "$out/$name.log" | tr -s ' \t' ' ')"
  else
    echo "$name: FAIL, see $out/$name.log"
    status=1
  fi
done
exit $status
