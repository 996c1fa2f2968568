rtl/demod/gr_dmd_pkg.sv
rtl/gr_ram_1p.sv
rtl/gr_ram_2p.sv
rtl/gr_fifo.sv
rtl/gr_rr_arb.sv
rtl/gr_rst_sync.sv
rtl/demod/gr_dmd_regs.sv
rtl/demod/gr_dmd_plan_time.sv
rtl/demod/gr_dmd_plan_req.sv
rtl/demod/gr_dmd_plan_status.sv
rtl/demod/gr_dmd_plan_track.sv
rtl/demod/gr_dmd_plan_push.sv
rtl/demod/gr_dmd_plan_queue.sv
rtl/demod/gr_dmd_plan.sv
rtl/demod/gr_dmd_mf.sv
rtl/demod/gr_dmd_buf.sv
rtl/demod/gr_dmd_cordic.sv
rtl/demod/gr_dmd_acq_corr.sv
rtl/demod/gr_dmd_acq_peak.sv
rtl/demod/gr_dmd_acq_frac.sv
rtl/demod/gr_dmd_acq_amp.sv
rtl/demod/gr_dmd_acq_est.sv
rtl/demod/gr_dmd_acq_noise.sv
rtl/demod/gr_dmd_acq.sv
rtl/demod/gr_dmd_track_weights.sv
rtl/demod/gr_dmd_track_sine.sv
rtl/demod/gr_dmd_track_interp.sv
rtl/demod/gr_dmd_track_nco.sv
rtl/demod/gr_dmd_track_timing.sv
rtl/demod/gr_dmd_track_carrier.sv
rtl/demod/gr_dmd_track_sched.sv
rtl/demod/gr_dmd_track.sv
rtl/demod/gr_dmd_demap_llr.sv
rtl/demod/gr_dmd_demap.sv
rtl/demod/gr_tdma_demod.sv
