`verilator_config

// The disable iff of every concurrent assertion samples rst_ni next to its use as an
// asynchronous reset. No logic samples it.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'"

// Package constants serve every unit and build, and each top uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/gr_ctc_pkg.sv"

// The code functions take the whole configuration and read only its tap fields.
lint_off -rule UNUSEDSIGNAL -file "*/gr_ctc_pkg.sv" -match "*function variable*'cfg'*"

// The synchronized reset takes the name of the synchronizer's last stage. The disable iff of
// every unit's assertions samples it next to its use as the units' reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*u_rst_sync.sync_q'"
