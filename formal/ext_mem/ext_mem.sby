[tasks]
writes
ports
reads
stall

[options]
writes: mode bmc
writes: depth 20
ports: mode bmc
ports: depth 20
reads: mode bmc
reads: depth 20
stall: mode prove
writes: timeout 900
ports: timeout 900
reads: timeout 900
stall: timeout 900

[engines]
writes: abc bmc3
ports: abc bmc3
reads: abc bmc3
stall: abc pdr

[script]
writes: read_slang -DSYNTHESIS -DFV_WRITES --top fv_ext_xbar gr_ctc_pkg.sv gr_fifo.sv gr_rr_arb.sv gr_ext_xbar.sv fv_ext_xbar.sv
ports: read_slang -DSYNTHESIS -DFV_PORTS --top fv_ext_xbar gr_ctc_pkg.sv gr_fifo.sv gr_rr_arb.sv gr_ext_xbar.sv fv_ext_xbar.sv
reads: read_slang -DSYNTHESIS -DFV_READS --top fv_ext_xbar gr_ctc_pkg.sv gr_fifo.sv gr_rr_arb.sv gr_ext_xbar.sv fv_ext_xbar.sv
stall: read_slang -DSYNTHESIS -DFV_STALL --top fv_ext_xbar gr_ctc_pkg.sv gr_fifo.sv gr_rr_arb.sv gr_ext_xbar.sv fv_ext_xbar.sv
prep -top fv_ext_xbar

[files]
../../rtl/gr_ctc_pkg.sv
../../rtl/gr_fifo.sv
../../rtl/gr_rr_arb.sv
../../rtl/gr_ext_xbar.sv
fv_ext_xbar.sv
