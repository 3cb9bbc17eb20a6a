`verilator_config

// Package constants serve every unit, so a single build or unit leaves some of them unused
lint_off -rule UNUSEDPARAM -file "*/rsc_pkg.sv"

// The read offset carries the widest segment length; a bank of the large build uses fewer bits
lint_off -rule UNUSEDSIGNAL -file "*/rsc_llr_rd_if.sv" -match "*'rd_offset'*"

// The engines never see an invalid trellis, because the job engine refuses the job first
lint_off -rule UNUSEDSIGNAL -file "*/rsc_siso_if.sv" -match "*'trellis'*"
