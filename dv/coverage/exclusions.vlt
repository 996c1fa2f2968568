`verilator_config

// SRAM macro models of the PDK are not part of the design. Instrumenting the two-port core
// also makes Verilator report MULTIDRIVEN on its array, so coverage stays off in them.
coverage_off -file "*/sg13g2_sram/verilog/*"
