`verilator_config

// Package constants serve every unit and build, and each top uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/gr_dmd_pkg.sv"

// Every unit takes the whole run-time settings and reads only its own fields.
lint_off -rule UNUSEDSIGNAL -file "*/demod/gr_dmd_*.sv" -match "*'settings_i'*"

// The package's constant functions take the whole configuration and read only some fields.
lint_off -rule UNUSEDSIGNAL -file "*/gr_dmd_pkg.sv" -match "*function variable*'cfg'*"
