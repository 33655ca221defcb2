#!/usr/bin/env bash
# usage: dv/coverage/lane_run.sh [OUT]   (OUT defaults to build/coverage-lane, JOBS defaults to nproc)
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
out=${1:-build/coverage-lane}
jobs=${JOBS:-$(nproc)}
target=90
here=dv/coverage
known=dv/known_issues.txt
files=dv/lane/files.f
started=$(date +%s)

fail() {
  echo "FAIL $*" >&2
  exit 1
}

for tool in verilator verilator_coverage timeout xargs awk; do
  command -v "$tool" > /dev/null || fail "missing tool: $tool"
done

rm -rf "$out"
mkdir -p "$out/runs" || exit 1
out=$(cd "$out" && pwd)

# only the lane RTL and the wrappers it shares are measured
{
  echo '`verilator_config'
  echo 'coverage_off -file "dv/*"'
  echo 'coverage_off -file "*verilated_std.sv"'
  echo 'coverage_off -file "rtl/models/*"'
  while read -r file range anchor reason; do
    case $file in '' | '#'*) continue ;; esac
    [ -n "$reason" ] || fail "exclusion without a reason: $file $range"
    [ -f "$file" ] || fail "exclusion of a missing file: $file"
    sed -n "${range%-*}p" "$file" | grep -qF -- "$anchor" || fail "stale exclusion: $file $range $anchor"
    echo "coverage_off -file \"$file\" -lines $range"
  done < "$here/lane_exclusions.txt"
} > "$out/exclusions.vlt" || exit 1

top=$(sed -n 's/^\/\/ top: *//p' "$files" | head -n 1)
verilator --binary --timing --assert --coverage-line -Wno-fatal -j "$jobs" "$out/exclusions.vlt" \
  -f "$files" --top-module "$top" -Mdir "$out/obj" -o sim \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" > "$out/build.log" 2>&1 &&
  [ -x "$out/obj/sim" ] || fail "lane coverage build, see $out/build.log"
built=$(date +%s)

run() {
  local test=$1 seed=$2
  shift 2
  local tag=$test.$seed
  timeout 1800 "$out/obj/sim" "+TEST=$test" "+verilator+seed+$seed" "+SEED=$seed" \
    "+verilator+coverage+file+$out/runs/$tag.dat" > "$out/runs/$tag.log" 2>&1
  local status=$?
  if [ $status -eq 0 ] && grep -q "TEST PASSED" "$out/runs/$tag.log" && [ -s "$out/runs/$tag.dat" ]; then
    echo "PASS $tag"
  else
    echo "FAIL $tag status $status"
  fi
}
export -f run
export out

grep -vE '^\s*(#|$)' "$here/lane_tests.txt" > "$out/tests.txt"
[ -s "$out/tests.txt" ] || fail "no lane tests listed"
xargs -P "$jobs" -L 1 bash -c 'run "$@"' _ < "$out/tests.txt" | sort > "$out/results.txt"
cat "$out/results.txt"
[ "$(grep -cE '^(PASS|FAIL) ' "$out/results.txt")" -eq "$(wc -l < "$out/tests.txt")" ] ||
  fail "the lane coverage runs do not give one result each"
failed=0
while read -r verdict tag _; do
  [ "$verdict" = FAIL ] || continue
  if [ -f "$known" ] && grep -q "^${tag%%.*} " "$known"; then
    echo "known issue: $tag, its coverage is missing"
  else
    failed=$((failed + 1))
  fi
done < "$out/results.txt"
[ "$failed" -eq 0 ] || fail "$failed lane coverage runs failed"
shopt -s nullglob
data=("$out"/runs/*.dat)
[ ${#data[@]} -gt 0 ] || fail "no coverage data written"

verilator_coverage --write "$out/merged.dat" "${data[@]}" > "$out/merge.log" 2>&1 ||
  fail "the coverage data cannot be merged, see $out/merge.log"
verilator_coverage --report summary "$out/merged.dat" > "$out/summary.txt" 2>&1 ||
  fail "no coverage summary, see $out/summary.txt"
verilator_coverage --annotate "$out/annotate" --annotate-min 1 "$out/merged.dat" > "$out/annotate.log" 2>&1 ||
  fail "no annotated sources, see $out/annotate.log"

verdict=0
for kind in line branch; do
  figure=$(sed -nE "s/^ *$kind *: *([0-9.]+)% *\( *([0-9]+) *\/ *([0-9]+) *\)$/\1 \2 \3/p" "$out/summary.txt")
  read -r percent hit total <<< "$figure"
  if [ -z "${total:-}" ] || [ "$total" -eq 0 ]; then
    cat "$out/summary.txt"
    fail "no $kind figure in the lane coverage summary"
  fi
  if [ $((hit * 100)) -ge $((total * target)) ]; then
    echo "lane coverage $kind $percent% ($hit of $total), target $target%: met"
  else
    echo "lane coverage $kind $percent% ($hit of $total), target $target%: MISSED"
    verdict=1
  fi
  unset percent hit total
done

echo "build $((built - started)) s, runs $(($(date +%s) - built)) s with $jobs jobs"
[ "$verdict" -eq 0 ] || fail "lane coverage"
echo "lane coverage: PASS"
