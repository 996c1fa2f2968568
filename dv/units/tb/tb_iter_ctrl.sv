// Test top of the iteration controller and the CRC fold with flattened job and window ports.
module tb_iter_ctrl
  import gr_ctc_pkg::*;
#(
  parameter int unsigned WINDOWS = 4
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic                           abort_i,
  // job fields
  input  logic                           job_valid_i,
  output logic                           job_ready_o,
  input  logic                           job_empty_i,
  input  logic                           job_in_buf_i,
  input  logic [           SeqWidth-1:0] job_seq_i,
  input  logic [          IterWidth-1:0] job_iterations_i,
  input  logic                           job_early_stop_i,
  input  logic [                    1:0] job_crc_mode_i,
  input  logic                           job_log_map_i,
  input  logic [         ScaleWidth-1:0] job_scale_i,
  input  logic [      WinCountWidth-1:0] job_win_eff_i,
  input  logic [           LenWidth-1:0] job_win_len_i,
  input  logic [           LenWidth-1:0] job_last_len_i,
  input  logic [        SubWinWidth-1:0] job_first_sub_i,
  input  logic [        SubWinWidth-1:0] job_first_last_i,
  input  logic [           CrcWidth-1:0] job_factor_full_i,
  input  logic [           CrcWidth-1:0] job_factor_last_i,
  // windows
  output logic [            WINDOWS-1:0] win_start_o,
  output logic [            WINDOWS-1:0] win_interleaved_o,
  output logic [            WINDOWS-1:0] win_first_half_o,
  output logic [            WINDOWS-1:0] win_first_iter_o,
  output logic [            WINDOWS-1:0] win_log_map_o,
  output logic [            WINDOWS-1:0] win_crc_init_ones_o,
  output logic [ WINDOWS*ScaleWidth-1:0] win_scale_o,
  output logic [          WINDOWS*2-1:0] win_crc_mode_o,
  output logic [   WINDOWS*LenWidth-1:0] win_len_o,
  output logic [WINDOWS*SubWinWidth-1:0] win_first_sub_o,
  output logic                           win_abort_o,
  input  logic [            WINDOWS-1:0] win_done_i,
  input  logic [            WINDOWS-1:0] win_mismatch_i,
  input  logic [   WINDOWS*CrcWidth-1:0] win_crc_i,
  output logic                           bnd_load_o,
  output logic                           bnd_dec_o,
  output logic [          HalfWidth-1:0] half_o,
  output logic                           busy_o,
  // memories and buffers
  input  logic                           ext_idle_i,
  output logic                           ext_flush_o,
  output logic                           dec_buf_o,
  output logic                           in_release_o,
  output logic                           in_release_buf_o,
  input  logic                           dec_release_i,
  input  logic                           dec_release_buf_i,
  // output stage
  output logic                           out_valid_o,
  input  logic                           out_ready_i,
  output logic                           out_empty_o,
  output logic                           out_aborted_o,
  output logic [           SeqWidth-1:0] out_seq_o,
  output logic                           out_dec_buf_o,
  output logic [          HalfWidth-1:0] out_halves_o,
  output logic                           out_early_stop_o
);

  function automatic gr_ctc_cfg_t make_cfg();
    gr_ctc_cfg_t cfg;
    cfg = GR_CFG_PAYLOAD;
    cfg.windows = WINDOWS;
    return cfg;
  endfunction

  localparam gr_ctc_cfg_t Cfg = make_cfg();

  job_t                    job_in;
  job_t                    job;
  out_job_t                out_job;
  logic                    win_start     [WINDOWS];
  win_cmd_t                win_cmd       [WINDOWS];
  logic                    win_done      [WINDOWS];
  win_rsp_t                win_rsp       [WINDOWS];
  logic     [CrcWidth-1:0] win_crc       [WINDOWS];
  logic                    crc_start;
  logic                    crc_valid;
  logic     [CrcWidth-1:0] crc_remainder;

  always_comb begin
    job_in                 = '0;
    job_in.empty           = job_empty_i;
    job_in.in_buf          = job_in_buf_i;
    job_in.seq             = job_seq_i;
    job_in.ctx.iterations  = job_iterations_i;
    job_in.ctx.early_stop  = job_early_stop_i;
    job_in.ctx.crc_mode    = job_crc_mode_i;
    job_in.ctx.log_map     = job_log_map_i;
    job_in.ctx.scale       = job_scale_i;
    job_in.win_eff         = job_win_eff_i;
    job_in.win_len         = job_win_len_i;
    job_in.last_len        = job_last_len_i;
    job_in.first_sub       = job_first_sub_i;
    job_in.first_last      = job_first_last_i;
    job_in.crc.factor_full = job_factor_full_i;
    job_in.crc.factor_last = job_factor_last_i;
  end

  for (genvar w = 0; w < WINDOWS; w++) begin : g_window
    assign win_start_o[w] = win_start[w];
    assign win_interleaved_o[w] = win_cmd[w].interleaved;
    assign win_first_half_o[w] = win_cmd[w].first_half;
    assign win_first_iter_o[w] = win_cmd[w].first_iter;
    assign win_log_map_o[w] = win_cmd[w].log_map;
    assign win_crc_init_ones_o[w] = win_cmd[w].crc_init_ones;
    assign win_scale_o[w*ScaleWidth+:ScaleWidth] = win_cmd[w].scale;
    assign win_crc_mode_o[w*2+:2] = win_cmd[w].crc_mode;
    assign win_len_o[w*LenWidth+:LenWidth] = win_cmd[w].win_len;
    assign win_first_sub_o[w*SubWinWidth+:SubWinWidth] = win_cmd[w].first_sub;
    assign win_done[w] = win_done_i[w];
    assign win_rsp[w] = '{mismatch: win_mismatch_i[w], crc: win_crc_i[w*CrcWidth+:CrcWidth]};
    assign win_crc[w] = win_rsp[w].crc;
  end

  assign out_empty_o = out_job.job.empty;
  assign out_aborted_o = out_job.job.flags.aborted;
  assign out_seq_o = out_job.job.seq;
  assign out_dec_buf_o = out_job.dec_buf;
  assign out_halves_o = out_job.halves;
  assign out_early_stop_o = out_job.early_stop;

  gr_iter_ctrl #(
    .CFG(Cfg)
  ) u_iter_ctrl (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .abort_i          (abort_i),
    .job_valid_i      (job_valid_i),
    .job_ready_o      (job_ready_o),
    .job_i            (job_in),
    .job_o            (job),
    .half_o           (half_o),
    .busy_o           (busy_o),
    .win_start_o      (win_start),
    .win_cmd_o        (win_cmd),
    .win_abort_o      (win_abort_o),
    .win_done_i       (win_done),
    .win_rsp_i        (win_rsp),
    .bnd_load_o       (bnd_load_o),
    .bnd_dec_o        (bnd_dec_o),
    .ext_idle_i       (ext_idle_i),
    .ext_flush_o      (ext_flush_o),
    .dec_buf_o        (dec_buf_o),
    .crc_start_o      (crc_start),
    .crc_valid_i      (crc_valid),
    .crc_remainder_i  (crc_remainder),
    .in_release_o     (in_release_o),
    .in_release_buf_o (in_release_buf_o),
    .dec_release_i    (dec_release_i),
    .dec_release_buf_i(dec_release_buf_i),
    .out_valid_o      (out_valid_o),
    .out_ready_i      (out_ready_i),
    .out_o            (out_job)
  );

  gr_crc_combine #(
    .CFG(Cfg)
  ) u_crc_combine (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .abort_i      (win_abort_o),
    .start_i      (crc_start),
    .crc_mode_i   (job.ctx.crc_mode),
    .win_eff_i    (job.win_eff),
    .factor_full_i(job.crc.factor_full),
    .factor_last_i(job.crc.factor_last),
    .crc_i        (win_crc),
    .valid_o      (crc_valid),
    .remainder_o  (crc_remainder)
  );

endmodule
