[tasks]
counts
beats
jobs
drain
cover

[options]
counts: mode prove
beats: mode prove
beats: depth 4
jobs: mode bmc
jobs: depth 24
drain: mode prove
drain: depth 4
cover: mode cover
cover: depth 20
counts: timeout 900
beats: timeout 900
jobs: timeout 900
drain: timeout 900
cover: timeout 900

[engines]
counts: abc pdr
beats: smtbmc yices
jobs: abc bmc3
drain: smtbmc yices
cover: smtbmc yices

[script]
counts: read_slang -DSYNTHESIS -DFV_COUNTS --top fv_dma_wr gr_ctc_pkg.sv gr_fifo.sv gr_rr_arb.sv gr_dma_wr_port.sv gr_dma_wr.sv gr_dma_status.sv fv_dma_wr.sv
beats: read_slang -DSYNTHESIS -DFV_COUNTS -DFV_COUNTS_ASSUMED -DFV_BEATS --top fv_dma_wr gr_ctc_pkg.sv gr_fifo.sv gr_rr_arb.sv gr_dma_wr_port.sv gr_dma_wr.sv gr_dma_status.sv fv_dma_wr.sv
jobs: read_slang -DSYNTHESIS -DFV_COUNTS -DFV_JOBS --top fv_dma_wr gr_ctc_pkg.sv gr_fifo.sv gr_rr_arb.sv gr_dma_wr_port.sv gr_dma_wr.sv gr_dma_status.sv fv_dma_wr.sv
drain: read_slang -DSYNTHESIS -DFV_COUNTS -DFV_COUNTS_ASSUMED -DFV_DRAIN --top fv_dma_wr gr_ctc_pkg.sv gr_fifo.sv gr_rr_arb.sv gr_dma_wr_port.sv gr_dma_wr.sv gr_dma_status.sv fv_dma_wr.sv
cover: read_slang -DSYNTHESIS -DFV_COVER --top fv_dma_wr gr_ctc_pkg.sv gr_fifo.sv gr_rr_arb.sv gr_dma_wr_port.sv gr_dma_wr.sv gr_dma_status.sv fv_dma_wr.sv
prep -top fv_dma_wr

[files]
../../rtl/gr_ctc_pkg.sv
../../rtl/gr_fifo.sv
../../rtl/gr_rr_arb.sv
../../rtl/gr_dma_wr_port.sv
../../rtl/gr_dma_wr.sv
../../rtl/gr_dma_status.sv
fv_dma_wr.sv
