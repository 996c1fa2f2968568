rtl/gr_ctc_pkg.sv
rtl/gr_ram_1p.sv
rtl/gr_ram_2p.sv
rtl/gr_fifo.sv
rtl/gr_rr_arb.sv
rtl/gr_rst_sync.sv
rtl/gr_crc.sv
rtl/gr_apb_regs.sv
rtl/gr_ctx_queue.sv
rtl/gr_bo_add.sv
rtl/gr_bo_convert.sv
rtl/gr_seq_divider.sv
rtl/gr_seq_mulmod.sv
rtl/gr_seq_gcd.sv
rtl/gr_crc_power.sv
rtl/gr_setup_legality.sv
rtl/gr_setup_ilv.sv
rtl/gr_setup_crc.sv
rtl/gr_job_setup.sv
rtl/gr_depuncture.sv
rtl/gr_input_mem.sv
rtl/gr_ilv_agen.sv
rtl/gr_acs_r2x2.sv
rtl/gr_acs_array.sv
rtl/gr_tb_unit.sv
rtl/gr_tb_pair.sv
rtl/gr_bmu.sv
rtl/gr_dm_mem.sv
rtl/gr_swin_buf.sv
rtl/gr_bwd_proc.sv
rtl/gr_fwd_proc.sv
rtl/gr_llr.sv
rtl/gr_bnd_store.sv
rtl/gr_siso_seq.sv
rtl/gr_siso_ctrl.sv
rtl/gr_siso_window.sv
rtl/gr_ext_xbar.sv
rtl/gr_dec_mem.sv
rtl/gr_ext_mem.sv
rtl/gr_crc_combine.sv
rtl/gr_iter_ctrl.sv
rtl/gr_ctc_core.sv
rtl/gr_out_stage.sv
rtl/gr_ctc_engine.sv
rtl/gr_dma_rd_port.sv
rtl/gr_dma_wr_port.sv
rtl/gr_dma_desc.sv
rtl/gr_dma_rd.sv
rtl/gr_dma_wr.sv
rtl/gr_dma_status.sv
rtl/gr_dma_slots.sv
rtl/gr_dma.sv
rtl/gr_ctc_gateway.sv
