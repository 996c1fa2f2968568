// Sequencer, buffers and branch-metric stages of one SISO window.
module gr_siso_ctrl
  import gr_ctc_pkg::*;
#(
  parameter gr_ctc_cfg_t CFG = GR_CFG_UNIT,
  parameter type in_rd_req_t = gr_ctc_pkg::in_rd_req_t,
  parameter type in_rd_rsp_t = gr_ctc_pkg::in_rd_rsp_t,
  parameter type ext_rd_req_t = gr_ctc_pkg::ext_rd_req_t,
  parameter type ext_rd_rsp_t = gr_ctc_pkg::ext_rd_rsp_t,
  parameter type ext_wr_req_t = gr_ctc_pkg::ext_wr_req_t,
  localparam int unsigned PosWidth = $clog2(SubWinLen),
  localparam int unsigned MaxSubWindows = (CFG.n_max / CFG.windows + SubWinLen - 1) / SubWinLen,
  localparam int unsigned SubWidth = (MaxSubWindows > 1) ? $clog2(MaxSubWindows) : 1
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  // half control
  input  logic                               start_i,
  input  len_t                               win_len_i,
  input  logic        [SubWinWidth-1:0]      first_sub_i,
  input  logic                               first_half_i,        // exchange words read as zero
  input  logic                               interleaved_i,
  input  logic                               abort_i,
  output logic                               done_o,
  output logic                               half_start_o,        // start taken
  output logic                               clear_o,             // abort taken
  // address stream
  input  logic                               addr_valid_i,
  output logic                               addr_ready_o,
  input  bo_addr_t                           addr_i,
  // input memory
  output logic                               in_rd_valid_o,
  output in_rd_req_t                         in_rd_req_o,
  input  in_rd_rsp_t                         in_rd_rsp_i,
  // exchange memory
  output logic                               ext_rd_valid_o,
  input  logic                               ext_rd_ready_i,
  output ext_rd_req_t                        ext_rd_req_o,
  input  logic                               ext_rd_rsp_valid_i,
  input  ext_rd_rsp_t                        ext_rd_rsp_i,
  output logic                               ext_wr_valid_o,
  input  logic                               ext_wr_ready_i,
  output ext_wr_req_t                        ext_wr_req_o,
  // couple for the backward recursion
  output logic                               b1_valid_o,
  output gamma_t      [            3:0][3:0] b1_gamma_o,
  output logic                               b1_first_o,          // last couple of its sub-window
  output logic                               b1_last_o,           // first couple of its sub-window
  output logic                               b1_half_o,
  output logic        [   PosWidth-1:0]      b1_pos_o,
  // starting vector of a backward sub-window
  output logic                               start_rd_o,
  output logic        [   SubWidth-1:0]      start_sub_o,
  output logic                               start_edge_o,
  // difference metrics
  input  logic                               dm_wr_i,
  input  logic                               dm_wr_half_i,
  input  logic        [   PosWidth-1:0]      dm_wr_pos_i,
  input  metric_t     [            1:0][2:0] dm_wr_diff_i,
  input  logic                               dm_rd_i,
  input  logic                               dm_rd_half_i,
  input  logic        [   PosWidth-1:0]      dm_rd_pos_i,
  output metric_t     [            1:0][2:0] dm_rd_diff_o,        // one cycle after dm_rd_i
  // couple for the forward recursion
  output logic                               f2_valid_o,
  output gamma_t      [            3:0][3:0] f2_gamma_o,
  output logic                               f2_first_o,          // first couple of its sub-window
  output logic                               f2_half_o,
  output logic        [   PosWidth-1:0]      f2_pos_o,
  output logic                               f2_sub_end_o,        // last couple of its sub-window
  output logic                               f2_window_last_o,
  output bo_addr_t                           f2_addr_o,
  output ext_val_t    [            3:1]      f2_intrinsic_o,
  output logic        [            1:0]      f2_old_dec_o,
  output logic                               f2_swap_o,
  // couple leaving the forward recursion
  input  logic                               f3_valid_i,
  input  logic                               f3_window_last_i,
  output logic                               alpha_end_o,         // alpha of the window's end taken
  // exchange words from the LLR unit
  input  logic                               llr_valid_i,
  input  ext_word_t                          llr_word_i,
  input  bo_addr_t                           llr_addr_i
);

  localparam int unsigned OutDepth = 16;
  localparam int unsigned OutPtrWidth = $clog2(OutDepth) + 1;

  typedef struct packed {
    bo_addr_t   addr;
    ext_word_t  word;
    couple_in_t couple;
  } swin_entry_t;

  // SEQUENCER AND READ FRONT END

  logic                      clear;
  logic                      wr_accept;
  logic                      bwd_pop;
  bo_addr_t                  bwd_addr;
  ext_word_t                 bwd_word;
  couple_in_t                bwd_couple;
  logic                      bwd_first;
  logic                      bwd_last;
  logic                      bwd_half;
  logic       [PosWidth-1:0] bwd_pos;
  logic                      fwd_issue;
  logic                      fwd_first;
  logic                      fwd_half;
  logic       [PosWidth-1:0] fwd_pos;
  logic                      fwd_sub_end;
  logic                      fwd_window_last;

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
    .win_len_i         (win_len_i),
    .first_sub_i       (first_sub_i),
    .first_half_i      (first_half_i),
    .half_start_o      (half_start_o),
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
    .start_rd_o        (start_rd_o),
    .start_sub_o       (start_sub_o),
    .start_edge_o      (start_edge_o),
    .fwd_valid_o       (fwd_issue),
    .fwd_first_o       (fwd_first),
    .fwd_half_o        (fwd_half),
    .fwd_pos_o         (fwd_pos),
    .fwd_sub_end_o     (fwd_sub_end),
    .fwd_window_last_o (fwd_window_last),
    .wr_accept_i       (wr_accept)
  );

  assign clear_o = clear;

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

  // HALF COMMAND

  // Both branch metric units take the half's mode from flops loaded when the start is taken, so
  // no path runs from the command inputs through the units to the gamma outputs.
  logic interleaved_q;
  logic first_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interleaved_q <= 1'b0;
      first_half_q  <= 1'b0;
    end else if (half_start_o) begin
      interleaved_q <= interleaved_i;
      first_half_q  <= first_half_i;
    end
  end

  // BACKWARD BRANCH METRICS

  logic                      b1_valid_q;
  ext_word_t                 b1_word_q;
  couple_in_t                b1_couple_q;
  logic                      b1_first_q;
  logic                      b1_last_q;
  logic                      b1_half_q;
  logic       [PosWidth-1:0] b1_pos_q;
  ext_val_t   [         3:1] b1_unused_intrinsic;
  logic       [         1:0] b1_unused_dec;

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
    .interleaved_i(interleaved_q),
    .swap_i       (interleaved_q && !b1_pos_q[0]),
    .zero_word_i  (first_half_q),
    .gamma_o      (b1_gamma_o),
    .intrinsic_o  (b1_unused_intrinsic),
    .old_dec_o    (b1_unused_dec)
  );

  assign b1_valid_o = b1_valid_q;
  assign b1_first_o = b1_first_q;
  assign b1_last_o  = b1_last_q;
  assign b1_half_o  = b1_half_q;
  assign b1_pos_o   = b1_pos_q;

  // DIFFERENCE-METRIC MEMORY

  gr_dm_mem u_dm (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .clear_i  (clear),
    .wr_i     (dm_wr_i),
    .wr_half_i(dm_wr_half_i),
    .wr_pos_i (dm_wr_pos_i),
    .wr_diff_i(dm_wr_diff_i),
    .rd_i     (dm_rd_i),
    .rd_half_i(dm_rd_half_i),
    .rd_pos_i (dm_rd_pos_i),
    .rd_diff_o(dm_rd_diff_o)
  );

  // FORWARD BRANCH METRICS

  logic                       f1_valid_q;
  logic                       f1_first_q;
  logic                       f1_half_q;
  logic        [PosWidth-1:0] f1_pos_q;
  logic                       f1_sub_end_q;
  logic                       f1_window_last_q;
  logic                       f2_valid_q;
  logic                       f2_first_q;
  logic                       f2_half_q;
  logic        [PosWidth-1:0] f2_pos_q;
  logic                       f2_sub_end_q;
  logic                       f2_window_last_q;
  swin_entry_t                f2_entry_q;
  logic                       f2_swap;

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

  assign f2_swap = interleaved_q && !f2_pos_q[0];

  gr_bmu u_fwd_bmu (
    .word_i       (f2_entry_q.word),
    .couple_i     (f2_entry_q.couple),
    .interleaved_i(interleaved_q),
    .swap_i       (f2_swap),
    .zero_word_i  (first_half_q),
    .gamma_o      (f2_gamma_o),
    .intrinsic_o  (f2_intrinsic_o),
    .old_dec_o    (f2_old_dec_o)
  );

  assign f2_valid_o       = f2_valid_q;
  assign f2_first_o       = f2_first_q;
  assign f2_half_o        = f2_half_q;
  assign f2_pos_o         = f2_pos_q;
  assign f2_sub_end_o     = f2_sub_end_q;
  assign f2_window_last_o = f2_window_last_q;
  assign f2_addr_o        = f2_entry_q.addr;
  assign f2_swap_o        = f2_swap;

  // WINDOW END

  logic alpha_end_q;

  // Alpha after the window's last couple is in the register one cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alpha_end_q <= 1'b0;
    end else begin
      alpha_end_q <= f3_valid_i && f3_window_last_i && !clear;
    end
  end

  assign alpha_end_o = alpha_end_q;

  // WRITE QUEUE

  // The sequencer reserves a slot for every couple it issues to the forward pass, so the
  // queue never refuses the LLR unit and the pipeline needs no stall.
  typedef logic [OutPtrWidth-1:0] out_ptr_t;

  ext_wr_req_t out_q        [OutDepth];
  out_ptr_t    out_wr_ptr_q;
  out_ptr_t    out_rd_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wr_ptr_q <= '0;
      out_rd_ptr_q <= '0;
    end else if (clear || half_start_o) begin
      out_wr_ptr_q <= '0;
      out_rd_ptr_q <= '0;
    end else begin
      if (llr_valid_i) out_wr_ptr_q <= out_wr_ptr_q + 1'b1;
      if (wr_accept) out_rd_ptr_q <= out_rd_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (llr_valid_i)
      out_q[out_wr_ptr_q[OutPtrWidth-2:0]] <= '{addr: llr_addr_i, word: llr_word_i};
  end

  assign ext_wr_valid_o = out_wr_ptr_q != out_rd_ptr_q;
  assign ext_wr_req_o   = out_q[out_rd_ptr_q[OutPtrWidth-2:0]];
  assign wr_accept      = ext_wr_valid_o && ext_wr_ready_i;

  // ASSERTIONS

`ifndef SYNTHESIS
  out_ptr_t out_level;

  assign out_level = out_wr_ptr_q - out_rd_ptr_q;

  a_win_out_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_level <= out_ptr_t'(OutDepth))
  else $error("write queue beyond %0d entries", OutDepth);

  a_win_out_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      llr_valid_i && !clear |-> out_level < out_ptr_t'(OutDepth) || wr_accept)
  else $error("write queue overflow");

  a_win_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ext_wr_valid_o && !ext_wr_ready_i && !clear |=> ext_wr_valid_o && $stable(
      ext_wr_req_o
  ))
  else $error("exchange write withdrawn before it was taken");

  a_win_done_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> !ext_wr_valid_o && !llr_valid_i)
  else $error("half done with writes pending");
`endif

endmodule
