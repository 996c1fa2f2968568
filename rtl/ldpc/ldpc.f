rtl/ldpc/gr_ldpc_pkg.sv
rtl/gr_ram_2p.sv
rtl/gr_fifo.sv
rtl/gr_rst_sync.sv
rtl/ldpc/gr_ldpc_regs.sv
rtl/ldpc/gr_ldpc_code.sv
rtl/ldpc/gr_ldpc_gearbox.sv
rtl/ldpc/gr_ldpc_front.sv
rtl/ldpc/gr_ldpc_qsn.sv
rtl/ldpc/gr_ldpc_cnu.sv
rtl/ldpc/gr_ldpc_mem.sv
rtl/ldpc/gr_ldpc_frame.sv
rtl/ldpc/gr_ldpc_sched.sv
rtl/ldpc/gr_ldpc_core.sv
rtl/ldpc/gr_ldpc_out.sv
rtl/ldpc/gr_ldpc_dec.sv
