// Test top for the output stage, with flat ports for cocotb.
module tb_fe_out_stage
  import gr_ctc_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  // job from the core
  input  logic                          out_valid_i,
  output logic                          out_ready_o,
  input  logic [          TagWidth-1:0] tag_i,
  input  logic [          SeqWidth-1:0] seq_i,
  input  logic [          LenWidth-1:0] win_len_i,
  input  logic [          LenWidth-1:0] last_len_i,
  input  logic [     WinCountWidth-1:0] win_eff_i,
  input  logic [                   1:0] crc_mode_i,
  input  logic                          empty_i,
  input  logic [                   6:0] flags_i,    // status word order, config_error first
  input  logic                          dec_buf_i,
  input  logic [         HalfWidth-1:0] halves_i,
  input  logic                          early_stop_i,
  input  logic                          reencode_i,
  // decision memory
  output logic                          dec_rd_valid_o,
  output logic                          dec_rd_buf_o,
  output logic [         BankWidth-1:0] dec_rd_bank_o,
  output logic [       CoupleWidth-1:0] dec_rd_offset_o,
  input  logic [                  15:0] dec_rd_bits_i,
  output logic                          dec_release_o,
  output logic                          dec_release_buf_o,
  // encoder side
  output logic                          enc_job_valid_o,
  input  logic                          enc_job_ready_i,
  output logic [          SeqWidth-1:0] enc_job_seq_o,
  output logic                          enc_bits_valid_o,
  input  logic                          enc_bits_ready_i,
  output logic [     AxisDataWidth-1:0] enc_bits_data_o,
  output logic [   AxisDataWidth/8-1:0] enc_bits_keep_o,
  output logic                          enc_bits_last_o,
  // decoded stream and status
  output logic                          m_axis_tvalid_o,
  input  logic                          m_axis_tready_i,
  output logic [     AxisDataWidth-1:0] m_axis_tdata_o,
  output logic [   AxisDataWidth/8-1:0] m_axis_tkeep_o,
  output logic [          TagWidth-1:0] m_axis_tuser_o,
  output logic                          m_axis_tlast_o,
  output logic                          status_valid_o,
  input  logic                          status_ready_i,
  output logic [                  31:0] status_o,
  output logic                          busy_o
);

  out_job_t    out_job;
  job_t        enc_job;
  dec_rd_req_t dec_rd_req;
  dec_rd_rsp_t dec_rd_rsp;
  status_t     status;

  always_comb begin
    out_job                          = '0;
    out_job.job.ctx.tag              = tag_i;
    out_job.job.ctx.crc_mode         = crc_mode_i;
    out_job.job.ctx.reencode         = reencode_i;
    out_job.job.seq                  = seq_i;
    out_job.job.win_len              = win_len_i;
    out_job.job.last_len             = last_len_i;
    out_job.job.win_eff              = win_eff_i;
    out_job.job.empty                = empty_i;
    out_job.job.flags.config_error   = flags_i[0];
    out_job.job.flags.input_short    = flags_i[1];
    out_job.job.flags.input_long     = flags_i[2];
    out_job.job.flags.aborted        = flags_i[3];
    out_job.job.flags.input_missing  = flags_i[4];
    out_job.job.flags.read_error     = flags_i[5];
    out_job.job.flags.write_error    = flags_i[6];
    out_job.dec_buf                  = dec_buf_i;
    out_job.halves                   = halves_i;
    out_job.early_stop               = early_stop_i;
  end

  assign dec_rd_rsp.bits = dec_rd_bits_i;

  gr_out_stage u_out_stage (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .out_valid_i      (out_valid_i),
    .out_ready_o      (out_ready_o),
    .out_i            (out_job),
    .dec_rd_valid_o   (dec_rd_valid_o),
    .dec_rd_req_o     (dec_rd_req),
    .dec_rd_rsp_i     (dec_rd_rsp),
    .dec_release_o    (dec_release_o),
    .dec_release_buf_o(dec_release_buf_o),
    .m_axis_tvalid_o  (m_axis_tvalid_o),
    .m_axis_tready_i  (m_axis_tready_i),
    .m_axis_tdata_o   (m_axis_tdata_o),
    .m_axis_tkeep_o   (m_axis_tkeep_o),
    .m_axis_tuser_o   (m_axis_tuser_o),
    .m_axis_tlast_o   (m_axis_tlast_o),
    .enc_job_valid_o  (enc_job_valid_o),
    .enc_job_ready_i  (enc_job_ready_i),
    .enc_job_o        (enc_job),
    .enc_bits_valid_o (enc_bits_valid_o),
    .enc_bits_ready_i (enc_bits_ready_i),
    .enc_bits_data_o  (enc_bits_data_o),
    .enc_bits_keep_o  (enc_bits_keep_o),
    .enc_bits_last_o  (enc_bits_last_o),
    .status_valid_o   (status_valid_o),
    .status_ready_i   (status_ready_i),
    .status_o         (status),
    .busy_o           (busy_o)
  );

  assign dec_rd_buf_o    = dec_rd_req.buf_sel;
  assign dec_rd_bank_o   = dec_rd_req.bank;
  assign dec_rd_offset_o = dec_rd_req.offset;
  assign status_o        = status;
  assign enc_job_seq_o   = enc_job.seq;

endmodule
