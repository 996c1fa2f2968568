// Test top for the encoder, with flat job fields and stream ports for cocotb.
module tb_enc
  import gr_ctc_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  // job
  input  logic                       job_valid_i,
  output logic                       job_ready_o,
  input  logic [       LenWidth-1:0] job_n_i,
  input  logic [    CoupleWidth-1:0] job_p0_i,
  input  logic [    CoupleWidth-1:0] job_p1_i,
  input  logic [    CoupleWidth-1:0] job_p2_i,
  input  logic [    CoupleWidth-1:0] job_p3_i,
  input  logic [      MaskWidth-1:0] job_mask_i,
  input  logic [   MaskLenWidth-1:0] job_mask_len_i,
  input  logic [       TagWidth-1:0] job_tag_i,
  input  logic [               63:0] job_noise_i,         // fields the encoder must ignore
  // decoded bits
  input  logic                       s_axis_bits_tvalid,
  output logic                       s_axis_bits_tready,
  input  logic [  AxisDataWidth-1:0] s_axis_bits_tdata,
  input  logic [AxisDataWidth/8-1:0] s_axis_bits_tkeep,
  input  logic                       s_axis_bits_tlast,
  // codeword
  output logic                       m_axis_enc_tvalid,
  input  logic                       m_axis_enc_tready,
  output logic [  AxisDataWidth-1:0] m_axis_enc_tdata,
  output logic [AxisDataWidth/8-1:0] m_axis_enc_tkeep,
  output logic [       TagWidth-1:0] m_axis_enc_tuser,
  output logic                       m_axis_enc_tlast,
  output logic                       busy_o
);

  job_t job;

  always_comb begin
    job                 = '0;
    job.ctx.n           = job_n_i;
    job.ctx.p0          = job_p0_i;
    job.ctx.p1          = job_p1_i;
    job.ctx.p2          = job_p2_i;
    job.ctx.p3          = job_p3_i;
    job.ctx.mask        = job_mask_i;
    job.ctx.mask_len    = job_mask_len_i;
    job.ctx.tag         = job_tag_i;
    job.ctx.reencode    = 1'b1;
    job.ctx.early_stop  = job_noise_i[0];
    job.ctx.crc_mode    = job_noise_i[2:1];
    job.ctx.log_map     = job_noise_i[3];
    job.ctx.windows     = job_noise_i[8:4];
    job.ctx.scale       = job_noise_i[13:9];
    job.ctx.iterations  = job_noise_i[18:14];
    job.seq             = job_noise_i[26:19];
    job.in_buf          = job_noise_i[27];
    job.win_len         = job_noise_i[40:28];
    job.last_len        = job_noise_i[53:41];
    job.win_eff         = job_noise_i[58:54];
    job.first_sub       = 6'(job_noise_i[63:59]);
    job.ilv.step_down   = {job_noise_i[3:0], job_noise_i[63:52]};
    job.crc.factor_full = job_noise_i[31:0];
    job.crc.factor_last = job_noise_i[63:32];
  end

  gr_encoder u_encoder (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .job_valid_i        (job_valid_i),
    .job_ready_o        (job_ready_o),
    .job_i              (job),
    .bits_valid_i       (s_axis_bits_tvalid),
    .bits_ready_o       (s_axis_bits_tready),
    .bits_data_i        (s_axis_bits_tdata),
    .bits_keep_i        (s_axis_bits_tkeep),
    .bits_last_i        (s_axis_bits_tlast),
    .m_axis_enc_tvalid_o(m_axis_enc_tvalid),
    .m_axis_enc_tready_i(m_axis_enc_tready),
    .m_axis_enc_tdata_o (m_axis_enc_tdata),
    .m_axis_enc_tkeep_o (m_axis_enc_tkeep),
    .m_axis_enc_tuser_o (m_axis_enc_tuser),
    .m_axis_enc_tlast_o (m_axis_enc_tlast),
    .busy_o             (busy_o)
  );

endmodule
