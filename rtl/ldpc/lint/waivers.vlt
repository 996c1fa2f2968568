`verilator_config

// Package constants serve every unit and build, and each top uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/gr_ldpc_pkg.sv"

// The core's write-back observation points are read only by the testbench.
lint_off -rule UNUSEDSIGNAL -file "*/gr_ldpc_core.sv" -match "*'obs_wb_*'"
