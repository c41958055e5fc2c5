#!/bin/sh
# tools/equiv.sh TOP WORK_DIR NETLIST STAGES_DIR SOURCES..
# SYN_LIBS lists the Liberty files, macros included. Exits as eqcheck does.
set -e

top=$1
work=$(realpath -m "$2")
netlist=$3
stages=$4
shift 4

mkdir -p "$work/in"
rm -rf "$work/in/stages"
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

# reference
gatesyn ref --top "$top" $(printf -- '--lib %s ' $SYN_LIBS) \
  -o "$work/in/ref.v" --findings "$work/in/ref.findings" "$@"

# An x that the reference holds (a read past an array, an explicit x) lets any
# value of the netlist pass there, and nowhere else.
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case)\b' "$work/in/ref.findings"; then
  golden_x=dont_care
fi

# job
libs=$(printf "'%s', " $SYN_LIBS)
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
ignored_cells: ['TAPCELL*', 'FILLER*', 'DECAP*']
budget_wall_s: ${EQ_BUDGET_S:-3600}
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

cd "$work"
eqcheck --config job.yaml
