#!/usr/bin/env bash
# usage: dv/coverage/run.sh [OUT]   (OUT defaults to build/coverage, JOBS defaults to nproc)
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
out=${1:-build/coverage}
jobs=${JOBS:-$(nproc)}
target=90
exclusions=dv/coverage/exclusions.txt
known=dv/known_issues.txt

for tool in verilator verilator_coverage timeout xargs; do
  command -v "$tool" > /dev/null || { echo "FAIL missing tool: $tool"; exit 1; }
done
# older releases refuse some of the SVA in the RTL
version=$(verilator --version | awk '{ print $2 }')
if ! awk -v have="$version" 'BEGIN { exit !(have + 0 >= 5.052) }'; then
  echo "FAIL verilator $version found, 5.052 or later needed"
  exit 1
fi
mkdir -p "$out" || exit 1
rm -rf "$out/runs" "$out/annotate"
mkdir -p "$out/runs" || exit 1
out=$(cd "$out" && pwd)

# test selection
# Lines that move a single parameter are left out to save builds. The corner lines set every
# parameter of their bench to one end together, so each end is still built.
grep -vE '^\s*(#|$)' dv/tests.txt | awk 'NF == 2 || NF > 3 { $1 = $1; print }' > "$out/tests.txt"
if [ ! -s "$out/tests.txt" ]; then
  echo "FAIL no tests selected from dv/tests.txt"
  exit 1
fi

bench_of() {
  case $1 in
    unit_*) echo "$1" ;;
    *) echo tb ;;
  esac
}

config_tag() {
  local tag=$1 param
  shift
  for param in "$@"; do tag="$tag.${param#-G}"; done
  echo "$tag"
}

# one build per bench and parameter set
build_config() {
  local bench=$1 files top
  shift
  local tag
  tag=$(config_tag "$bench" "$@")
  case $bench in
    unit_*) files=dv/unit/${bench#unit_}/files.f ;;
    *) files=dv/tb.f ;;
  esac
  top=$(sed -n 's/^\/\/ top: *//p' "$files" | head -n 1)
  top=${top:-tb}
  mkdir -p "$out/$tag"

  # Warnings are not fatal here because the lint target owns them. Only the per-cycle code is
  # optimized, which keeps most of the run time gain at about half the build time.
  if verilator --binary --timing --assert --coverage-line --coverage-user -Wno-fatal \
    -j "$BUILD_JOBS" -f "$files" --top-module "$top" "$@" \
    -Mdir "$out/$tag/obj" -o sim \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
    > "$out/$tag/build.log" 2>&1 && [ -x "$out/$tag/obj/sim" ]; then
    echo "built $tag"
  else
    echo "FAIL build $tag, see $out/$tag/build.log"
    grep -m 5 '%Error' "$out/$tag/build.log" | sed 's/^/  /'
  fi
}

run_test() {
  local name=$1 seed=$2
  shift 2
  local bench config tag
  bench=$(bench_of "$name")
  config=$(config_tag "$bench" "$@")
  tag=$(config_tag "$name.$seed" "$@")
  timeout 900 "$out/$config/obj/sim" "+TEST=$name" "+verilator+seed+$seed" "+SEED=$seed" \
    "+verilator+coverage+file+$out/runs/$tag.dat" > "$out/runs/$tag.log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$out/runs/$tag.log" && [ -s "$out/runs/$tag.dat" ]; then
    echo "PASS $tag"
  else
    echo "FAIL $tag rc=$rc log=$out/runs/$tag.log"
  fi
}

export -f bench_of config_tag build_config run_test
export out

# builds
# Each build gets two compile jobs. Its C++ is too unbalanced to use more, so the builds run side by side.
export BUILD_JOBS=2
awk '{
  config = ($1 ~ /^unit_/) ? $1 : "tb"
  for (i = 3; i <= NF; i++) config = config " " $i
  print config
}' "$out/tests.txt" | sort -u > "$out/configs.txt"
xargs -P $(((jobs + 1) / 2)) -L 1 bash -c 'build_config "$@"' _ < "$out/configs.txt" |
  tee "$out/builds.txt"
if grep -q '^FAIL' "$out/builds.txt"; then
  echo "FAIL a coverage build failed"
  exit 1
fi

# runs, the unit benches first because they run longest
{
  grep '^unit_' "$out/tests.txt"
  grep -v '^unit_' "$out/tests.txt"
} | xargs -P "$jobs" -L 1 bash -c 'run_test "$@"' _ | sort > "$out/results.txt"
cat "$out/results.txt"
failed=0
while read -r verdict tag _; do
  [ "$verdict" = FAIL ] || continue
  name=${tag%%.*}
  if [ -f "$known" ] && grep -q "^$name " "$known"; then
    echo "known issue: $tag, its coverage is missing"
  else
    failed=$((failed + 1))
  fi
done < "$out/results.txt"
if [ "$failed" -ne 0 ]; then
  echo "FAIL $failed coverage runs failed"
  exit 1
fi
shopt -s nullglob
dats=("$out"/runs/*.dat)
if [ ${#dats[@]} -eq 0 ]; then
  echo "FAIL no coverage data written"
  exit 1
fi

# exclusions
# A line is: file, first-last line, a word that must appear on the first line, and the reason.
touch "$out/exclusions.txt"
if [ -f "$exclusions" ]; then
  while read -r file range anchor reason; do
    case $file in '' | '#'*) continue ;; esac
    first=${range%-*}
    if [ -z "$reason" ] || [ ! -f "$file" ] || ! sed -n "${first}p" "$file" | grep -qF -- "$anchor"; then
      echo "FAIL stale or unexplained exclusion: $file $range $anchor"
      exit 1
    fi
    echo "$file ${range%-*} ${range#*-}" >> "$out/exclusions.txt"
  done < "$exclusions"
fi

# merge
verilator_coverage --write "$out/merged.dat" "${dats[@]}" > "$out/merge.log" 2>&1 || {
  cat "$out/merge.log"
  echo "FAIL the coverage data cannot be merged"
  exit 1
}

# Keep the shipped RTL only, fold module variants and instances into their source lines,
# and drop the excluded lines. A source line then counts as covered when any build reaches it.
awk -v exclusions="$out/exclusions.txt" '
  BEGIN {
    sep = "\001"
    kv = "\002"
    while ((getline entry < exclusions) > 0) {
      split(entry, part, " ")
      ranges[part[1]]++
      low[part[1], ranges[part[1]]] = part[2]
      high[part[1], ranges[part[1]]] = part[3]
    }
  }
  /^C \047/ {
    at = match($0, /\047 [0-9]+$/)
    key = substr($0, 4, at - 4)
    count = substr($0, at + 2) + 0
    n = split(key, field, sep)
    delete point
    for (i = 2; i <= n; i++) {
      split(field[i], pair, kv)
      point[pair[1]] = pair[2]
    }
    file = point["f"]
    line = point["l"] + 0
    if (file !~ /^rtl\/thb_[a-z0-9_]+\.sv$/ || file == "rtl/thb_timing_ref.sv") next
    for (r = 1; r <= ranges[file]; r++) {
      if (line >= low[file, r] && line <= high[file, r]) {
        excluded[file, line, point["n"], point["t"], point["o"]] = 1
        next
      }
    }
    folded = ""
    module = ""
    for (i = 2; i <= n; i++) {
      split(field[i], pair, kv)
      if (pair[1] == "page") {
        sub(/__.*/, "", pair[2])
        module = pair[2]
        sub(/.*\//, "", module)
      }
      if (pair[1] == "h") pair[2] = module
      folded = folded sep pair[1] kv pair[2]
    }
    total[folded] += count
  }
  END {
    print "# SystemC::Coverage-3"
    for (k in total) printf "C \047%s\047 %d\n", k, total[k]
    for (k in excluded) dropped++
    printf "%d points excluded\n", dropped > "/dev/stderr"
  }
' "$out/merged.dat" > "$out/rtl.dat" 2> "$out/excluded.txt"

# summaries
verilator_coverage --report summary "$out/rtl.dat" > "$out/summary.txt" 2>&1
figures() {
  sed -nE "s/^\s*$1\s*:\s*([0-9.]+%)\s*\(\s*([0-9]+)\/\s*([0-9]+)\).*/\1 \2 \3/p" "$out/summary.txt"
}
read -r line_pct line_hit line_all <<< "$(figures line)"
read -r branch_pct branch_hit branch_all <<< "$(figures branch)"
if [ -z "${line_all:-}" ] || [ -z "${branch_all:-}" ] || [ "$line_all" -eq 0 ]; then
  cat "$out/summary.txt"
  echo "FAIL no RTL coverage points found"
  exit 1
fi
verilator_coverage --annotate "$out/annotate" --annotate-min 1 "$out/rtl.dat" > "$out/annotate.txt" 2>&1

echo
echo "coverage of rtl/*.sv from ${#dats[@]} runs, $(cat "$out/excluded.txt")"
grep -E '^\s+(line|branch)\s' "$out/summary.txt"
grep -E 'lines with all' "$out/annotate.txt" | sed 's/^ */  annotated /'

# per unit and uncovered regions
awk '
  BEGIN { sep = "\001"; kv = "\002" }
  function unit_of(file) {
    if (file ~ /thb_(axi_fe|fe_)/) return "front end"
    if (file ~ /thb_sched/) return "scheduler"
    if (file ~ /thb_timing/) return "timing engine"
    if (file ~ /thb_refresh/) return "refresh and power"
    if (file ~ /thb_cmd_/) return "command path"
    if (file ~ /thb_ecc/) return "ECC and parity"
    if (file ~ /thb_(regs|init_seq)/) return "registers and init"
    if (file ~ /thb_ram_1r1w/) return "RAM wrapper"
    return "top level"
  }
  /^C \047/ {
    at = match($0, /\047 [0-9]+$/)
    count = substr($0, at + 2) + 0
    n = split(substr($0, 4, at - 4), field, sep)
    delete point
    for (i = 2; i <= n; i++) {
      split(field[i], pair, kv)
      point[pair[1]] = pair[2]
    }
    unit = unit_of(point["f"])
    units[unit] = 1
    all[unit, point["t"]]++
    if (count > 0) hit[unit, point["t"]]++
    lines = ("S" in point) ? point["S"] : point["l"]
    m = split(lines, span, ",")
    for (i = 1; i <= m; i++) {
      first = span[i] + 0
      last = (span[i] ~ /-/) ? substr(span[i], index(span[i], "-") + 1) + 0 : first
      for (j = first; j <= last; j++) {
        if (count > 0) covered[point["f"] " " j] = 1
        else uncovered[point["f"] " " j] = 1
      }
    }
    if (count == 0) missed[point["f"] " " point["l"]]++
  }
  function percent(unit, type) {
    return all[unit, type] ? sprintf("%5.1f%% %4d/%-4d", 100 * hit[unit, type] / all[unit, type], hit[unit, type], all[unit, type]) : "    -           "
  }
  END {
    for (unit in units) printf "%-20s %s %s\n", unit, percent(unit, "line"), percent(unit, "branch") > "/dev/stderr"
    for (k in uncovered) print k, 1, missed[k] + 0
    for (k in covered) if (!(k in uncovered)) print k, 0, 0
  }
' "$out/rtl.dat" 2> "$out/units.txt" | sort -k1,1 -k2,2n |
  awk '
    function flush() { if (start) print size, points, file, start, last }
    $3 == 0 { flush(); start = 0; next }
    $1 != file || !start { flush(); file = $1; start = $2; size = 0; points = 0 }
    { last = $2; size++; points += $4 }
    END { flush() }
  ' | sort -k1,1nr -k2,2nr | head -n 10 > "$out/regions.txt"

echo
printf "%-20s %-20s %s\n" unit line branch
sort "$out/units.txt"
echo
echo "largest uncovered regions (lines, points, place, first line):"
while read -r size points file start last; do
  text=$(sed -n "${start}p" "$file" | sed 's/^ *//' | cut -c 1-60)
  printf "  %3d %3d  %s:%d-%d  %s\n" "$size" "$points" "$file" "$start" "$last" "$text"
done < "$out/regions.txt"
echo "annotated sources: $out/annotate (uncovered lines start with %000000)"

verdict=MET
if [ $((line_hit * 100)) -lt $((line_all * target)) ] || [ $((branch_hit * 100)) -lt $((branch_all * target)) ]; then
  verdict=MISSED
fi
echo
echo "COVERAGE line ${line_pct} branch ${branch_pct}, target ${target}%: ${verdict}"
exit 0
