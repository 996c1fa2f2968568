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
  localparam int unsigned OutDepth = 16;
  localparam int unsigned OutPtrWidth = $clog2(OutDepth) + 1;
  localparam logic [2:0] TbState = code_tb_state(CFG);

  typedef struct packed {
    bo_addr_t   addr;
    ext_word_t  word;
    couple_in_t couple;
  } swin_entry_t;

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

  logic                      clear;
  logic                      half_start;

  // SEQUENCER AND READ FRONT END

  logic                      bwd_pop;
  bo_addr_t                  bwd_addr;
  ext_word_t                 bwd_word;
  couple_in_t                bwd_couple;
  logic                      bwd_first;
  logic                      bwd_last;
  logic                      bwd_half;
  logic       [PosWidth-1:0] bwd_pos;
  logic                      start_rd;
  logic       [SubWidth-1:0] start_sub;
  logic                      start_edge;
  logic                      fwd_issue;
  logic                      fwd_first;
  logic                      fwd_half;
  logic       [PosWidth-1:0] fwd_pos;
  logic                      fwd_sub_end;
  logic                      fwd_window_last;
  logic                      wr_accept;

  gr_siso_seq #(
    .CFG         (CFG),
    .in_rd_req_t (in_rd_req_t),
    .in_rd_rsp_t (in_rd_rsp_t),
    .ext_rd_req_t(ext_rd_req_t),
    .ext_rd_rsp_t(ext_rd_rsp_t),
    .OutDepth    (OutDepth)
  ) u_seq (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .start_i           (start_i),
    .abort_i           (abort_i),
    .win_len_i         (cmd_i.win_len),
    .first_sub_i       (cmd_i.first_sub),
    .first_half_i      (cmd_i.first_half),
    .half_start_o      (half_start),
    .clear_o           (clear),
    .done_o            (done_o),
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
    .bwd_valid_o       (bwd_pop),
    .bwd_addr_o        (bwd_addr),
    .bwd_word_o        (bwd_word),
    .bwd_couple_o      (bwd_couple),
    .bwd_first_o       (bwd_first),
    .bwd_last_o        (bwd_last),
    .bwd_half_o        (bwd_half),
    .bwd_pos_o         (bwd_pos),
    .start_rd_o        (start_rd),
    .start_sub_o       (start_sub),
    .start_edge_o      (start_edge),
    .fwd_valid_o       (fwd_issue),
    .fwd_first_o       (fwd_first),
    .fwd_half_o        (fwd_half),
    .fwd_pos_o         (fwd_pos),
    .fwd_sub_end_o     (fwd_sub_end),
    .fwd_window_last_o (fwd_window_last),
    .wr_accept_i       (wr_accept)
  );

  // SUB-WINDOW BUFFER

  swin_entry_t swin_rd_entry;

  gr_swin_buf #(
    .entry_t(swin_entry_t)
  ) u_swin (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .clear_i   (clear),
    .wr_i      (bwd_pop),
    .wr_half_i (bwd_half),
    .wr_pos_i  (bwd_pos),
    .wr_entry_i('{addr: bwd_addr, word: bwd_word, couple: bwd_couple}),
    .rd_i      (fwd_issue),
    .rd_half_i (fwd_half),
    .rd_pos_i  (fwd_pos),
    .rd_entry_o(swin_rd_entry)
  );

  // BACKWARD BRANCH METRICS

  logic                           b1_valid_q;
  ext_word_t                      b1_word_q;
  couple_in_t                     b1_couple_q;
  logic                           b1_first_q;
  logic                           b1_last_q;
  logic                           b1_half_q;
  logic       [PosWidth-1:0]      b1_pos_q;
  gamma_t     [         3:0][3:0] b1_gamma;
  ext_val_t   [         3:1]      b1_unused_intrinsic;
  logic       [         1:0]      b1_unused_dec;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_valid_q <= 1'b0;
    end else begin
      b1_valid_q <= bwd_pop && !clear;
    end
  end

  // The stage loads every cycle, because the backward pass takes it only with b1_valid_q.
  always_ff @(posedge clk_i) begin
    b1_word_q   <= bwd_word;
    b1_couple_q <= bwd_couple;
    b1_first_q  <= bwd_first;
    b1_last_q   <= bwd_last;
    b1_half_q   <= bwd_half;
    b1_pos_q    <= bwd_pos;
  end

  gr_bmu u_bwd_bmu (
    .word_i       (b1_word_q),
    .couple_i     (b1_couple_q),
    .interleaved_i(cmd_i.interleaved),
    .swap_i       (cmd_i.interleaved && !b1_pos_q[0]),
    .zero_word_i  (cmd_i.first_half),
    .gamma_o      (b1_gamma),
    .intrinsic_o  (b1_unused_intrinsic),
    .old_dec_o    (b1_unused_dec)
  );

  // BOUNDARY STORE

  metric_vec_t       alpha_init;
  metric_vec_t       start_vector;
  logic              final_valid;
  logic              final_half;
  metric_vec_t [1:0] final_beta;
  logic              alpha_end_q;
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
    .alpha_end_i     (alpha_end_q),
    .alpha_end_beta_i(alpha),
    .alpha_end_o     (alpha_end_o),
    .beta_start_o    (beta_start_o)
  );

  // BACKWARD RECURSION

  logic                            dm_wr;
  logic                            dm_wr_half;
  logic        [PosWidth-1:0]      dm_wr_pos;
  metric_t     [         1:0][2:0] dm_wr_diff;
  logic                            dm_rd;
  logic                            dm_rd_half;
  logic        [PosWidth-1:0]      dm_rd_pos;
  metric_t     [         1:0][2:0] dm_rd_diff;
  logic                            step_valid;
  logic                            step_first;
  logic                            step_half;
  logic        [PosWidth-1:0]      step_pos;
  metric_vec_t                     step_start;
  metric_vec_t                     step_beta;

  gr_bwd_proc #(
    .CFG(CFG)
  ) u_bwd (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (clear),
    .log_map_i    (cmd_i.log_map),
    .valid_i      (b1_valid_q),
    .gamma_i      (b1_gamma),
    .first_i      (b1_first_q),
    .last_i       (b1_last_q),
    .half_i       (b1_half_q),
    .pos_i        (b1_pos_q),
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

  gr_dm_mem u_dm (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .clear_i  (clear),
    .wr_i     (dm_wr),
    .wr_half_i(dm_wr_half),
    .wr_pos_i (dm_wr_pos),
    .wr_diff_i(dm_wr_diff),
    .rd_i     (dm_rd),
    .rd_half_i(dm_rd_half),
    .rd_pos_i (dm_rd_pos),
    .rd_diff_o(dm_rd_diff)
  );

  // FORWARD BRANCH METRICS

  logic                            f1_valid_q;
  logic                            f1_first_q;
  logic                            f1_half_q;
  logic        [PosWidth-1:0]      f1_pos_q;
  logic                            f1_sub_end_q;
  logic                            f1_window_last_q;
  logic                            f2_valid_q;
  logic                            f2_first_q;
  logic                            f2_half_q;
  logic        [PosWidth-1:0]      f2_pos_q;
  logic                            f2_sub_end_q;
  logic                            f2_window_last_q;
  swin_entry_t                     f2_entry_q;
  logic                            f2_swap;
  gamma_t      [         3:0][3:0] f2_gamma;
  fwd_side_t                       f2_side;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
      f2_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= fwd_issue && !clear;
      f2_valid_q <= f1_valid_q && !clear;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fwd_issue) begin
      f1_first_q       <= fwd_first;
      f1_half_q        <= fwd_half;
      f1_pos_q         <= fwd_pos;
      f1_sub_end_q     <= fwd_sub_end;
      f1_window_last_q <= fwd_window_last;
    end
    if (f1_valid_q) begin
      f2_first_q       <= f1_first_q;
      f2_half_q        <= f1_half_q;
      f2_pos_q         <= f1_pos_q;
      f2_sub_end_q     <= f1_sub_end_q;
      f2_window_last_q <= f1_window_last_q;
      f2_entry_q       <= swin_rd_entry;
    end
  end

  assign f2_swap = cmd_i.interleaved && !f2_pos_q[0];
  assign f2_side.addr = f2_entry_q.addr;
  assign f2_side.swap = f2_swap;
  assign f2_side.sub_end = f2_sub_end_q;
  assign f2_side.window_last = f2_window_last_q;
  assign f2_side.half = f2_half_q;
  assign f2_side.pos = f2_pos_q;

  gr_bmu u_fwd_bmu (
    .word_i       (f2_entry_q.word),
    .couple_i     (f2_entry_q.couple),
    .interleaved_i(cmd_i.interleaved),
    .swap_i       (f2_swap),
    .zero_word_i  (cmd_i.first_half),
    .gamma_o      (f2_gamma),
    .intrinsic_o  (f2_side.intrinsic),
    .old_dec_o    (f2_side.old_dec)
  );

  // FORWARD RECURSION AND TRACEBACK

  logic                   f3_valid;
  metric_vec_t            f3_beta;
  metric_t     [1:0][3:0] f3_sum;
  gamma_t      [3:0][3:0] f3_gamma;
  fwd_side_t              f3_side;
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
    .valid_i     (f2_valid_q),
    .gamma_i     (f2_gamma),
    .first_i     (f2_first_q),
    .half_i      (f2_half_q),
    .pos_i       (f2_pos_q),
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

  // Alpha after the window's last couple is in the register one cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alpha_end_q <= 1'b0;
    end else begin
      alpha_end_q <= f3_valid && f3_side.window_last && !clear;
    end
  end

  // LLR AND EXTRINSIC

  logic            llr_valid;
  ext_word_t       llr_word;
  logic      [1:0] llr_dec;
  bo_addr_t        llr_addr;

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

  // WRITE QUEUE

  // The sequencer reserves a slot for every couple it issues to the forward pass, so the
  // queue never refuses the LLR unit and the pipeline needs no stall.
  typedef logic [OutPtrWidth-1:0] out_ptr_t;

  ext_wr_req_t out_q[OutDepth];
  out_ptr_t    out_wr_ptr_q;
  out_ptr_t    out_rd_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wr_ptr_q <= '0;
      out_rd_ptr_q <= '0;
    end else if (clear || half_start) begin
      out_wr_ptr_q <= '0;
      out_rd_ptr_q <= '0;
    end else begin
      if (llr_valid) out_wr_ptr_q <= out_wr_ptr_q + 1'b1;
      if (wr_accept) out_rd_ptr_q <= out_rd_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (llr_valid) out_q[out_wr_ptr_q[OutPtrWidth-2:0]] <= '{addr: llr_addr, word: llr_word};
  end

  assign ext_wr_valid_o = out_wr_ptr_q != out_rd_ptr_q;
  assign ext_wr_req_o = out_q[out_rd_ptr_q[OutPtrWidth-2:0]];
  assign wr_accept = ext_wr_valid_o && ext_wr_ready_i;

  // ASSERTIONS

`ifndef SYNTHESIS
  out_ptr_t out_level;

  assign out_level = out_wr_ptr_q - out_rd_ptr_q;

  a_win_out_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_level <= out_ptr_t'(OutDepth))
  else $error("write queue beyond %0d entries", OutDepth);

  a_win_out_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      llr_valid && !clear |-> out_level < out_ptr_t'(OutDepth) || wr_accept)
  else $error("write queue overflow");

  a_win_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ext_wr_valid_o && !ext_wr_ready_i && !clear |=> ext_wr_valid_o && $stable(
      ext_wr_req_o
  ))
  else $error("exchange write withdrawn before it was taken");

  a_win_done_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> !ext_wr_valid_o && !llr_valid)
  else $error("half done with writes pending");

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
