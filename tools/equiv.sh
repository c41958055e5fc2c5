#!/bin/sh
# tools/equiv.sh TOP WORK_DIR NETLIST STAGES_DIR SOURCES..
# SYN_LIBS lists the Liberty files, macros included. Exits as eqcheck does.
# With EQ_SYN_NETLIST set to the synthesized netlist, the check runs in two parts: the RTL
# against the synthesized netlist, guided by the stages, then the synthesized netlist against
# the routed one with registers paired. With EQ_PARTS naming a parts file as well, both are cut
# at the registers into the parts of that file (syn/layout/cut_reference.py and
# syn/layout/cut_netlist.py) and each part is checked on its own. Every check must pass.
# EQ_BUDGET_S is the wall-clock budget of the uncut check of the RTL, EQ_PART_BUDGET_S that of
# each part.
set -e

top=$1
work=$(realpath -m "$2")
netlist=$3
stages=$4
shift 4

budget=${EQ_BUDGET_S:-3600}
libs=$(printf "'%s', " $SYN_LIBS)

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

# RTL against a netlist: job file in folder $1, candidate $2 below it, budget $3, with the
# stages as hints where the folder holds them
rtl_job() {
  hints=
  if [ -d "$1/in/stages" ]; then
    hints="hints: ['in/stages']"
  fi
  cat > "$1/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['$2', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
$hints
ignored_cells: ['TAPCELL*', 'FILLER*', 'DECAP*']
budget_wall_s: $3
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB
}

if [ -z "$EQ_SYN_NETLIST" ]; then
  rtl_job "$work" in/net.v "$budget"
  cd "$work"
  exec eqcheck --config job.yaml
fi

# part 2: synthesized against routed netlist, register by register
layout_job() {
  cat > "$1/job.yaml" <<JOB
input_paths:
  - ['$2']
  - ['$3']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs%, }]
mode: strict
registers: paired
golden_x: free
coarse_cells: false
clock: ['clk_i']
ignored_cells: ['TAPCELL*', 'FILLER*', 'DECAP*']
budget_wall_s: $4
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB
}

peak_mb() {
  python3 -c 'import json, sys; print(json.load(open(sys.argv[1]))["resources"]["peak_rss_mb"])' \
    "$1/report.json" 2>/dev/null || echo unknown
}

mkdir -p "$work/layout/in"
cp "$EQ_SYN_NETLIST" "$work/layout/in/syn.v"
cp "$netlist" "$work/layout/in/net.v"
rm -f "$work/summary.txt"
result=0
if [ -z "$EQ_PARTS" ]; then
  (cd "$work/layout" && layout_job . in/syn.v in/net.v "$budget" && eqcheck --config job.yaml) || result=$?
else
  # cut into parts, each checked in a folder of its own
  part_budget=${EQ_PART_BUDGET_S:-600}
  rm -rf "$work/parts"
  python3 "$(dirname "$0")/../syn/layout/cut_netlist.py" "$EQ_PARTS" "$top" "$work/parts/in" \
    "$work/layout/in/syn.v" "$work/layout/in/net.v" $SYN_LIBS
  while read -r part registers cuts; do
    mkdir -p "$work/parts/$part/in"
    mv "$work/parts/in/$part.golden.v" "$work/parts/in/$part.candidate.v" "$work/parts/$part/in/"
    layout_job "$work/parts/$part" "in/$part.golden.v" "in/$part.candidate.v" "$part_budget"
    start=$(date +%s)
    status=0
    (cd "$work/parts/$part" && eqcheck --config job.yaml > eqcheck.out 2>&1) || status=$?
    echo "part $part registers $registers cut inputs $cuts exit $status seconds $(($(date +%s) - start))" \
      "peak MB $(peak_mb "$work/parts/$part")" | tee -a "$work/summary.txt"
    if [ "$status" -ne 0 ] && [ "$result" -eq 0 ]; then
      result=$status
    fi
  done < "$work/parts/in/parts.txt"
fi

# part 1: RTL against the synthesized netlist
rm -rf "$work/rtl"
mkdir -p "$work/rtl/in"
cp "$work/in/ref.v" "$work/in/ref.v.boxes" "$work/rtl/in/"
cp "$EQ_SYN_NETLIST" "$work/rtl/in/syn.v"
if [ -z "$EQ_PARTS" ]; then
  cp -r "$work/in/stages" "$work/rtl/in/stages"
  rtl_job "$work/rtl" in/syn.v "$budget"
  start=$(date +%s)
  rtl_status=0
  (cd "$work/rtl" && eqcheck --config job.yaml > eqcheck.out 2>&1) || rtl_status=$?
  echo "RTL against synthesized netlist exit $rtl_status seconds $(($(date +%s) - start))" \
    "peak MB $(peak_mb "$work/rtl")" | tee -a "$work/summary.txt"
  if [ "$rtl_status" -ne 0 ] && [ "$result" -eq 0 ]; then
    result=$rtl_status
  fi
  exit $result
fi

# The reference is cut at the same registers, named by the register list of synthesis. The
# stages describe the whole design, so the parts go without them.
python3 "$(dirname "$0")/../syn/layout/cut_reference.py" "$EQ_PARTS" "$top" "$work/rtl/parts" \
  "$work/rtl/in/ref.v" "$work/rtl/in/syn.v" "$work/in/stages/ladder.txt" $SYN_LIBS
while read -r part registers cuts; do
  mkdir -p "$work/rtl/$part/in"
  mv "$work/rtl/parts/$part.golden.v" "$work/rtl/$part/in/ref.v"
  mv "$work/rtl/parts/$part.candidate.v" "$work/rtl/$part/in/syn.v"
  cp "$work/in/ref.v.boxes" "$work/rtl/$part/in/"
  rtl_job "$work/rtl/$part" in/syn.v "$part_budget"
  start=$(date +%s)
  status=0
  (cd "$work/rtl/$part" && eqcheck --config job.yaml > eqcheck.out 2>&1) || status=$?
  echo "RTL part $part registers $registers cut inputs $cuts exit $status seconds $(($(date +%s) - start))" \
    "peak MB $(peak_mb "$work/rtl/$part")" | tee -a "$work/summary.txt"
  if [ "$status" -ne 0 ] && [ "$result" -eq 0 ]; then
    result=$status
  fi
done < "$work/rtl/parts/parts.txt"
exit $result
