// Decoder core: iteration controller, SISO windows with their address generators, and memories.
module gr_ctc_core
  import gr_ctc_pkg::*;
#(
  parameter  gr_ctc_cfg_t CFG          = GR_CFG_UNIT,
  parameter  type         job_t        = gr_ctc_pkg::job_t,
  parameter  type         out_job_t    = gr_ctc_pkg::out_job_t,
  parameter  type         win_cmd_t    = gr_ctc_pkg::win_cmd_t,
  parameter  type         win_rsp_t    = gr_ctc_pkg::win_rsp_t,
  parameter  type         in_rd_req_t  = gr_ctc_pkg::in_rd_req_t,
  parameter  type         in_rd_rsp_t  = gr_ctc_pkg::in_rd_rsp_t,
  parameter  type         ext_rd_req_t = gr_ctc_pkg::ext_rd_req_t,
  parameter  type         ext_rd_rsp_t = gr_ctc_pkg::ext_rd_rsp_t,
  parameter  type         ext_wr_req_t = gr_ctc_pkg::ext_wr_req_t,
  parameter  type         dec_rd_req_t = gr_ctc_pkg::dec_rd_req_t,
  parameter  type         dec_rd_rsp_t = gr_ctc_pkg::dec_rd_rsp_t,
  localparam int unsigned Windows      = CFG.windows
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        abort_i,
  // job from the loader
  input  logic        job_valid_i,
  output logic        job_ready_o,
  input  job_t        job_i,
  // input memory
  output logic        in_rd_valid_o    [Windows],
  output in_rd_req_t  in_rd_req_o      [Windows],
  output logic        in_rd_buf_o,
  input  in_rd_rsp_t  in_rd_rsp_i      [Windows],
  output logic        in_release_o,
  output logic        in_release_buf_o,
  // output stage
  output logic        out_valid_o,
  input  logic        out_ready_i,
  output out_job_t    out_o,
  input  logic        dec_rd_valid_i,
  input  dec_rd_req_t dec_rd_req_i,
  output dec_rd_rsp_t dec_rd_rsp_o,
  input  logic        dec_release_i,
  input  logic        dec_release_buf_i,
  output logic        busy_o
);

  localparam int unsigned IndexWidth = (Windows > 1) ? $clog2(Windows) : 1;

  typedef logic [IndexWidth-1:0] index_t;

  // The core reads the decoding fields of its job record, and the output stage the rest.
  /* verilator lint_off UNUSEDSIGNAL */
  job_t                       job;
  /* verilator lint_on UNUSEDSIGNAL */
  index_t                     last_index;
  half_t                      half;
  logic                       win_start     [Windows];
  win_cmd_t                   win_cmd       [Windows];
  logic                       win_abort;
  logic                       win_done      [Windows];
  win_rsp_t                   win_rsp       [Windows];
  logic        [CrcWidth-1:0] win_crc       [Windows];
  bnd_vec_t                   alpha_end     [Windows];
  bnd_vec_t                   beta_start    [Windows];
  bnd_vec_t                   alpha_in      [Windows];
  bnd_vec_t                   beta_in       [Windows];
  logic                       bnd_load;
  logic                       bnd_dec;
  logic                       addr_valid    [Windows];
  logic                       addr_ready    [Windows];
  bo_addr_t                   addr          [Windows];
  logic                       ext_rd_valid  [Windows];
  logic                       ext_rd_ready  [Windows];
  ext_rd_req_t                ext_rd_req    [Windows];
  logic                       ext_rsp_valid [Windows];
  ext_rd_rsp_t                ext_rsp       [Windows];
  logic                       ext_wr_valid  [Windows];
  logic                       ext_wr_ready  [Windows];
  ext_wr_req_t                ext_wr_req    [Windows];
  logic                       ext_idle;
  logic                       ext_flush;
  logic                       dec_buf;
  logic                       crc_start;
  logic                       crc_valid;
  logic        [CrcWidth-1:0] crc_remainder;

  // Observation points of the interface specification, read by testbenches only. A write
  // counts in the cycle the extrinsic memory accepts it.
  /* verilator lint_off UNUSEDSIGNAL */
  half_t                      obs_half;
  logic                       obs_wr_valid  [Windows];
  bank_t                      obs_wr_bank   [Windows];
  couple_t                    obs_wr_offset [Windows];
  ext_word_t                  obs_wr_word   [Windows];
  /* verilator lint_on UNUSEDSIGNAL */

  // ITERATION CONTROL

  gr_iter_ctrl #(
    .CFG      (CFG),
    .job_t    (job_t),
    .out_job_t(out_job_t),
    .win_cmd_t(win_cmd_t),
    .win_rsp_t(win_rsp_t)
  ) u_iter_ctrl (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .abort_i          (abort_i),
    .job_valid_i      (job_valid_i),
    .job_ready_o      (job_ready_o),
    .job_i            (job_i),
    .job_o            (job),
    .half_o           (half),
    .busy_o           (busy_o),
    .win_start_o      (win_start),
    .win_cmd_o        (win_cmd),
    .win_abort_o      (win_abort),
    .win_done_i       (win_done),
    .win_rsp_i        (win_rsp),
    .bnd_load_o       (bnd_load),
    .bnd_dec_o        (bnd_dec),
    .ext_idle_i       (ext_idle),
    .ext_flush_o      (ext_flush),
    .dec_buf_o        (dec_buf),
    .crc_start_o      (crc_start),
    .crc_valid_i      (crc_valid),
    .crc_remainder_i  (crc_remainder),
    .in_release_o     (in_release_o),
    .in_release_buf_o (in_release_buf_o),
    .dec_release_i    (dec_release_i),
    .dec_release_buf_i(dec_release_buf_i),
    .out_valid_o      (out_valid_o),
    .out_ready_i      (out_ready_i),
    .out_o            (out_o)
  );

  gr_crc_combine #(
    .CFG(CFG)
  ) u_crc_combine (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .abort_i      (win_abort),
    .start_i      (crc_start),
    .crc_mode_i   (job.ctx.crc_mode),
    .win_eff_i    (job.win_eff),
    .factor_full_i(job.crc.factor_full),
    .factor_last_i(job.crc.factor_last),
    .crc_i        (win_crc),
    .valid_o      (crc_valid),
    .remainder_o  (crc_remainder)
  );

  assign in_rd_buf_o = job.in_buf;
  assign last_index  = index_t'(job.win_eff - 1'b1);

  // WINDOWS

  for (genvar w = 0; w < Windows; w++) begin : g_window
    localparam int unsigned Left = (w + Windows - 1) % Windows;
    localparam int unsigned Right = (w + 1) % Windows;

    logic last_window;

    // Window 0 takes alpha from the last window of the job, which takes beta from window 0.
    assign last_window = 32'(w) + 1 == 32'(job.win_eff);
    assign alpha_in[w] = (w == 0) ? alpha_end[last_index] : alpha_end[Left];
    assign beta_in[w]  = last_window ? beta_start[0] : beta_start[Right];
    assign win_crc[w]  = win_rsp[w].crc;

    gr_ilv_agen u_agen (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (win_start[w]),
      .abort_i      (win_abort),
      .interleaved_i(win_cmd[w].interleaved),
      .window_i     (bank_t'(w)),
      .ilv_i        (job.ilv),
      .win_len_i    (job.win_len),
      .last_len_i   (job.last_len),
      .win_eff_i    (job.win_eff),
      .first_sub_i  (job.first_sub),
      .first_last_i (job.first_last),
      .ready_i      (addr_ready[w]),
      .valid_o      (addr_valid[w]),
      .addr_o       (addr[w])
    );

    gr_siso_window #(
      .CFG         (CFG),
      .win_cmd_t   (win_cmd_t),
      .win_rsp_t   (win_rsp_t),
      .in_rd_req_t (in_rd_req_t),
      .in_rd_rsp_t (in_rd_rsp_t),
      .ext_rd_req_t(ext_rd_req_t),
      .ext_rd_rsp_t(ext_rd_rsp_t),
      .ext_wr_req_t(ext_wr_req_t)
    ) u_window (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (win_start[w]),
      .cmd_i             (win_cmd[w]),
      .abort_i           (win_abort),
      .done_o            (win_done[w]),
      .rsp_o             (win_rsp[w]),
      .alpha_end_o       (alpha_end[w]),
      .beta_start_o      (beta_start[w]),
      .bnd_load_i        (bnd_load),
      .bnd_dec_i         (bnd_dec),
      .alpha_in_i        (alpha_in[w]),
      .beta_in_i         (beta_in[w]),
      .addr_valid_i      (addr_valid[w]),
      .addr_ready_o      (addr_ready[w]),
      .addr_i            (addr[w]),
      .in_rd_valid_o     (in_rd_valid_o[w]),
      .in_rd_req_o       (in_rd_req_o[w]),
      .in_rd_rsp_i       (in_rd_rsp_i[w]),
      .ext_rd_valid_o    (ext_rd_valid[w]),
      .ext_rd_ready_i    (ext_rd_ready[w]),
      .ext_rd_req_o      (ext_rd_req[w]),
      .ext_rd_rsp_valid_i(ext_rsp_valid[w]),
      .ext_rd_rsp_i      (ext_rsp[w]),
      .ext_wr_valid_o    (ext_wr_valid[w]),
      .ext_wr_ready_i    (ext_wr_ready[w]),
      .ext_wr_req_o      (ext_wr_req[w])
    );

    assign obs_wr_valid[w]  = ext_wr_valid[w] && ext_wr_ready[w];
    assign obs_wr_bank[w]   = ext_wr_req[w].addr.bank;
    assign obs_wr_offset[w] = ext_wr_req[w].addr.offset;
    assign obs_wr_word[w]   = ext_wr_req[w].word;
  end

  assign obs_half = half;

  // EXCHANGE AND DECISION MEMORY

  gr_ext_mem #(
    .CFG         (CFG),
    .ext_rd_req_t(ext_rd_req_t),
    .ext_rd_rsp_t(ext_rd_rsp_t),
    .ext_wr_req_t(ext_wr_req_t),
    .dec_rd_req_t(dec_rd_req_t),
    .dec_rd_rsp_t(dec_rd_rsp_t)
  ) u_ext_mem (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .flush_i           (ext_flush),
    .win_eff_i         (job.win_eff),
    .dec_buf_i         (dec_buf),
    .idle_o            (ext_idle),
    .ext_rd_valid_i    (ext_rd_valid),
    .ext_rd_ready_o    (ext_rd_ready),
    .ext_rd_req_i      (ext_rd_req),
    .ext_rd_rsp_valid_o(ext_rsp_valid),
    .ext_rd_rsp_o      (ext_rsp),
    .ext_wr_valid_i    (ext_wr_valid),
    .ext_wr_ready_o    (ext_wr_ready),
    .ext_wr_req_i      (ext_wr_req),
    .dec_rd_valid_i    (dec_rd_valid_i),
    .dec_rd_req_i      (dec_rd_req_i),
    .dec_rd_rsp_o      (dec_rd_rsp_o)
  );

  // ASSERTIONS

`ifndef SYNTHESIS
  for (genvar w = 0; w < Windows; w++) begin : g_idle_assert
    a_inactive_window_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(w) >= 32'(job.win_eff) && busy_o
        |-> !win_start[w] && !ext_rd_valid[w] && !ext_wr_valid[w] && !in_rd_valid_o[w]);
  end

  a_barrier_after_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bnd_load |-> ext_idle);
`endif

endmodule
