[tasks]
order
cover

[options]
order: mode bmc
order: depth 16
cover: mode cover
cover: depth 14
order: timeout 900
cover: timeout 900

[engines]
order: abc bmc3
cover: smtbmc yices

[script]
order: read_slang -DSYNTHESIS --top fv_dmd_demap gr_dmd_pkg.sv gr_fifo.sv gr_ram_2p.sv gr_dmd_demap_llr.sv gr_dmd_demap.sv fv_dmd_demap.sv
cover: read_slang -DSYNTHESIS -DFV_COVER --top fv_dmd_demap gr_dmd_pkg.sv gr_fifo.sv gr_ram_2p.sv gr_dmd_demap_llr.sv gr_dmd_demap.sv fv_dmd_demap.sv
prep -top fv_dmd_demap
flatten
opt -full
opt_dff -sat
opt_clean

[files]
../../rtl/demod/gr_dmd_pkg.sv
../../rtl/gr_fifo.sv
../../rtl/gr_ram_2p.sv
../../rtl/demod/gr_dmd_demap_llr.sv
../../rtl/demod/gr_dmd_demap.sv
fv_dmd_demap.sv
