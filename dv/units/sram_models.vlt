`verilator_config

// The two-port model of the PDK gives an unused error pattern 40 bits at every width.
lint_off -rule WIDTHTRUNC -file "*/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v"
