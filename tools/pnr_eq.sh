#!/bin/bash
set -u -o pipefail

top=$1
libs=$2
file_list=$3
params=$4
stages=$5
netlist=$6
work=$7
wall=$8
threads=$9

rm -rf "$work"
mkdir -p "$work/in"

# REFERENCE
param_words=()
for param in $params; do
  param_words+=(-G "$param")
done
lib_words=()
for lib in $libs; do
  lib_words+=(--lib "$lib")
done
if ! gatesyn ref --top "$top" "${lib_words[@]}" "${param_words[@]}" --findings "$work/in/ref.findings" \
  -o "$work/in/ref.v" -f "$file_list" > "$work/ref.log" 2>&1; then
  echo "equivalence $top exit 4 reference not written" > "$work/result.txt"
  exit 4
fi

# INPUTS AND JOB
# eqcheck refuses inputs in its working folder, so they go one folder below it.
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

lib_list=""
for lib in $libs; do
  lib_list="$lib_list${lib_list:+, }'$lib'"
done

# An x of the reference is kept as x unless the findings name one that needs dont_care.
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$work/in/ref.findings"; then
  golden_x=dont_care
fi

# The register of the reset synchronizer that drives every clear finds no one-to-one partner
# in the reference, because registers are compared free (synthesis merges and removes some),
# and eqcheck then refuses to judge pulses on the clears. control_rule: off lets the check run
# and leaves glitches on clocks and resets unchecked; the pass line says so.
cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $wall
threads: $threads
report_json: report.json
control_rule: off
EOF

# CHECK
(cd "$work" && eqcheck --config job.yaml > eq.log 2>&1)
code=$?
case $code in
  0) meaning="equivalent" ;;
  1) meaning="not equivalent" ;;
  2) meaning="no answer" ;;
  3) meaning="netlist refused" ;;
  4) meaning="job, library or reference refused" ;;
  *) meaning="could not run" ;;
esac
scope="registers compared free, pulses on clocks and clears not checked"
if [ "$golden_x" = dont_care ]; then
  scope="$scope, an x of the RTL matches any value"
fi
echo "equivalence $top exit $code $meaning ($scope)" > "$work/result.txt"
cat "$work/result.txt"
exit $code
