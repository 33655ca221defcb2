#!/usr/bin/env bash
# usage: dv/coverage/run.sh [OUT]   (OUT defaults to build/coverage, JOBS defaults to nproc)
# BUILD_LIST and TEST_LIST name other lists of builds and runs than those of dv/coverage.
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
out=${1:-build/coverage}
jobs=${JOBS:-$(nproc)}
target=90
here=dv/coverage
known=dv/known_issues.txt
build_list=${BUILD_LIST:-$here/builds.txt}
test_list=${TEST_LIST:-$here/tests.txt}
started=$(date +%s)

# to stderr, so that a failure inside a redirected block is still seen
fail() {
  echo "FAIL $*" >&2
  exit 1
}

for tool in verilator verilator_coverage timeout xargs awk; do
  command -v "$tool" > /dev/null || fail "missing tool: $tool"
done
# older releases refuse some of the SVA in the RTL
version=$(verilator --version | awk '{ print $2 }')
awk -v have="$version" 'BEGIN { exit !(have + 0 >= 5.052) }' || fail "verilator $version found, 5.052 or later needed"

rm -rf "$out"
mkdir -p "$out/runs" || exit 1
out=$(cd "$out" && pwd)

# exclusions, applied when the builds are made
{
  echo '`verilator_config'
  while read -r file range anchor reason; do
    case $file in '' | '#'*) continue ;; esac
    [ -n "$reason" ] || fail "exclusion without a reason: $file $range"
    if [ "$range" = all ]; then
      echo "coverage_off -file \"$file\""
      continue
    fi
    [ -f "$file" ] || fail "exclusion of a missing file: $file"
    sed -n "${range%-*}p" "$file" | grep -qF -- "$anchor" || fail "stale exclusion: $file $range $anchor"
    echo "coverage_off -file \"$file\" -lines $range"
  done < "$here/exclusions.txt"
} > "$out/exclusions.vlt" || exit 1

# builds
build() {
  local name=$1 bench=$2
  shift 2
  local files top
  case $bench in
    tb) files=dv/tb.f ;;
    *) files=dv/unit/$bench/files.f ;;
  esac
  top=$(sed -n 's/^\/\/ top: *//p' "$files" | head -n 1)
  mkdir -p "$out/$name"

  # Warnings are left to the lint target. Only the per-cycle code is optimized, which keeps most of
  # the run time gain at about half the build time. The design's per-cycle function is split at
  # 2,000 statements, because the C++ compile time of one function grows faster than its size, and
  # that function alone took most of the build.
  if verilator --binary --timing --assert --coverage-line --coverage-user -Wno-fatal -j "$build_jobs" \
    --output-split-cfuncs 2000 "$out/exclusions.vlt" -f "$files" --top-module "${top:-tb}" "$@" \
    -Mdir "$out/$name/obj" -o sim \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" > "$out/$name/build.log" 2>&1 &&
    [ -x "$out/$name/obj/sim" ]; then
    echo "built $name"
  else
    echo "FAIL build $name, see $out/$name/build.log"
  fi
}

run() {
  local name=$1 test=$2 seed=$3
  local tag=$name.$test.$seed
  timeout 1800 "$out/$name/obj/sim" "+TEST=$test" "+verilator+seed+$seed" "+SEED=$seed" \
    "+verilator+coverage+file+$out/runs/$tag.dat" > "$out/runs/$tag.log" 2>&1
  local status=$?
  if [ $status -eq 0 ] && grep -q "TEST PASSED" "$out/runs/$tag.log" && [ -s "$out/runs/$tag.dat" ]; then
    echo "PASS $tag"
  else
    echo "FAIL $tag status $status"
  fi
}

export -f build run
export out

grep -vE '^\s*(#|$)' "$build_list" > "$out/builds.txt"
count=$(wc -l < "$out/builds.txt")
[ "$count" -gt 0 ] || fail "no builds listed"
# The builds run one after another with JOBS compile jobs each, to keep within JOBS. Verilator groups
# its C++ into one file per compile job, and one group of the whole testbench compiles several times slower.
export build_jobs=$jobs
xargs -P 1 -L 1 bash -c 'build "$@"' _ < "$out/builds.txt" | tee "$out/built.txt"
grep -q '^FAIL' "$out/built.txt" && fail "a coverage build failed"
[ "$(grep -c '^built ' "$out/built.txt")" -eq "$count" ] || fail "$count builds listed, $(grep -c '^built ' "$out/built.txt") built"
built=$(date +%s)

# runs, the unit benches and the long tests first
grep -vE '^\s*(#|$)' "$test_list" > "$out/tests.txt"
[ -s "$out/tests.txt" ] || fail "no tests listed"
awk '{ print $1 }' "$out/tests.txt" | sort -u | while read -r name; do
  grep -q "^$name " "$out/builds.txt" || fail "test of an unknown build: $name"
done || exit 1
xargs -P "$jobs" -L 1 bash -c 'run "$@"' _ < "$out/tests.txt" | sort > "$out/results.txt"
cat "$out/results.txt"
awk '{ print $1 "." $2 "." $3 }' "$out/tests.txt" | sort > "$out/listed.txt"
awk '$1 == "PASS" || $1 == "FAIL" { print $2 }' "$out/results.txt" | sort > "$out/answered.txt"
cmp -s "$out/listed.txt" "$out/answered.txt" || {
  diff "$out/listed.txt" "$out/answered.txt"
  fail "the coverage runs do not give one result each"
}
failed=0
while read -r verdict tag _; do
  [ "$verdict" = FAIL ] || continue
  test=$(echo "$tag" | cut -d. -f2)
  if [ -f "$known" ] && grep -q "^$test " "$known"; then
    echo "known issue: $tag, its coverage is missing"
  else
    failed=$((failed + 1))
  fi
done < "$out/results.txt"
[ "$failed" -eq 0 ] || fail "$failed coverage runs failed"
shopt -s nullglob
data=("$out"/runs/*.dat)
[ ${#data[@]} -gt 0 ] || fail "no coverage data written"

# merge and figures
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
    fail "no $kind figure in the coverage summary"
  fi
  if [ $((hit * 100)) -ge $((total * target)) ]; then
    echo "coverage $kind $percent% ($hit of $total), target $target%: met"
  else
    echo "coverage $kind $percent% ($hit of $total), target $target%: MISSED"
    verdict=1
  fi
  unset percent hit total
done

# cover points
verilator_coverage --filter-type covergroup --write "$out/cover.dat" "$out/merged.dat" > "$out/cover.log" 2>&1 ||
  fail "the cover points cannot be read, see $out/cover.log"
awk '
  /^C \047/ {
    at = match($0, /\047 [0-9]+$/)
    key = substr($0, 4, at - 4)
    name = key
    sub(/.*\001h\002/, "", name)
    sub(/\001.*/, "", name)
    if (name == key) exit 1
    print name, substr($0, at + 2) + 0
  }
' "$out/cover.dat" | sort > "$out/cover_points.txt" || fail "a cover point without a name in $out/cover.dat"
[ -s "$out/cover_points.txt" ] || fail "no cover points in the coverage data"
awk -v waivers="$here/cover_waivers.txt" '
  BEGIN {
    while ((getline line < waivers) > 0) {
      if (line ~ /^[ \t]*(#|$)/) continue
      split(line, field, " ")
      if (split(line, word, " ") < 2) { print "FAIL cover waiver without a reason: " line; bad = 1; continue }
      waived[field[1]] = 1
    }
  }
  {
    seen[$1] = 1
    total++
    if ($2 > 0) { hit++; status = ($1 in waived) ? "hit, waiver no longer needed" : "hit" }
    else if ($1 in waived) status = "waived"
    else { status = "MISSED"; missed++ }
    printf "  %-70s %10d  %s\n", $1, $2, status
  }
  END {
    for (name in waived) if (!(name in seen)) { print "FAIL cover waiver of an unknown point: " name; bad = 1 }
    printf "cover points %d of %d hit, %d missed without a waiver\n", hit, total, missed
    exit (bad || missed) ? 1 : 0
  }
' "$out/cover_points.txt" || verdict=1

finished=$(date +%s)
echo "builds $((built - started)) s, runs $((finished - built)) s, in all $((finished - started)) s with $jobs jobs"
[ "$verdict" -eq 0 ] || fail "coverage"
echo "coverage: PASS"
