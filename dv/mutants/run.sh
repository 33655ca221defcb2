#!/usr/bin/env bash
# usage: SIM=... SEED_OPT=... TOP_OPT=... FAIL_PATTERN=... BUILD=dir JOBS=n run.sh TABLE
set -u
table=$1
waived=dv/mutants/waived.txt
known=dv/mutants/survivors.txt
root=$(pwd)
mkdir -p "$BUILD"

run_row() {
  local id=$1 file=$2 line=$3 kind=$4 old=$5 new=$6 test=$7
  local work=$BUILD/$id
  rm -rf "$work"
  mkdir -p "$work"
  cp -r "$root/rtl" "$root/dv" "$work/"

  # the drawn line must still be there
  local current
  current=$(sed -n "${line}p" "$work/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    echo "GONE $id $file:$line"
    return
  fi
  OLD="$old" NEW="$new" LINE="$line" python3 - "$work/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path, encoding="utf-8").read().split("\n")
index = int(os.environ["LINE"]) - 1
indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + os.environ["NEW"]
open(path, "w", encoding="utf-8").write("\n".join(lines))
PY

  local name=${test%% *} seed=${test#* } files top
  case $name in
    unit_*)
      files=dv/unit/${name#unit_}/files.f
      top=$(sed -n 's/^\/\/ top: *//p' "$work/$files" | head -n 1)
      ;;
    *)
      files=dv/tb.f
      top=tb
      ;;
  esac
  (cd "$work" && timeout 900 $SIM -f "$files" $TOP_OPT "$top" $SEED_OPT "$seed" "+TEST=$name" >run.log 2>&1)
  local rc=$?
  if [ $rc -eq 124 ]; then
    echo "TIMEOUT $id $file:$line $name"
  elif [ $rc -ne 0 ] && grep -qE "$FAIL_PATTERN" "$work/run.log"; then
    echo "KILLED $id $file:$line $name"
  elif [ $rc -eq 0 ] && grep -q "TEST PASSED" "$work/run.log"; then
    echo "SURVIVED $id $file:$line $name"
  else
    echo "NOBUILD $id $file:$line $name"
  fi
  rm -rf "$work/rtl" "$work/dv"
}
export -f run_row
export root

grep -v '^#' "$table" | while IFS=$'\t' read -r id file line kind old new test; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$kind" "$old" "$new" "$test"
done | xargs -0 -n 7 -P "$JOBS" bash -c 'run_row "$@"' _ >"$BUILD/results.txt"

sort -k2 "$BUILD/results.txt"
killed=$(grep -c '^KILLED' "$BUILD/results.txt")
survived=0
known_survived=0
while read -r verdict id rest; do
  if [ -f "$waived" ] && grep -q "^$id " "$waived"; then
    echo "waived $id: $(grep "^$id " "$waived" | cut -d' ' -f2-)"
  elif [ -f "$known" ] && grep -q "^$id " "$known"; then
    echo "known survivor $id: $(grep "^$id " "$known" | cut -d' ' -f2-)"
    known_survived=$((known_survived + 1))
  else
    survived=$((survived + 1))
  fi
done < <(grep -E '^(SURVIVED|TIMEOUT)' "$BUILD/results.txt")
unbuilt=$(grep -cE '^(NOBUILD|GONE)' "$BUILD/results.txt")
echo "mutants: $killed killed, $survived survived, $known_survived known survivors, $unbuilt not built or gone"
[ "$survived" -eq 0 ] && [ "$killed" -gt 0 ]
