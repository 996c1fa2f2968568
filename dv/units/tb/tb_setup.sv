// Test top of the job setup with a build configuration from integer parameters.
module tb_setup
  import gr_ctc_pkg::*;
#(
  parameter int unsigned WINDOWS     = 8,
  parameter bit          HAS_ENCODER = 1'b1
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            abort_i,
  input  logic                            ctx_valid_i,
  output logic                            ctx_ready_o,
  input  len_t                            n_i,
  input  couple_t                         p0_i,
  input  couple_t                         p1_i,
  input  couple_t                         p2_i,
  input  couple_t                         p3_i,
  input  logic       [     MaskWidth-1:0] mask_i,
  input  logic       [  MaskLenWidth-1:0] mask_len_i,
  input  logic       [     IterWidth-1:0] iterations_i,
  input  logic       [    ScaleWidth-1:0] scale_i,
  input  win_count_t                      windows_i,
  input  logic                            log_map_i,
  input  logic       [               1:0] crc_mode_i,
  input  logic                            early_stop_i,
  input  logic                            reencode_i,
  input  tag_t                            tag_i,
  input  seq_t                            seq_i,
  input  logic                            ctx_aborted_i,
  output ctx_t                            ctx_o,               // context as pushed
  output logic                            job_valid_o,
  input  logic                            job_ready_i,
  output ctx_t                            job_ctx_o,
  output seq_t                            job_seq_o,
  output logic                            job_config_error_o,
  output logic                            job_aborted_o,
  output logic                            job_other_flags_o,
  output logic                            job_empty_o,
  output logic                            job_in_buf_o,
  output len_t                            win_len_o,
  output len_t                            last_len_o,
  output win_count_t                      win_eff_o,
  output logic       [   SubWinWidth-1:0] first_sub_o,
  output logic       [   SubWinWidth-1:0] first_last_o,
  output logic       [SoftCountWidth-1:0] soft_count_o,
  output bank_t      [    MaxWindows-1:0] win_start_bank_o,
  output couple_t    [    MaxWindows-1:0] win_start_offset_o,
  output bank_t      [               3:0] q_offset_bank_o,
  output couple_t    [               3:0] q_offset_offset_o,
  output bank_t                           step_down_bank_o,
  output couple_t                         step_down_offset_o,
  output bank_t                           step_sub_bank_o,
  output couple_t                         step_sub_offset_o,
  output logic       [      CrcWidth-1:0] crc_full_o,
  output logic       [      CrcWidth-1:0] crc_last_o,
  output logic                            tag_release_o,
  output tag_t                            tag_release_tag_o
);

  localparam gr_ctc_cfg_t CFG = '{
      windows: WINDOWS,
      n_max: GR_CFG_PAYLOAD.n_max,
      code_fb: GR_CFG_PAYLOAD.code_fb,
      code_b: GR_CFG_PAYLOAD.code_b,
      code_y: GR_CFG_PAYLOAD.code_y,
      code_w: GR_CFG_PAYLOAD.code_w,
      has_encoder: HAS_ENCODER,
      has_dma: !HAS_ENCODER,
      ctx_depth: GR_CFG_PAYLOAD.ctx_depth,
      status_depth: GR_CFG_PAYLOAD.status_depth
  };

  job_t job;

  always_comb begin
    ctx_o            = '0;
    ctx_o.n          = n_i;
    ctx_o.p0         = p0_i;
    ctx_o.p1         = p1_i;
    ctx_o.p2         = p2_i;
    ctx_o.p3         = p3_i;
    ctx_o.mask       = mask_i;
    ctx_o.mask_len   = mask_len_i;
    ctx_o.iterations = iterations_i;
    ctx_o.scale      = scale_i;
    ctx_o.windows    = windows_i;
    ctx_o.log_map    = log_map_i;
    ctx_o.crc_mode   = crc_mode_i;
    ctx_o.early_stop = early_stop_i;
    ctx_o.reencode   = reencode_i;
    ctx_o.tag        = tag_i;
  end

  gr_job_setup #(
    .CFG(CFG)
  ) u_setup (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .abort_i          (abort_i),
    .ctx_valid_i      (ctx_valid_i),
    .ctx_ready_o      (ctx_ready_o),
    .ctx_i            (ctx_o),
    .seq_i            (seq_i),
    .ctx_aborted_i    (ctx_aborted_i),
    .job_valid_o      (job_valid_o),
    .job_ready_i      (job_ready_i),
    .job_o            (job),
    .tag_release_o    (tag_release_o),
    .tag_release_tag_o(tag_release_tag_o)
  );

  assign job_ctx_o = job.ctx;
  assign job_seq_o = job.seq;
  assign job_config_error_o = job.flags.config_error;
  assign job_aborted_o = job.flags.aborted;
  assign job_other_flags_o = job.flags.input_short || job.flags.input_long
                           || job.flags.input_missing || job.flags.read_error
                           || job.flags.write_error;
  assign job_empty_o = job.empty;
  assign job_in_buf_o = job.in_buf;
  assign win_len_o = job.win_len;
  assign last_len_o = job.last_len;
  assign win_eff_o = job.win_eff;
  assign first_sub_o = job.first_sub;
  assign first_last_o = job.first_last;
  assign soft_count_o = job.soft_count;
  assign step_down_bank_o = job.ilv.step_down.bank;
  assign step_down_offset_o = job.ilv.step_down.offset;
  assign step_sub_bank_o = job.ilv.step_sub.bank;
  assign step_sub_offset_o = job.ilv.step_sub.offset;
  assign crc_full_o = job.crc.factor_full;
  assign crc_last_o = job.crc.factor_last;

  always_comb begin
    for (int unsigned w = 0; w < MaxWindows; w++) begin
      win_start_bank_o[w]   = job.ilv.win_start[w].bank;
      win_start_offset_o[w] = job.ilv.win_start[w].offset;
    end
    for (int unsigned r = 0; r < 4; r++) begin
      q_offset_bank_o[r]   = job.ilv.q_offset[r].bank;
      q_offset_offset_o[r] = job.ilv.q_offset[r].offset;
    end
  end

endmodule
