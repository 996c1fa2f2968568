// Decoder engine of both builds: registers, job front end, decoder core and output stage.
module gr_ctc_engine #(
  parameter gr_ctc_pkg::gr_ctc_cfg_t CFG = gr_ctc_pkg::GR_CFG_UNIT
) (
  input  logic                                                      clk_i,
  input  logic                                                      rst_ni,
  // synchronized reset for the front end
  output logic                                                      rst_no,
  // APB4
  input  logic                                                      psel_i,
  input  logic                                                      penable_i,
  input  logic                                                      pwrite_i,
  input  logic                    [   gr_ctc_pkg::ApbAddrWidth-1:0] paddr_i,
  input  logic                    [   gr_ctc_pkg::ApbDataWidth-1:0] pwdata_i,
  input  logic                    [ gr_ctc_pkg::ApbDataWidth/8-1:0] pstrb_i,
  input  logic                    [                            2:0] pprot_i,
  output logic                    [   gr_ctc_pkg::ApbDataWidth-1:0] prdata_o,
  output logic                                                      pready_o,
  output logic                                                      pslverr_o,
  output logic                                                      irq_o,
  output logic                                                      abort_o,
  // descriptor ring registers
  output logic                                                      ring_enable_o,
  output logic                                                      quiesce_o,
  output logic                    [                           63:6] ring_base_o,
  output logic                    [                            8:0] ring_size_o,
  output gr_ctc_pkg::ring_index_t                                   ring_head_o,
  output logic                                                      ring_reset_o,
  input  gr_ctc_pkg::ring_index_t                                   ring_tail_i,
  input  gr_ctc_pkg::ring_index_t                                   desc_error_index_i,
  input  logic                                                      desc_error_i,
  input  logic                                                      dma_idle_i,
  // jobs from the DMA
  input  logic                                                      push_valid_i,
  output logic                                                      push_ready_o,
  input  gr_ctc_pkg::ctx_t                                          push_ctx_i,
  input  gr_ctc_pkg::seq_t                                          push_seq_i,
  // soft input requests and stream
  output logic                                                      load_req_valid_o,
  output gr_ctc_pkg::tag_t                                          load_req_tag_o,
  output logic                    [ gr_ctc_pkg::SoftCountWidth-1:0] load_req_count_o,
  input  logic                                                      s_axis_tvalid_i,
  output logic                                                      s_axis_tready_o,
  input  logic                    [  gr_ctc_pkg::AxisDataWidth-1:0] s_axis_tdata_i,
  input  logic                    [         gr_ctc_pkg::TagWidth:0] s_axis_tuser_i,
  input  logic                                                      s_axis_tlast_i,
  input  logic                                                      s_axis_terror_i,
  input  logic                                                      s_axis_tshort_i,
  // decoded stream
  output logic                                                      m_axis_tvalid_o,
  input  logic                                                      m_axis_tready_i,
  output logic                    [  gr_ctc_pkg::AxisDataWidth-1:0] m_axis_tdata_o,
  output logic                    [gr_ctc_pkg::AxisDataWidth/8-1:0] m_axis_tkeep_o,
  output gr_ctc_pkg::tag_t                                          m_axis_tuser_o,
  output logic                                                      m_axis_tlast_o,
  // copy of the decoded beats for re-encoding
  output logic                                                      enc_job_valid_o,
  input  logic                                                      enc_job_ready_i,
  output gr_ctc_pkg::job_t                                          enc_job_o,
  output logic                                                      enc_bits_valid_o,
  input  logic                                                      enc_bits_ready_i,
  output logic                    [  gr_ctc_pkg::AxisDataWidth-1:0] enc_bits_data_o,
  output logic                    [gr_ctc_pkg::AxisDataWidth/8-1:0] enc_bits_keep_o,
  output logic                                                      enc_bits_last_o,
  // status words from the output stage, and into the register file
  output logic                                                      status_valid_o,
  input  logic                                                      status_ready_i,
  output gr_ctc_pkg::status_t                                       status_o,
  input  logic                                                      post_valid_i,
  output logic                                                      post_ready_o,
  input  gr_ctc_pkg::status_t                                       post_i,
  // front-end activity
  input  logic                                                      encoder_busy_i,
  input  logic                                                      dma_busy_i
);

  import gr_ctc_pkg::*;

  localparam int unsigned W = CFG.windows;
  localparam int unsigned CtxLevelWidth = $clog2(CFG.ctx_depth + 1);

  // RESET

  logic rst_n;
  logic apb_ready;

  gr_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n),
    .ready_o(apb_ready)
  );

  assign rst_no = rst_n;

  // REGISTERS

  logic                     reg_push_valid;
  logic                     reg_push_ready;
  logic                     reg_push_tag_pending;
  ctx_t                     reg_push_ctx;
  seq_t                     reg_push_seq;
  logic [CtxLevelWidth-1:0] ctx_level;
  logic                     discard;
  logic                     loading;
  logic                     decoding;
  logic                     out_busy;

  gr_apb_regs #(
    .CFG(CFG)
  ) u_regs (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .ready_i           (apb_ready),
    .psel_i            (psel_i),
    .penable_i         (penable_i),
    .pwrite_i          (pwrite_i),
    .paddr_i           (paddr_i),
    .pwdata_i          (pwdata_i),
    .pstrb_i           (pstrb_i),
    .pprot_i           (pprot_i),
    .prdata_o          (prdata_o),
    .pready_o          (pready_o),
    .pslverr_o         (pslverr_o),
    .push_valid_o      (reg_push_valid),
    .push_ctx_o        (reg_push_ctx),
    .push_seq_o        (reg_push_seq),
    .push_ready_i      (reg_push_ready),
    .push_tag_pending_i(reg_push_tag_pending),
    .ctx_level_i       (ctx_level),
    .status_valid_i    (post_valid_i),
    .status_ready_o    (post_ready_o),
    .status_i          (post_i),
    .abort_o           (abort_o),
    .discard_i         (discard),
    .loading_i         (loading),
    .decoding_i        (decoding),
    .output_busy_i     (out_busy || dma_busy_i),
    .encoder_busy_i    (encoder_busy_i),
    .ring_enable_o     (ring_enable_o),
    .quiesce_o         (quiesce_o),
    .ring_base_o       (ring_base_o),
    .ring_size_o       (ring_size_o),
    .ring_head_o       (ring_head_o),
    .ring_reset_o      (ring_reset_o),
    .ring_tail_i       (ring_tail_i),
    .desc_error_index_i(desc_error_index_i),
    .desc_error_i      (desc_error_i),
    .dma_idle_i        (dma_idle_i),
    .irq_o             (irq_o)
  );

  // JOB SOURCE

  logic queue_push_valid;
  logic queue_push_ready;
  logic queue_push_tag_pending;
  ctx_t queue_push_ctx;
  seq_t queue_push_seq;

  // With a DMA every job comes from the descriptor ring, so a CTX_PUSH write finds the queue
  // closed and is refused.
  if (CFG.has_dma) begin : g_dma_jobs
    logic unused_reg_push;

    assign queue_push_valid = push_valid_i;
    assign queue_push_ctx = push_ctx_i;
    assign queue_push_seq = push_seq_i;
    assign push_ready_o = queue_push_ready;
    assign reg_push_ready = 1'b0;
    assign reg_push_tag_pending = 1'b0;
    assign unused_reg_push = ^{reg_push_valid, reg_push_ctx, reg_push_seq};
  end else begin : g_register_jobs
    logic unused_dma_push;

    assign queue_push_valid = reg_push_valid;
    assign queue_push_ctx = reg_push_ctx;
    assign queue_push_seq = reg_push_seq;
    assign push_ready_o = 1'b0;
    assign reg_push_ready = queue_push_ready;
    assign reg_push_tag_pending = queue_push_tag_pending;
    assign unused_dma_push = ^{push_valid_i, push_ctx_i, push_seq_i};
  end

  // CONTEXT QUEUE

  logic ctx_valid;
  logic ctx_ready;
  ctx_t ctx;
  seq_t ctx_seq;
  logic ctx_aborted;
  logic setup_release;
  tag_t setup_release_tag;
  logic load_release;
  tag_t load_release_tag;
  tag_t query_tag;
  logic query_pending;
  logic setup_valid;
  logic setup_ready;
  job_t setup_job;

  gr_ctx_queue #(
    .CFG(CFG)
  ) u_ctx_queue (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .abort_i            (abort_o),
    .push_valid_i       (queue_push_valid),
    .push_ready_o       (queue_push_ready),
    .push_ctx_i         (queue_push_ctx),
    .push_seq_i         (queue_push_seq),
    .push_tag_pending_o (queue_push_tag_pending),
    .level_o            (ctx_level),
    .ctx_valid_o        (ctx_valid),
    .ctx_ready_i        (ctx_ready),
    .ctx_o              (ctx),
    .seq_o              (ctx_seq),
    .ctx_aborted_o      (ctx_aborted),
    .setup_release_i    (setup_release),
    .setup_release_tag_i(setup_release_tag),
    .setup_handoff_i    (setup_valid && setup_ready),
    .load_release_i     (load_release),
    .load_release_tag_i (load_release_tag),
    .query_tag_i        (query_tag),
    .query_pending_o    (query_pending)
  );

  // JOB SETUP

  gr_job_setup #(
    .CFG(CFG)
  ) u_setup (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .abort_i          (abort_o),
    .ctx_valid_i      (ctx_valid),
    .ctx_ready_o      (ctx_ready),
    .ctx_i            (ctx),
    .seq_i            (ctx_seq),
    .ctx_aborted_i    (ctx_aborted),
    .job_valid_o      (setup_valid),
    .job_ready_i      (setup_ready),
    .job_o            (setup_job),
    .tag_release_o    (setup_release),
    .tag_release_tag_o(setup_release_tag)
  );

  // LOADER AND INPUT MEMORY

  logic       in_wr_valid;
  in_wr_req_t in_wr_req;
  logic       in_release;
  logic       in_release_buf;
  logic       core_valid;
  logic       core_ready;
  job_t       core_job;
  logic       in_rd_valid    [W];
  in_rd_req_t in_rd_req      [W];
  logic       in_rd_buf;
  in_rd_rsp_t in_rd_rsp      [W];

  gr_depuncture #(
    .CFG(CFG)
  ) u_loader (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .abort_i         (abort_o),
    .job_valid_i     (setup_valid),
    .job_ready_o     (setup_ready),
    .job_i           (setup_job),
    .s_axis_tvalid_i (s_axis_tvalid_i),
    .s_axis_tready_o (s_axis_tready_o),
    .s_axis_tdata_i  (s_axis_tdata_i),
    .s_axis_tuser_i  (s_axis_tuser_i),
    .s_axis_tlast_i  (s_axis_tlast_i),
    .s_axis_terror_i (s_axis_terror_i),
    .s_axis_tshort_i (s_axis_tshort_i),
    .load_req_valid_o(load_req_valid_o),
    .load_req_tag_o  (load_req_tag_o),
    .load_req_count_o(load_req_count_o),
    .query_tag_o     (query_tag),
    .query_pending_i (query_pending),
    .release_o       (load_release),
    .release_tag_o   (load_release_tag),
    .in_wr_valid_o   (in_wr_valid),
    .in_wr_req_o     (in_wr_req),
    .in_release_i    (in_release),
    .in_release_buf_i(in_release_buf),
    .job_valid_o     (core_valid),
    .job_ready_i     (core_ready),
    .job_o           (core_job),
    .discard_o       (discard),
    .loading_o       (loading)
  );

  gr_input_mem #(
    .CFG(CFG)
  ) u_input_mem (
    .clk_i     (clk_i),
    .rst_ni    (rst_n),
    .wr_valid_i(in_wr_valid),
    .wr_req_i  (in_wr_req),
    .rd_buf_i  (in_rd_buf),
    .rd_valid_i(in_rd_valid),
    .rd_req_i  (in_rd_req),
    .rd_rsp_o  (in_rd_rsp)
  );

  // DECODER CORE

  logic        out_valid;
  logic        out_ready;
  out_job_t    out_job;
  logic        dec_rd_valid;
  dec_rd_req_t dec_rd_req;
  dec_rd_rsp_t dec_rd_rsp;
  logic        dec_release;
  logic        dec_release_buf;

  gr_ctc_core #(
    .CFG(CFG)
  ) u_core (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .abort_i          (abort_o),
    .job_valid_i      (core_valid),
    .job_ready_o      (core_ready),
    .job_i            (core_job),
    .in_rd_valid_o    (in_rd_valid),
    .in_rd_req_o      (in_rd_req),
    .in_rd_buf_o      (in_rd_buf),
    .in_rd_rsp_i      (in_rd_rsp),
    .in_release_o     (in_release),
    .in_release_buf_o (in_release_buf),
    .out_valid_o      (out_valid),
    .out_ready_i      (out_ready),
    .out_o            (out_job),
    .dec_rd_valid_i   (dec_rd_valid),
    .dec_rd_req_i     (dec_rd_req),
    .dec_rd_rsp_o     (dec_rd_rsp),
    .dec_release_i    (dec_release),
    .dec_release_buf_i(dec_release_buf),
    .busy_o           (decoding)
  );

  // OUTPUT STAGE

  gr_out_stage #(
    .CFG(CFG)
  ) u_out_stage (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .out_valid_i      (out_valid),
    .out_ready_o      (out_ready),
    .out_i            (out_job),
    .dec_rd_valid_o   (dec_rd_valid),
    .dec_rd_req_o     (dec_rd_req),
    .dec_rd_rsp_i     (dec_rd_rsp),
    .dec_release_o    (dec_release),
    .dec_release_buf_o(dec_release_buf),
    .m_axis_tvalid_o  (m_axis_tvalid_o),
    .m_axis_tready_i  (m_axis_tready_i),
    .m_axis_tdata_o   (m_axis_tdata_o),
    .m_axis_tkeep_o   (m_axis_tkeep_o),
    .m_axis_tuser_o   (m_axis_tuser_o),
    .m_axis_tlast_o   (m_axis_tlast_o),
    .enc_job_valid_o  (enc_job_valid_o),
    .enc_job_ready_i  (enc_job_ready_i),
    .enc_job_o        (enc_job_o),
    .enc_bits_valid_o (enc_bits_valid_o),
    .enc_bits_ready_i (enc_bits_ready_i),
    .enc_bits_data_o  (enc_bits_data_o),
    .enc_bits_keep_o  (enc_bits_keep_o),
    .enc_bits_last_o  (enc_bits_last_o),
    .status_valid_o   (status_valid_o),
    .status_ready_i   (status_ready_i),
    .status_o         (status_o),
    .busy_o           (out_busy)
  );

  // ASSERTIONS

`ifndef SYNTHESIS
  // The register file refuses a push whose tag is pending, and the DMA reuses a slot only after
  // its status is written, long after the load released the tag.
  a_push_tag_free :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      queue_push_valid |-> !queue_push_tag_pending)
  else $error("job pushed with its tag still pending");
`endif

endmodule
