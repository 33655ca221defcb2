#!/usr/bin/env bash
# usage: tools/equiv_rtl.sh WORK NAME TOP REFERENCE_LIST CANDIDATE_LIST
# Proves that the candidate sources, synthesized, behave as the reference sources from a reset.
# An x of the reference may hold any value, so the proof holds for every value of an out-of-range read.
set -u
work=$1
name=$2
top=$3
reference=$(cd "$(dirname "$4")" && pwd)/$(basename "$4")
candidate=$(cd "$(dirname "$5")" && pwd)/$(basename "$5")
platform_dir=${PLATFORM_DIR:-$FLOW_HOME/platforms/asap7}
cells="AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123 SIMPLE_RVT_SS_nldm_211120"

mkdir -p "$work"
cd "$(realpath "$work")" || exit 5
mkdir -p "$name"
rm -f "$name"/*

# eqcheck reads plain Liberty from a folder below its own, and refuses links
if [ ! -d lib ]; then
  staging=$(mktemp -d lib.XXXXXX)
  for cell in $cells; do
    source_lib=$platform_dir/lib/NLDM/asap7sc7p5t_$cell.lib
    if [ -f "$source_lib.gz" ]; then
      gzip -dc "$source_lib.gz" > "$staging/$cell.lib" || exit 5
    else
      cp "$source_lib" "$staging/$cell.lib" || exit 5
    fi
  done
  mv -T "$staging" lib 2> /dev/null || rm -rf "$staging"
fi
libs=()
lib_items=""
for cell in $cells; do
  libs+=(--lib "lib/$cell.lib")
  lib_items="$lib_items, 'lib/$cell.lib'"
done

mapfile -t reference_files < <(grep -vE '^\s*(#|//|$)' "$reference")
mapfile -t candidate_files < <(grep -vE '^\s*(#|//|$)' "$candidate")

# a module without a clock is compared as logic alone
sequential() {
  grep -qE '^\s*input\s+clk;' "$1" || return 0
  echo "mode: reset
reset: {rst_n: 0}
reset_cycles: 1
clock: ['clk']"
}

# The netlist is proved against the candidate's own reference too, since the synthesis self-check
# of a large module may only simulate part of the logic.
check() {
  local golden=$1 netlist=$2 job=$3
  cat > "$job.yaml" <<JOB
input_paths:
  - ['$golden', '$golden.boxes']
  - ['$netlist']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_items#, }]
$(sequential "$golden")
golden_x: free
coarse_cells: true
budget_wall_s: ${EQUIV_WALL:-600}
report_json: '$job.json'
log_file: '$job.log'
JOB
  eqcheck --config "$job.yaml" > "$job.out" 2>&1
  local status=$?
  echo "$(basename "$job"): $(grep -m 1 'Verdict:' "$job.log" | sed 's/.*Verdict: //')"
  return $status
}

# The candidate's reference, netlist and own proof are made once per module and source text, and
# every row of that module reuses them. The lock keeps rows that run at once from making them twice.
key=$(cat "${candidate_files[@]}" | sha1sum | cut -c 1-16)
shared=$top.$key
exec 8> "$shared.lock"
flock 8
if [ ! -f "$shared/status" ]; then
  rm -rf "$shared"
  mkdir -p "$shared"
  status=5
  if gatesyn ref --top "$top" --ignore-assertions -o "$shared/own.v" --findings "$shared/own.findings" \
    "${candidate_files[@]}" > "$shared/own.log" 2>&1 &&
    gatesyn --top "$top" "${libs[@]}" --same-polarity --threads 1 -o "$shared/net.v" \
      "${candidate_files[@]}" > "$shared/synth.log" 2>&1; then
    check "$shared/own.v" "$shared/net.v" "$shared/original" > "$shared/verdict"
    status=$?
  else
    tail -5 "$shared/own.log" "$shared/synth.log" > "$shared/verdict"
  fi
  echo "$status" > "$shared/status"
fi
flock -u 8
cat "$shared/verdict"
status=$(cat "$shared/status")
[ "$status" -eq 0 ] || exit "$status"

gatesyn ref --top "$top" --ignore-assertions -o "$name/ref.v" --findings "$name/ref.findings" \
  "${reference_files[@]}" > "$name/ref.log" 2>&1 || { tail -5 "$name/ref.log"; exit 5; }
check "$name/ref.v" "$shared/net.v" "$name/mutant"
