#!/usr/bin/env bash
# usage: SIM=... SEED_OPT=... TOP_OPT=... RANDOM_STATE_OPT=... BUILD=dir JOBS=n run_tests.sh LIST
# RANDOM_STATE_OPT is the simulator's option text for a random register start, with {seed} in
# place of the seed.
set -u
list=$1
known=dv/known_issues.txt
case ${RANDOM_STATE_OPT:-} in
  *{seed}*) export RANDOM_STATE_OPT ;;
  *) echo "FAIL RANDOM_STATE_OPT must hold the random-state option with {seed}"; exit 1 ;;
esac
mkdir -p "$BUILD"

# These top-level runs start from unknown register values, so that the bench's check for
# unknown outputs after reset has something to find. Every other top-level run starts from a
# random state drawn from its seed.
export FOUR_STATE_RUNS="test_smoke_rw.1 test_regs_reset.1"

# name of a run: test, seed and the build parameters
run_tag() {
  local tag="$1.$2" param
  shift 2
  for param in "$@"; do tag="$tag.${param#-G}"; done
  echo "$tag"
}
export -f run_tag

run_one() {
  local name=$1 seed=$2
  shift 2
  local tag files top state=""
  tag=$(run_tag "$name" "$seed" "$@")
  case $name in
    unit_*)
      files=dv/unit/${name#unit_}/files.f
      top=$(sed -n 's/^\/\/ top: *//p' "$files" | head -n 1)
      ;;
    lane_*)
      files=dv/lane/files.f
      top=$(sed -n 's/^\/\/ top: *//p' "$files" | head -n 1)
      # this lane test starts the sequencer from a random register state
      if [ "$name" = lane_random_state ]; then
        state=${RANDOM_STATE_OPT//\{seed\}/$seed}
        state=${state//thb_top/${LANE_STATE_MODULE:-thb_lane_top}}
      fi
      ;;
    *)
      files=dv/tb.f
      top=tb
      case " $FOUR_STATE_RUNS " in
        *" $tag "*) ;;
        *) state=${RANDOM_STATE_OPT//\{seed\}/$seed} ;;
      esac
      ;;
  esac
  local log=$BUILD/$tag.log start=$SECONDS
  # shellcheck disable=SC2086
  timeout 900 $SIM -f "$files" $TOP_OPT "$top" $SEED_OPT "$seed" $state "$@" "+TEST=$name" >"$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log"; then
    echo "PASS $tag $((SECONDS - start)) s"
  else
    echo "FAIL $tag rc=$rc log=$log"
  fi
  grep -h "^TARGET" "$log" | sed "s/^/  /"
}
export -f run_one

started=$SECONDS
grep -vE '^\s*(#|$)' "$list" >"$BUILD/list.txt"
xargs -P "$JOBS" -I{} bash -c 'run_one {}' <"$BUILD/list.txt" >"$BUILD/results.txt"

sort "$BUILD/results.txt"

# every listed run must give exactly one verdict
while read -r name seed params; do
  # shellcheck disable=SC2086
  run_tag "$name" "$seed" $params
done <"$BUILD/list.txt" | sort >"$BUILD/listed.txt"
awk '$1 == "PASS" || $1 == "FAIL" { print $2 }' "$BUILD/results.txt" | sort >"$BUILD/answered.txt"
missing=$(diff "$BUILD/listed.txt" "$BUILD/answered.txt" | grep -c '^[<>]')
diff "$BUILD/listed.txt" "$BUILD/answered.txt" | sed -n 's/^< /FAIL no result: /p; s/^> /FAIL extra result: /p'

passed=0
failed=0
known_failed=0
while read -r verdict tag rest; do
  name=${tag%%.*}
  case $verdict in
    PASS) passed=$((passed + 1)) ;;
    FAIL)
      # a known issue names a whole test or one run by its tag
      reason=""
      [ -f "$known" ] && reason=$(awk -v name="$name" -v tag="$tag" \
        '$1 == name || $1 == tag { $1 = ""; print substr($0, 2); exit }' "$known")
      if [ -n "$reason" ]; then
        known_failed=$((known_failed + 1))
        echo "known issue: $tag: $reason"
      else
        failed=$((failed + 1))
      fi
      ;;
  esac
done < <(grep -E '^(PASS|FAIL) ' "$BUILD/results.txt")

echo "known failing tests: $known_failed"
echo "$(wc -l <"$BUILD/list.txt") runs listed, $passed passed, $failed failed, $missing without one result" \
  "in $((SECONDS - started)) s with $JOBS jobs"
[ "$failed" -eq 0 ] && [ "$missing" -eq 0 ] && [ $((passed + known_failed)) -gt 0 ]
