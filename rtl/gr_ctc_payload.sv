// Payload build: stream input, decoder core and decoded stream output under APB control.
module gr_ctc_payload #(
  parameter gr_ctc_pkg::gr_ctc_cfg_t CFG = gr_ctc_pkg::GR_CFG_PAYLOAD
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  // APB4
  input  logic                                   psel_i,
  input  logic                                   penable_i,
  input  logic                                   pwrite_i,
  input  logic [   gr_ctc_pkg::ApbAddrWidth-1:0] paddr_i,
  input  logic [   gr_ctc_pkg::ApbDataWidth-1:0] pwdata_i,
  input  logic [ gr_ctc_pkg::ApbDataWidth/8-1:0] pstrb_i,
  input  logic [                            2:0] pprot_i,
  output logic [   gr_ctc_pkg::ApbDataWidth-1:0] prdata_o,
  output logic                                   pready_o,
  output logic                                   pslverr_o,
  // soft input stream
  input  logic                                   s_axis_tvalid_i,
  output logic                                   s_axis_tready_o,
  input  logic [  gr_ctc_pkg::AxisDataWidth-1:0] s_axis_tdata_i,
  input  logic [         gr_ctc_pkg::TagWidth:0] s_axis_tuser_i,
  input  logic                                   s_axis_tlast_i,
  // decoded bits
  output logic                                   m_axis_dec_tvalid_o,
  input  logic                                   m_axis_dec_tready_i,
  output logic [  gr_ctc_pkg::AxisDataWidth-1:0] m_axis_dec_tdata_o,
  output logic [gr_ctc_pkg::AxisDataWidth/8-1:0] m_axis_dec_tkeep_o,
  output logic [       gr_ctc_pkg::TagWidth-1:0] m_axis_dec_tuser_o,
  output logic                                   m_axis_dec_tlast_o,
  // re-encoded codeword
  output logic                                   m_axis_enc_tvalid_o,
  input  logic                                   m_axis_enc_tready_i,
  output logic [  gr_ctc_pkg::AxisDataWidth-1:0] m_axis_enc_tdata_o,
  output logic [gr_ctc_pkg::AxisDataWidth/8-1:0] m_axis_enc_tkeep_o,
  output logic [       gr_ctc_pkg::TagWidth-1:0] m_axis_enc_tuser_o,
  output logic                                   m_axis_enc_tlast_o,
  output logic                                   irq_o
);

  import gr_ctc_pkg::*;

  localparam int unsigned W = CFG.windows;
  localparam int unsigned CtxLevelWidth = $clog2(CFG.ctx_depth + 1);

  // RESET

  logic rst_n;

  gr_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // REGISTERS

  logic                        abort;
  logic                        encoder_busy;
  logic                        enc_job_ready;
  logic                        enc_bits_ready;
  logic                        push_valid;
  logic                        push_ready;
  logic                        push_tag_pending;
  ctx_t                        push_ctx;
  seq_t                        push_seq;
  logic    [CtxLevelWidth-1:0] ctx_level;
  logic                        status_valid;
  logic                        status_ready;
  status_t                     status;
  logic                        discard;
  logic                        loading;
  logic                        decoding;
  logic                        output_busy;

  logic                        unused_ring;
  logic                        ring_enable;
  logic                        quiesce;
  logic    [             63:6] ring_base;
  logic    [              8:0] ring_size;
  logic    [              7:0] ring_head;
  logic                        ring_reset;

  gr_apb_regs #(
    .CFG(CFG)
  ) u_regs (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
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
    .push_valid_o      (push_valid),
    .push_ctx_o        (push_ctx),
    .push_seq_o        (push_seq),
    .push_ready_i      (push_ready),
    .push_tag_pending_i(push_tag_pending),
    .ctx_level_i       (ctx_level),
    .status_valid_i    (status_valid),
    .status_ready_o    (status_ready),
    .status_i          (status),
    .abort_o           (abort),
    .discard_i         (discard),
    .loading_i         (loading),
    .decoding_i        (decoding),
    .output_busy_i     (output_busy),
    .encoder_busy_i    (encoder_busy),
    .ring_enable_o     (ring_enable),
    .quiesce_o         (quiesce),
    .ring_base_o       (ring_base),
    .ring_size_o       (ring_size),
    .ring_head_o       (ring_head),
    .ring_reset_o      (ring_reset),
    .ring_tail_i       ('0),
    .desc_error_index_i('0),
    .desc_error_i      (1'b0),
    .dma_idle_i        (1'b0),
    .irq_o             (irq_o)
  );

  assign unused_ring = ^{ring_enable, quiesce, ring_base, ring_size, ring_head, ring_reset};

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
    .abort_i            (abort),
    .push_valid_i       (push_valid),
    .push_ready_o       (push_ready),
    .push_ctx_i         (push_ctx),
    .push_seq_i         (push_seq),
    .push_tag_pending_o (push_tag_pending),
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
    .abort_i          (abort),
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

  logic                            in_wr_valid;
  in_wr_req_t                      in_wr_req;
  logic                            in_release;
  logic                            in_release_buf;
  logic                            core_valid;
  logic                            core_ready;
  job_t                            core_job;
  logic                            in_rd_valid     [W];
  in_rd_req_t                      in_rd_req       [W];
  logic                            in_rd_buf;
  in_rd_rsp_t                      in_rd_rsp       [W];

  // The stream source has no use for load requests.
  logic                            load_req_valid;
  tag_t                            load_req_tag;
  logic       [SoftCountWidth-1:0] load_req_count;
  logic                            unused_load_req;

  assign unused_load_req = ^{load_req_valid, load_req_tag, load_req_count};

  gr_depuncture #(
    .CFG(CFG)
  ) u_loader (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .abort_i         (abort),
    .job_valid_i     (setup_valid),
    .job_ready_o     (setup_ready),
    .job_i           (setup_job),
    .s_axis_tvalid_i (s_axis_tvalid_i),
    .s_axis_tready_o (s_axis_tready_o),
    .s_axis_tdata_i  (s_axis_tdata_i),
    .s_axis_tuser_i  (s_axis_tuser_i),
    .s_axis_tlast_i  (s_axis_tlast_i),
    .s_axis_terror_i (1'b0),
    .s_axis_tshort_i (1'b0),
    .load_req_valid_o(load_req_valid),
    .load_req_tag_o  (load_req_tag),
    .load_req_count_o(load_req_count),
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
    .abort_i          (abort),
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

  logic                       enc_job_valid;
  job_t                       enc_job;
  logic                       enc_bits_valid;
  logic [  AxisDataWidth-1:0] enc_bits_data;
  logic [AxisDataWidth/8-1:0] enc_bits_keep;
  logic                       enc_bits_last;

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
    .m_axis_tvalid_o  (m_axis_dec_tvalid_o),
    .m_axis_tready_i  (m_axis_dec_tready_i),
    .m_axis_tdata_o   (m_axis_dec_tdata_o),
    .m_axis_tkeep_o   (m_axis_dec_tkeep_o),
    .m_axis_tuser_o   (m_axis_dec_tuser_o),
    .m_axis_tlast_o   (m_axis_dec_tlast_o),
    .enc_job_valid_o  (enc_job_valid),
    .enc_job_ready_i  (enc_job_ready),
    .enc_job_o        (enc_job),
    .enc_bits_valid_o (enc_bits_valid),
    .enc_bits_ready_i (enc_bits_ready),
    .enc_bits_data_o  (enc_bits_data),
    .enc_bits_keep_o  (enc_bits_keep),
    .enc_bits_last_o  (enc_bits_last),
    .status_valid_o   (status_valid),
    .status_ready_i   (status_ready),
    .status_o         (status),
    .busy_o           (output_busy)
  );

  // ENCODER

  if (CFG.has_encoder) begin : g_encoder
    gr_encoder #(
      .CFG  (CFG),
      .job_t(job_t)
    ) u_encoder (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .job_valid_i        (enc_job_valid),
      .job_ready_o        (enc_job_ready),
      .job_i              (enc_job),
      .bits_valid_i       (enc_bits_valid),
      .bits_ready_o       (enc_bits_ready),
      .bits_data_i        (enc_bits_data),
      .bits_keep_i        (enc_bits_keep),
      .bits_last_i        (enc_bits_last),
      .m_axis_enc_tvalid_o(m_axis_enc_tvalid_o),
      .m_axis_enc_tready_i(m_axis_enc_tready_i),
      .m_axis_enc_tdata_o (m_axis_enc_tdata_o),
      .m_axis_enc_tkeep_o (m_axis_enc_tkeep_o),
      .m_axis_enc_tuser_o (m_axis_enc_tuser_o),
      .m_axis_enc_tlast_o (m_axis_enc_tlast_o),
      .busy_o             (encoder_busy)
    );
  end else begin : g_no_encoder
    logic unused_enc;

    assign unused_enc = ^{
            m_axis_enc_tready_i,
            enc_job_valid,
            enc_job,
            enc_bits_valid,
            enc_bits_data,
            enc_bits_keep,
            enc_bits_last
        };
    assign enc_job_ready = 1'b1;
    assign enc_bits_ready = 1'b1;
    assign encoder_busy = 1'b0;
    assign m_axis_enc_tvalid_o = 1'b0;
    assign m_axis_enc_tdata_o = '0;
    assign m_axis_enc_tkeep_o = '0;
    assign m_axis_enc_tuser_o = '0;
    assign m_axis_enc_tlast_o = 1'b0;
  end

endmodule
