[tasks]
spacing
cover

[options]
spacing: mode prove
cover: mode cover
cover: depth 24
spacing: timeout 900
cover: timeout 900

[engines]
spacing: abc pdr
cover: smtbmc yices

[script]
spacing: read_slang -DSYNTHESIS --top fv_dmd_track_sched gr_dmd_pkg.sv gr_rr_arb.sv gr_dmd_track_sched.sv fv_dmd_track_sched.sv
cover: read_slang -DSYNTHESIS -DFV_COVER --top fv_dmd_track_sched gr_dmd_pkg.sv gr_rr_arb.sv gr_dmd_track_sched.sv fv_dmd_track_sched.sv
prep -top fv_dmd_track_sched

[files]
../../rtl/demod/gr_dmd_pkg.sv
../../rtl/gr_rr_arb.sv
../../rtl/demod/gr_dmd_track_sched.sv
fv_dmd_track_sched.sv
