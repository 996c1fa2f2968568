// One SISO window: backward pass, forward pass with traceback, and LLR unit.
module gr_siso_window
  import gr_ctc_pkg::*;
#(
  parameter gr_ctc_cfg_t CFG          = GR_CFG_UNIT,
  parameter type         win_cmd_t    = gr_ctc_pkg::win_cmd_t,
  parameter type         win_rsp_t    = gr_ctc_pkg::win_rsp_t,
  parameter type         in_rd_req_t  = gr_ctc_pkg::in_rd_req_t,
  parameter type         in_rd_rsp_t  = gr_ctc_pkg::in_rd_rsp_t,
  parameter type         ext_rd_req_t = gr_ctc_pkg::ext_rd_req_t,
  parameter type         ext_rd_rsp_t = gr_ctc_pkg::ext_rd_rsp_t,
  parameter type         ext_wr_req_t = gr_ctc_pkg::ext_wr_req_t
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  // half control
  input  logic        start_i,
  input  win_cmd_t    cmd_i,
  input  logic        abort_i,
  output logic        done_o,
  output win_rsp_t    rsp_o,
  // boundary exchange
  output bnd_vec_t    alpha_end_o,
  output bnd_vec_t    beta_start_o,
  input  logic        bnd_load_i,
  input  logic        bnd_dec_i,
  input  bnd_vec_t    alpha_in_i,
  input  bnd_vec_t    beta_in_i,
  // address stream
  input  logic        addr_valid_i,
  output logic        addr_ready_o,
  input  bo_addr_t    addr_i,
  // input memory
  output logic        in_rd_valid_o,
  output in_rd_req_t  in_rd_req_o,
  input  in_rd_rsp_t  in_rd_rsp_i,
  // exchange memory
  output logic        ext_rd_valid_o,
  input  logic        ext_rd_ready_i,
  output ext_rd_req_t ext_rd_req_o,
  input  logic        ext_rd_rsp_valid_i,
  input  ext_rd_rsp_t ext_rd_rsp_i,
  output logic        ext_wr_valid_o,
  input  logic        ext_wr_ready_i,
  output ext_wr_req_t ext_wr_req_o
);

  localparam int unsigned PosWidth = $clog2(SubWinLen);
  localparam int unsigned MaxSubWindows = (CFG.n_max / CFG.windows + SubWinLen - 1) / SubWinLen;
  localparam int unsigned SubWidth = (MaxSubWindows > 1) ? $clog2(MaxSubWindows) : 1;
  localparam logic [2:0] TbState = code_tb_state(CFG);

  typedef struct packed {
    bo_addr_t            addr;
    ext_val_t [3:1]      intrinsic;
    logic [1:0]          old_dec;
    logic                swap;
    logic                sub_end;      // last couple of its sub-window
    logic                window_last;
    logic                half;
    logic [PosWidth-1:0] pos;
  } fwd_side_t;

  // SEQUENCER AND BUFFERS

  logic                          clear;
  logic                          half_start;
  logic                          b1_valid;
  gamma_t    [         3:0][3:0] b1_gamma;
  logic                          b1_first;
  logic                          b1_last;
  logic                          b1_half;
  logic      [PosWidth-1:0]      b1_pos;
  logic                          start_rd;
  logic      [SubWidth-1:0]      start_sub;
  logic                          start_edge;
  logic                          dm_wr;
  logic                          dm_wr_half;
  logic      [PosWidth-1:0]      dm_wr_pos;
  metric_t   [         1:0][2:0] dm_wr_diff;
  logic                          dm_rd;
  logic                          dm_rd_half;
  logic      [PosWidth-1:0]      dm_rd_pos;
  metric_t   [         1:0][2:0] dm_rd_diff;
  logic                          f2_valid;
  gamma_t    [         3:0][3:0] f2_gamma;
  logic                          f2_first;
  fwd_side_t                     f2_side;
  logic                          f3_valid;
  fwd_side_t                     f3_side;
  logic                          alpha_end;
  logic                          llr_valid;
  ext_word_t                     llr_word;
  bo_addr_t                      llr_addr;

  gr_siso_ctrl #(
    .CFG         (CFG),
    .in_rd_req_t (in_rd_req_t),
    .in_rd_rsp_t (in_rd_rsp_t),
    .ext_rd_req_t(ext_rd_req_t),
    .ext_rd_rsp_t(ext_rd_rsp_t),
    .ext_wr_req_t(ext_wr_req_t)
  ) u_ctrl (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .start_i           (start_i),
    .win_len_i         (cmd_i.win_len),
    .first_sub_i       (cmd_i.first_sub),
    .first_half_i      (cmd_i.first_half),
    .interleaved_i     (cmd_i.interleaved),
    .abort_i           (abort_i),
    .done_o            (done_o),
    .half_start_o      (half_start),
    .clear_o           (clear),
    .addr_valid_i      (addr_valid_i),
    .addr_ready_o      (addr_ready_o),
    .addr_i            (addr_i),
    .in_rd_valid_o     (in_rd_valid_o),
    .in_rd_req_o       (in_rd_req_o),
    .in_rd_rsp_i       (in_rd_rsp_i),
    .ext_rd_valid_o    (ext_rd_valid_o),
    .ext_rd_ready_i    (ext_rd_ready_i),
    .ext_rd_req_o      (ext_rd_req_o),
    .ext_rd_rsp_valid_i(ext_rd_rsp_valid_i),
    .ext_rd_rsp_i      (ext_rd_rsp_i),
    .ext_wr_valid_o    (ext_wr_valid_o),
    .ext_wr_ready_i    (ext_wr_ready_i),
    .ext_wr_req_o      (ext_wr_req_o),
    .b1_valid_o        (b1_valid),
    .b1_gamma_o        (b1_gamma),
    .b1_first_o        (b1_first),
    .b1_last_o         (b1_last),
    .b1_half_o         (b1_half),
    .b1_pos_o          (b1_pos),
    .start_rd_o        (start_rd),
    .start_sub_o       (start_sub),
    .start_edge_o      (start_edge),
    .dm_wr_i           (dm_wr),
    .dm_wr_half_i      (dm_wr_half),
    .dm_wr_pos_i       (dm_wr_pos),
    .dm_wr_diff_i      (dm_wr_diff),
    .dm_rd_i           (dm_rd),
    .dm_rd_half_i      (dm_rd_half),
    .dm_rd_pos_i       (dm_rd_pos),
    .dm_rd_diff_o      (dm_rd_diff),
    .f2_valid_o        (f2_valid),
    .f2_gamma_o        (f2_gamma),
    .f2_first_o        (f2_first),
    .f2_half_o         (f2_side.half),
    .f2_pos_o          (f2_side.pos),
    .f2_sub_end_o      (f2_side.sub_end),
    .f2_window_last_o  (f2_side.window_last),
    .f2_addr_o         (f2_side.addr),
    .f2_intrinsic_o    (f2_side.intrinsic),
    .f2_old_dec_o      (f2_side.old_dec),
    .f2_swap_o         (f2_side.swap),
    .f3_valid_i        (f3_valid),
    .f3_window_last_i  (f3_side.window_last),
    .alpha_end_o       (alpha_end),
    .llr_valid_i       (llr_valid),
    .llr_word_i        (llr_word),
    .llr_addr_i        (llr_addr)
  );

  // BOUNDARY STORE

  metric_vec_t       alpha_init;
  metric_vec_t       start_vector;
  logic              final_valid;
  logic              final_half;
  metric_vec_t [1:0] final_beta;
  metric_vec_t       alpha;

  gr_bnd_store #(
    .CFG(CFG)
  ) u_bnd (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .bnd_load_i      (bnd_load_i),
    .bnd_dec_i       (bnd_dec_i),
    .alpha_in_i      (alpha_in_i),
    .beta_in_i       (beta_in_i),
    .start_i         (half_start),
    .decoder_i       (cmd_i.interleaved),
    .first_iter_i    (cmd_i.first_iter),
    .alpha_init_o    (alpha_init),
    .start_rd_i      (start_rd),
    .start_sub_i     (start_sub),
    .start_edge_i    (start_edge),
    .start_o         (start_vector),
    .save_i          (final_valid),
    .save_beta_i     (final_beta[final_half]),
    .alpha_end_i     (alpha_end),
    .alpha_end_beta_i(alpha),
    .alpha_end_o     (alpha_end_o),
    .beta_start_o    (beta_start_o)
  );

  // BACKWARD RECURSION

  logic                       step_valid;
  logic                       step_first;
  logic                       step_half;
  logic        [PosWidth-1:0] step_pos;
  metric_vec_t                step_start;
  metric_vec_t                step_beta;

  gr_bwd_proc #(
    .CFG(CFG)
  ) u_bwd (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (clear),
    .log_map_i    (cmd_i.log_map),
    .valid_i      (b1_valid),
    .gamma_i      (b1_gamma),
    .first_i      (b1_first),
    .last_i       (b1_last),
    .half_i       (b1_half),
    .pos_i        (b1_pos),
    .start_i      (start_vector),
    .dm_wr_o      (dm_wr),
    .dm_half_o    (dm_wr_half),
    .dm_pos_o     (dm_wr_pos),
    .dm_diff_o    (dm_wr_diff),
    .step_valid_o (step_valid),
    .step_first_o (step_first),
    .step_half_o  (step_half),
    .step_pos_o   (step_pos),
    .step_start_o (step_start),
    .step_beta_o  (step_beta),
    .final_valid_o(final_valid),
    .final_half_o (final_half),
    .final_beta_o (final_beta)
  );

  // FORWARD RECURSION AND TRACEBACK

  metric_vec_t            f3_beta;
  metric_t     [1:0][3:0] f3_sum;
  gamma_t      [3:0][3:0] f3_gamma;
  metric_t     [1:0][1:0] tb_start;

  for (genvar half = 0; half < 2; half++) begin : g_tb_start
    assign tb_start[half] = {final_beta[half][TbState], final_beta[half][0]};
  end

  gr_fwd_proc #(
    .CFG   (CFG),
    .side_t(fwd_side_t)
  ) u_fwd (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clear_i     (clear),
    .log_map_i   (cmd_i.log_map),
    .alpha_load_i(half_start),
    .alpha_init_i(alpha_init),
    .valid_i     (f2_valid),
    .gamma_i     (f2_gamma),
    .first_i     (f2_first),
    .half_i      (f2_side.half),
    .pos_i       (f2_side.pos),
    .side_i      (f2_side),
    .start_beta_i(tb_start),
    .dm_rd_o     (dm_rd),
    .dm_half_o   (dm_rd_half),
    .dm_pos_o    (dm_rd_pos),
    .dm_diff_i   (dm_rd_diff),
    .valid_o     (f3_valid),
    .alpha_o     (alpha),
    .beta_o      (f3_beta),
    .sum_o       (f3_sum),
    .gamma_o     (f3_gamma),
    .side_o      (f3_side)
  );

  // LLR AND EXTRINSIC

  logic [1:0] llr_dec;

  gr_llr #(
    .CFG   (CFG),
    .info_t(bo_addr_t)
  ) u_llr (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .clear_i        (clear),
    .start_i        (half_start),
    .log_map_i      (cmd_i.log_map),
    .scale_i        (cmd_i.scale),
    .crc_mode_i     (cmd_i.crc_mode),
    .crc_init_ones_i(cmd_i.crc_init_ones),
    .crc_enable_i   (!cmd_i.interleaved),
    .valid_i        (f3_valid),
    .alpha_i        (alpha),
    .beta_i         (f3_beta),
    .sum_i          (f3_sum),
    .gamma_i        (f3_gamma),
    .intrinsic_i    (f3_side.intrinsic),
    .old_dec_i      (f3_side.old_dec),
    .swap_i         (f3_side.swap),
    .info_i         (f3_side.addr),
    .valid_o        (llr_valid),
    .word_o         (llr_word),
    .dec_o          (llr_dec),
    .info_o         (llr_addr),
    .mismatch_o     (rsp_o.mismatch),
    .crc_o          (rsp_o.crc)
  );

  // ASSERTIONS

`ifndef SYNTHESIS
  a_win_decision_in_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) llr_valid |-> llr_dec == llr_word.dec)
  else $error("decision differs from the word written");

  // TRACEBACK INVARIANT

  // The backward pass leaves every beta of a sub-window in a shadow copy. Each beta rebuilt by
  // the traceback must equal it bit for bit, and the last one must equal the vector the
  // backward recursion started from.
  metric_vec_t shadow_beta_q [2] [SubWinLen];
  metric_vec_t shadow_start_q[2];
  metric_vec_t tb_expected;

  always_ff @(posedge clk_i) begin
    if (step_valid) begin
      shadow_beta_q[step_half][step_pos] <= step_beta;
      if (step_first) shadow_start_q[step_half] <= step_start;
    end
  end

  assign tb_expected = f3_side.sub_end ? shadow_start_q[f3_side.half]
                                       : shadow_beta_q[f3_side.half][f3_side.pos+1'b1];

  a_win_traceback_invariant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f3_valid |-> f3_beta == tb_expected)
  else
    $error(
        "traceback beta differs from the backward recursion at half %0d position %0d",
        f3_side.half,
        f3_side.pos
    );
`endif

endmodule
