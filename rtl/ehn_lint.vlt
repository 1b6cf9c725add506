`verilator_config

// Package constants serve every unit, and no one build reads them all
lint_off -rule UNUSEDPARAM -file "*/ehn_pkg.sv"
