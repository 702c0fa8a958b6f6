#!/bin/sh
# =============================================================================
# mutant_eqcheck.sh : gatesyn netlist of a mutated copy against the RTL
# =============================================================================

# Arguments: OUT TOP GOLD_LIST GATE_LIST BUDGET "LIBS" "BLACKBOXES". The job
# resets both designs for one cycle on rst_n_i and compares them from then
# on (mode reset). Registers that no reset sets power up alike in both.
set -eu
out=$1 top=$2 gold=$3 gate=$4 budget=$5 libs=$6 boxes=$7

lib_args=""
lib_list=""
for lib in $libs; do
  lib_args="$lib_args --lib $lib"
  lib_list="$lib_list${lib_list:+, }'$lib'"
done
box_args=""
for box in $boxes; do
  box_args="$box_args --blackbox $box --boxes-by-parameters"
done

# eqcheck wants its inputs one folder below the folder it runs in
mkdir -p "$out/in"
rm -rf "$out/in/stages"
gatesyn --top "$top" $lib_args --threads 3 --same-polarity $box_args \
  --stages "$out/in/stages" -D BPDC_NO_SVA -f "$gate" -o "$out/in/net.v" > "$out/synth.log" 2>&1
gatesyn ref --top "$top" $lib_args $box_args -D BPDC_NO_SVA -f "$gold" \
  -o "$out/in/ref.v" --findings "$out/in/ref.findings" > "$out/ref.log" 2>&1

cat > "$out/job.yaml" <<EOJ
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: reset
reset: {rst_n_i: 0}
reset_cycles: 1
unset_registers: coupled
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
budget_wall_s: $budget
threads: 2
report_json: report.json
log_file: eqcheck.log
EOJ

cd "$out"
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
grep 'Verdict' run.log | tail -1
exit $status
