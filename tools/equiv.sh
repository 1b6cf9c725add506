#!/usr/bin/env bash
# Equivalence of a netlist with its RTL
#
# usage: equiv.sh DIR TOP FILE_LIST NETLIST HINTS "PARAMS" "REF_LIBS" "LIBS"
# Writes the reference with gatesyn and proves NETLIST equal to it with
# eqcheck in DIR. Passes on eqcheck's exit 0 alone.

set -euo pipefail

if [ $# -ne 8 ]; then
  echo "equiv: expected 8 arguments, got $#" >&2
  exit 2
fi
dir=$1
top=$2
file_list=$3
netlist=$4
hints=$5
params=$6
ref_libs=$7
libs=$8
threads=${EQUIV_THREADS:-4}
budget=${EQUIV_BUDGET_S:-3600}

for path in "$file_list" "$netlist" "$hints"; do
  if [ ! -e "$path" ]; then
    echo "equiv: missing $path" >&2
    exit 1
  fi
done

# Copy the inputs one folder below the run folder, as eqcheck wants them
rm -rf "$dir"
mkdir -p "$dir/in"
cp "$netlist" "$dir/in/net.v"
cp -r "$hints" "$dir/in/hints"

# Write the reference, the RAM macros as black boxes at their pins
echo "equiv: writing the reference of $top"
ref_args=(ref --top "$top" -o "$dir/in/ref.v" --findings "$dir/findings.txt" --threads "$threads")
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

# Write the job
lib_list=""
for lib in $libs; do
  lib_list+="${lib_list:+, }'$(realpath "$lib")'"
done
cat > "$dir/job.yaml" <<JOB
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

# Prove, passing on exit 0 only
echo "equiv: proving $netlist equal to the RTL of $top"
status=0
(cd "$dir" && eqcheck --config job.yaml) 2>&1 | tee "$dir/run.log" || status=$?
if [ "$status" -ne 0 ]; then
  echo "equiv: FAIL, eqcheck exited with $status (see $dir/run.log)"
  exit 1
fi
echo "equiv: PASS, $netlist is equal to the RTL of $top"
