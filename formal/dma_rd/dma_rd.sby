[tasks]
counts
jobs
drain
cover

[options]
counts: mode prove
jobs: mode bmc
jobs: depth 18
drain: mode prove
cover: mode cover
cover: depth 16
counts: timeout 900
jobs: timeout 900
drain: timeout 900
cover: timeout 900

[engines]
counts: abc pdr
jobs: abc bmc3
drain: abc pdr
cover: smtbmc yices

[script]
counts: read_slang -DSYNTHESIS -DFV_COUNTS --top fv_dma_rd gr_ctc_pkg.sv gr_fifo.sv gr_dma_rd_port.sv gr_dma_rd.sv fv_dma_rd.sv
jobs: read_slang -DSYNTHESIS -DFV_COUNTS -DFV_JOBS --top fv_dma_rd gr_ctc_pkg.sv gr_fifo.sv gr_dma_rd_port.sv gr_dma_rd.sv fv_dma_rd.sv
drain: read_slang -DSYNTHESIS -DFV_DRAIN --top fv_dma_rd gr_ctc_pkg.sv gr_fifo.sv gr_dma_rd_port.sv gr_dma_rd.sv fv_dma_rd.sv
cover: read_slang -DSYNTHESIS -DFV_COVER --top fv_dma_rd gr_ctc_pkg.sv gr_fifo.sv gr_dma_rd_port.sv gr_dma_rd.sv fv_dma_rd.sv
prep -top fv_dma_rd

[files]
../../rtl/gr_ctc_pkg.sv
../../rtl/gr_fifo.sv
../../rtl/gr_dma_rd_port.sv
../../rtl/gr_dma_rd.sv
fv_dma_rd.sv
