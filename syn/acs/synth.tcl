set top $::env(ACS_TOP)
set lib $::env(ACS_LIB)
set out $::env(ACS_OUT)

# Same steps as the stock flow's synthesis: Kogge-Stone carry chains with the flow's
# delay-oriented ABC script, or the default carry chains with its area script, and the
# platform's dont-use cells.
set dont_use {}
foreach cell {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2} {
  lappend dont_use -dont_use $cell
}

set constr [open $out.constr w]
puts $constr "set_driving_cell sg13g2_buf_4"
puts $constr "set_load 6.0"
close $constr

yosys read_slang -D SYNTHESIS {*}$::env(ACS_SOURCES) --top $top {*}$::env(ACS_PARAMS)
if {$::env(ACS_MAPPING) eq "area"} {
  yosys synth -flatten -top $top
} else {
  yosys synth -flatten -top $top -extra-map +/choices/kogge-stone.v
}
yosys rename -wire
yosys opt -purge
yosys dfflibmap -liberty $lib {*}$dont_use
yosys opt
yosys abc -script $::env(ACS_ABC_SCRIPT) -liberty $lib {*}$dont_use -constr $out.constr \
  -D $::env(ACS_ABC_DELAY)
yosys opt_clean -purge
yosys tee -q -o $out.stat stat -liberty $lib
yosys write_verilog -noattr $out.v
