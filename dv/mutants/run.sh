#!/usr/bin/env bash
# usage: SIM=... SEED_OPT=... TOP_OPT=... FAIL_PATTERN=... EQUIV=... BUILD=dir JOBS=n run.sh TABLE
set -u
table=$1
here=dv/mutants
# the lists of a table share its name's prefix (lane_table.tsv has lane_equivalent.txt and so on)
lists=$(basename "$table" .tsv)
lists=${lists%table}
root=$(pwd)
started=$(date +%s)
mkdir -p "$BUILD"
BUILD=$(cd "$BUILD" && pwd)
rm -rf "$BUILD/proofs"

fail() {
  echo "FAIL $*"
  exit 1
}

for tool in python3 timeout xargs ${SIM%% *}; do
  command -v "$tool" > /dev/null || fail "missing tool: $tool"
done
[ -n "${EQUIV:-}" ] || fail "no equivalence checker given (EQUIV)"

# a copy of the RTL with the row applied, or a verdict when the row cannot be applied
mutate() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 work=$6
  rm -rf "$work"
  mkdir -p "$work"
  cp -r "$root/rtl" "$root/dv" "$work/"
  local at status
  at=$(python3 "$root/$here/apply.py" "$work/$file" "$line" "$old" "$new")
  status=$?
  case $status in
    0) [ "$at" = "$line" ] || echo "note $id: applied at line $at of $file, drawn at $line" >&2 ;;
    3) echo "GONE $id $file:$line" ;;
    4) echo "AMBIGUOUS $id $file:$line" ;;
    *) echo "NOBUILD $id $file:$line apply failed" ;;
  esac
  return $status
}

simulate() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local work=$BUILD/$id
  mutate "$id" "$file" "$line" "$old" "$new" "$work" || return

  local name=${test%% *} seed=${test#* } files top
  case $name in
    unit_*)
      files=dv/unit/${name#unit_}/files.f
      top=$(sed -n 's/^\/\/ top: *//p' "$work/$files" | head -n 1)
      ;;
    lane_*)
      files=dv/lane/files.f
      top=$(sed -n 's/^\/\/ top: *//p' "$work/$files" | head -n 1)
      ;;
    *)
      files=dv/tb.f
      top=tb
      ;;
  esac
  (cd "$work" && timeout 900 $SIM -f "$files" $TOP_OPT "$top" $SEED_OPT "$seed" "+TEST=$name" > run.log 2>&1)
  local status=$?
  if [ $status -eq 124 ]; then
    echo "TIMEOUT $id $file:$line $name"
  elif [ $status -ne 0 ] && grep -qE "$FAIL_PATTERN" "$work/run.log"; then
    echo "KILLED $id $file:$line $name"
  elif [ $status -eq 0 ] && grep -q "TEST PASSED" "$work/run.log"; then
    echo "SURVIVED $id $file:$line $name"
  else
    echo "NOBUILD $id $file:$line $name"
  fi
  rm -rf "$work/rtl" "$work/dv"
}

# the mutated module against the original one, from a reset
prove() {
  local id=$1 file=$2 line=$3 old=$4 new=$5
  local work=$BUILD/$id.proof
  mutate "$id" "$file" "$line" "$old" "$new" "$work" || return
  local list=rtl/thb.f
  case $file in rtl/thb_lane_*) list=rtl/thb_lane.f ;; esac
  grep -vE '^\s*$|/models/' "$root/$list" | sed "s|^|$work/|" > "$work/mutant.f"
  grep -vE '^\s*$|/models/' "$root/$list" | sed "s|^|$root/|" > "$work/original.f"
  local verdict status
  verdict=$(timeout 900 $EQUIV "$BUILD/proofs" "$id" "$(basename "$file" .sv)" "$work/mutant.f" "$work/original.f")
  status=$?
  if [ $status -eq 0 ]; then
    echo "PROVED $id $file:$line"
  else
    echo "UNPROVED $id $file:$line status $status: $verdict"
  fi
}

job() {
  local kind=$1
  shift
  case $kind in
    simulate) simulate "$@" ;;
    prove) prove "$@" ;;
  esac
}
export -f mutate simulate prove job
export root here lists BUILD SIM SEED_OPT TOP_OPT FAIL_PATTERN EQUIV

rows() {
  grep -vE '^\s*(#|$)' "$1" | awk '{ print $1 }'
}

# every listed id must be a row of the table
rows "$table" | sort > "$BUILD/ids.txt"
for list in equivalent waived survivors; do
  list=$lists$list
  [ -f "$here/$list.txt" ] || continue
  for id in $(rows "$here/$list.txt"); do
    grep -qx "$id" "$BUILD/ids.txt" || fail "$here/$list.txt names $id, which is not a row of the table"
  done
  awk 'NF < 2 && !/^#/ && NF { exit 1 }' "$here/$list.txt" || fail "$here/$list.txt has a line without a reason"
done
if [ -f "$here/${lists}waived.txt" ] && [ "$(rows "$here/${lists}waived.txt" | wc -l)" -gt 2 ]; then
  fail "more than two rows waived"
fi

# simulations and proofs in one pool
grep -vE '^\s*(#|$)' "$table" | while IFS=$'\t' read -r id file line kind old new test; do
  printf '%s\0' simulate "$id" "$file" "$line" "$old" "$new" "$test"
  if [ -f "$here/${lists}equivalent.txt" ] && grep -q "^$id " "$here/${lists}equivalent.txt"; then
    printf '%s\0' prove "$id" "$file" "$line" "$old" "$new" "-"
  fi
done | xargs -0 -n 7 -P "$JOBS" bash -c 'job "$@"' _ > "$BUILD/results.txt" 2> "$BUILD/notes.txt"

sort -k2 "$BUILD/results.txt"
cat "$BUILD/notes.txt"

verdict_of() {
  awk -v id="$1" -v kind="$2" '$2 == id && $1 ~ kind { print $1 }' "$BUILD/results.txt"
}

bad=0
killed=0
proved=0
waived=0
known=0
for id in $(cat "$BUILD/ids.txt"); do
  sim=$(verdict_of "$id" '^(KILLED|SURVIVED|TIMEOUT|NOBUILD|GONE|AMBIGUOUS)$' | head -n 1)
  proof=$(verdict_of "$id" '^(PROVED|UNPROVED)$' | head -n 1)
  listed_equivalent=$([ -f "$here/${lists}equivalent.txt" ] && grep -q "^$id " "$here/${lists}equivalent.txt" && echo 1)
  case $sim in
    KILLED)
      killed=$((killed + 1))
      [ -z "$listed_equivalent" ] || { echo "FAIL $id is listed as equivalent but a test kills it"; bad=1; }
      ;;
    SURVIVED | TIMEOUT)
      if [ "$proof" = PROVED ]; then
        proved=$((proved + 1))
      elif [ -f "$here/${lists}waived.txt" ] && grep -q "^$id " "$here/${lists}waived.txt"; then
        echo "waived $id: $(grep "^$id " "$here/${lists}waived.txt" | cut -d' ' -f2-)"
        waived=$((waived + 1))
      elif [ -f "$here/${lists}survivors.txt" ] && grep -q "^$id " "$here/${lists}survivors.txt"; then
        echo "known survivor $id: $(grep "^$id " "$here/${lists}survivors.txt" | cut -d' ' -f2-)"
        known=$((known + 1))
      else
        echo "FAIL $id survives"
        bad=1
      fi
      ;;
    GONE | AMBIGUOUS | NOBUILD)
      echo "FAIL $id cannot be applied or built ($sim); such a row is taken out of the table"
      bad=1
      ;;
    *)
      echo "FAIL $id has no result"
      bad=1
      ;;
  esac
  if [ -n "$listed_equivalent" ] && [ "$proof" != PROVED ]; then
    echo "FAIL $id is listed as equivalent and its proof did not pass"
    bad=1
  fi
done

total=$(wc -l < "$BUILD/ids.txt")
echo "mutants: $total rows, $killed killed, $proved proved equivalent, $waived waived, $known known survivors" \
  "in $(($(date +%s) - started)) s with $JOBS jobs"
[ "$bad" -eq 0 ] && [ "$killed" -gt 0 ]
