`verilator_config

// Package constants serve every unit, so a single build or unit leaves some of them unused
lint_off -rule UNUSEDPARAM -file "*/rsc_pkg.sv"

// The read offset carries the widest segment length; a bank of the large build uses fewer bits
lint_off -rule UNUSEDSIGNAL -file "*/rsc_llr_rd_if.sv" -match "*'rd_offset'*"

// The engines never see an invalid trellis, because the job engine refuses the job first
lint_off -rule UNUSEDSIGNAL -file "*/rsc_siso_if.sv" -match "*'trellis'*"

// An event is applied only once its lead has run out, so the writer never reads the applied lead
lint_off -rule UNUSEDSIGNAL -file "*/rsc_sync_writer.sv" -match "*'applied'*"
