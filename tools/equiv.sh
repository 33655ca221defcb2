#!/usr/bin/env bash
# Proves a netlist equal to the RTL: gatesyn writes the reference, eqcheck runs the job.
# usage: tools/equiv.sh WORK_DIR NETLIST STAGES_DIR FILE_LIST TOP_FILE [NAME=VALUE ..]
set -euo pipefail

work=$1
netlist=$2
stages=$3
file_list=$4
top_file=$5
shift 5
top=${SYNTH_TOP:-thb_syn_top}
lib_dir=${PLATFORM_DIR:-$FLOW_HOME/platforms/asap7}/lib/NLDM

libs=()
for name in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/asap7sc7p5t_$name")
done
for size in 32x46 64x64 128x64; do
  libs+=("$lib_dir/fakeregfile_$size.lib")
done

parameters=()
for parameter in "$@"; do
  parameters+=(-G "$parameter")
done

# eqcheck refuses inputs in its own folder and paths through links
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
sources=$(grep -v -E '^\s*(#|//|$)' "$file_list")

gatesyn ref --top $top "${parameters[@]}" $(printf -- '--lib %s ' "${libs[@]}") \
  --findings "$work/in/ref.findings" -o "$work/in/ref.v" $sources "$top_file" > "$work/ref.log" 2>&1 \
  || { tail -20 "$work/ref.log"; exit 1; }
cp "$netlist" "$work/in/netlist.v"
cp -r "$stages" "$work/in/stages"

# An x that the RTL leaves (a read past the end of an array, say) may be any value in the netlist.
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case) ' "$work/in/ref.findings"; then
  golden_x=dont_care
  echo "the reference has x values, so golden_x is dont_care:"
  grep -E '^(x|undriven|full_case|parallel_case) ' "$work/in/ref.findings" | sed 's/^/  /'
fi

lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/netlist.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: ${EQUIV_BUDGET_S:-3600}
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

cd "$work"
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
tail -5 run.log
echo "equivalence exit status $status"
exit $status
