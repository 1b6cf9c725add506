#!/usr/bin/env bash
# Equivalence of a routed netlist with its RTL
#
# usage: equiv.sh DIR TOP FILE_LIST SYNTH_NETLIST HINTS "PARAMS" "REF_LIBS" "LIBS" ROUTED_NETLIST
# Proves in two eqcheck jobs under DIR: SYNTH_NETLIST, the netlist that the
# layout started from, against the RTL with the synthesis stages in HINTS as
# guides, then ROUTED_NETLIST against SYNTH_NETLIST. Passes when both exit 0.
#
# The floorplan step of the layout removes logic that drives nothing, registers
# included, so the stages no longer lead to the routed netlist when synthesis
# left such logic. The second job compares the two netlists at their outputs
# and macro pins, on which the removed registers have no effect.

set -euo pipefail

if [ $# -ne 9 ]; then
  echo "equiv: expected 9 arguments, got $#" >&2
  exit 2
fi
dir=$1
top=$2
file_list=$3
synth_netlist=$4
hints=$5
params=$6
ref_libs=$7
libs=$8
routed_netlist=$9
threads=${EQUIV_THREADS:-4}
budget=${EQUIV_BUDGET_S:-3600}

for path in "$file_list" "$synth_netlist" "$hints" "$routed_netlist"; do
  if [ ! -e "$path" ]; then
    echo "equiv: missing $path" >&2
    exit 1
  fi
done

# Copy the inputs one folder below each run folder, as eqcheck wants them
rm -rf "$dir"
mkdir -p "$dir/rtl/in" "$dir/layout/in"
cp "$synth_netlist" "$dir/rtl/in/net.v"
cp -r "$hints" "$dir/rtl/in/hints"
cp "$synth_netlist" "$dir/layout/in/synth.v"
cp "$routed_netlist" "$dir/layout/in/net.v"

# Write the reference, the RAM macros as black boxes at their pins
echo "equiv: writing the reference of $top"
ref_args=(ref --top "$top" -o "$dir/rtl/in/ref.v" --findings "$dir/findings.txt" --threads "$threads")
for param in $params; do
  ref_args+=(-G "$param")
done
for lib in $ref_libs; do
  ref_args+=(--lib "$lib")
done
gatesyn "${ref_args[@]}" -f "$file_list" 2>&1 | tee "$dir/ref.log"

# An x in the RTL is a don't-care, so the netlist may put any value there
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$dir/findings.txt"; then
  golden_x=dont_care
  echo "equiv: the findings name x or undriven nets, so golden_x is dont_care:"
  grep -E '^(x|undriven|full_case|parallel_case) ' "$dir/findings.txt" | head -n 20
fi

# Write both jobs
lib_list=""
for lib in $libs; do
  lib_list+="${lib_list:+, }'$(realpath "$lib")'"
done
cat > "$dir/rtl/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['i_clk']
hints: ['in/hints']
threads: $threads
budget_wall_s: $budget
report_json: report.json
log_file: eqcheck.log
JOB
cat > "$dir/layout/job.yaml" <<JOB
input_paths: ['in/synth.v', 'in/net.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
clock: ['i_clk']
threads: $threads
budget_wall_s: $budget
report_json: report.json
log_file: eqcheck.log
JOB

# Run one job, passing on exit 0 only
prove() {
  local job_dir=$1
  local what=$2
  local status=0
  echo "equiv: proving $what"
  (cd "$job_dir" && eqcheck --config job.yaml) 2>&1 | tee "$job_dir/run.log" || status=$?
  if [ "$status" -ne 0 ]; then
    echo "equiv: FAIL, eqcheck exited with $status on $what (see $job_dir/run.log)"
    exit 1
  fi
}

prove "$dir/rtl" "$synth_netlist equal to the RTL of $top"
prove "$dir/layout" "$routed_netlist equal to $synth_netlist"
echo "equiv: PASS, $routed_netlist is equal to the RTL of $top, by way of $synth_netlist"
