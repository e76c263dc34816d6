#!/bin/sh
# Writes the eqcheck job of one routed unit into folder $1 (inputs in $1/in)
set -e
folder=$1

# An x of the reference has to be matched whatever it holds (golden_x: free),
# so every unit is compared strictly. The findings' x lines are copied beside
# the job, because a reachable x there can make the check fail.
grep -E '^(x|z|undriven|full_case|parallel_case) ' "$folder/in/ref.found" > "$folder/x_findings.txt" || true

# The engine's parts have no clock
clock="clock: ['clk']"
if ! grep -q '^  input clk;' "$folder/in/ref.v"; then
  clock=""
fi

libs=""
for lib in $LIBS; do
  libs="$libs${libs:+, }'$lib'"
done

cat > "$folder/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$UNIT'
verilog_design2_top: '$UNIT'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
$clock
hints: ['in/stages']
budget_wall_s: $BUDGET
report_json: 'report.json'
JOB
