`verilator_config

// Package constants serve every unit, so a single build or unit leaves some of them unused
lint_off -rule UNUSEDPARAM -file "*/rsc_pkg.sv"
