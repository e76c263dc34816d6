#!/bin/sh
# Writes the eqcheck job of one routed unit into folder $1 (inputs in $1/in)
set -e
folder=$1

# An x of the reference (a read past an array's end, say) may take any value
# in the netlist, so such a reference is compared under dont_care.
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$folder/in/ref.found"; then
  golden_x=dont_care
fi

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
golden_x: $golden_x
coarse_cells: true
$clock
hints: ['in/stages']
budget_wall_s: $BUDGET
report_json: 'report.json'
JOB
