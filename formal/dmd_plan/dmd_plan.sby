[tasks]
order
cover

[options]
order: mode bmc
order: depth 22
cover: mode cover
cover: depth 40
order: timeout 900
cover: timeout 900

[engines]
order: abc bmc3
cover: smtbmc yices

[script]
order: read_slang -DSYNTHESIS --top fv_dmd_plan gr_dmd_pkg.sv gr_ram_1p.sv gr_fifo.sv gr_rr_arb.sv gr_dmd_plan_time.sv gr_dmd_plan_req.sv gr_dmd_plan_status.sv gr_dmd_plan_track.sv gr_dmd_plan_push.sv gr_dmd_plan_queue.sv gr_dmd_plan.sv fv_dmd_plan.sv
cover: read_slang -DSYNTHESIS -DFV_COVER --top fv_dmd_plan gr_dmd_pkg.sv gr_ram_1p.sv gr_fifo.sv gr_rr_arb.sv gr_dmd_plan_time.sv gr_dmd_plan_req.sv gr_dmd_plan_status.sv gr_dmd_plan_track.sv gr_dmd_plan_push.sv gr_dmd_plan_queue.sv gr_dmd_plan.sv fv_dmd_plan.sv
prep -top fv_dmd_plan
flatten
memory_map
opt -full
opt_dff -sat
opt_clean

[files]
../../rtl/demod/gr_dmd_pkg.sv
../../rtl/gr_ram_1p.sv
../../rtl/gr_fifo.sv
../../rtl/gr_rr_arb.sv
../../rtl/demod/gr_dmd_plan_time.sv
../../rtl/demod/gr_dmd_plan_req.sv
../../rtl/demod/gr_dmd_plan_status.sv
../../rtl/demod/gr_dmd_plan_track.sv
../../rtl/demod/gr_dmd_plan_push.sv
../../rtl/demod/gr_dmd_plan_queue.sv
../../rtl/demod/gr_dmd_plan.sv
fv_dmd_plan.sv
