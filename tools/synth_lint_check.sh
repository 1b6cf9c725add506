#!/usr/bin/env bash
# Synthesis lint log check
#
# Fails when a log of gatesyn lint holds a warning that elab does not accept.
# SV-276 is an array index that can pass the end of its array, where simulation
# reads x and the netlist any value.

set -euo pipefail

log=$1
fatal='\[SV-276\]'

# Check that the lint ran
if [ ! -s "$log" ]; then
  echo "synth_lint_check: no lint log at $log" >&2
  exit 1
fi

# List each warning once and fail
if grep -qE "$fatal" "$log"; then
  echo "synth_lint_check: an array index can pass the end of its array ($log):" >&2
  grep -E "$fatal" "$log" | sort -u >&2
  exit 1
fi

echo "synth_lint_check: no array index can pass the end of its array ($log)"
