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
gatesyn ref --top "$top" --ignore-assertions -o "$name/ref.v" --findings "$name/ref.findings" \
  "${reference_files[@]}" > "$name/ref.log" 2>&1 || { tail -5 "$name/ref.log"; exit 5; }
gatesyn ref --top "$top" --ignore-assertions -o "$name/own.v" --findings "$name/own.findings" \
  "${candidate_files[@]}" > "$name/own.log" 2>&1 || { tail -5 "$name/own.log"; exit 5; }
gatesyn --top "$top" "${libs[@]}" --same-polarity --threads 1 -o "$name/net.v" \
  "${candidate_files[@]}" > "$name/synth.log" 2>&1 || { tail -5 "$name/synth.log"; exit 5; }

# a module without a clock is compared as logic alone
sequential=""
if grep -qE '^\s*input\s+clk;' "$name/ref.v"; then
  sequential="mode: reset
reset: {rst_n: 0}
reset_cycles: 1
clock: ['clk']"
fi

# The netlist is proved against the candidate's own reference too, since the synthesis self-check
# of a large module may only simulate part of the logic.
check() {
  local golden=$1 job=$2
  cat > "$name/$job.yaml" <<JOB
input_paths:
  - ['$name/$golden.v', '$name/$golden.v.boxes']
  - ['$name/net.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_items#, }]
$sequential
golden_x: free
coarse_cells: true
budget_wall_s: ${EQUIV_WALL:-600}
report_json: '$name/$job.json'
log_file: '$name/$job.log'
JOB
  eqcheck --config "$name/$job.yaml" > "$name/$job.out" 2>&1
  local status=$?
  echo "$job: $(grep -m 1 'Verdict:' "$name/$job.log" | sed 's/.*Verdict: //')"
  return $status
}

check own original || exit $?
check ref mutant
