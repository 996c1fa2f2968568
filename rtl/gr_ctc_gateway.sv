// Gateway build: descriptor ring DMA on an AXI4 master, decoder core and APB control.
module gr_ctc_gateway #(
  parameter gr_ctc_pkg::gr_ctc_cfg_t CFG = gr_ctc_pkg::GR_CFG_GATEWAY
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  // APB4
  input  logic                                  psel_i,
  input  logic                                  penable_i,
  input  logic                                  pwrite_i,
  input  logic [  gr_ctc_pkg::ApbAddrWidth-1:0] paddr_i,
  input  logic [  gr_ctc_pkg::ApbDataWidth-1:0] pwdata_i,
  input  logic [gr_ctc_pkg::ApbDataWidth/8-1:0] pstrb_i,
  input  logic [                           2:0] pprot_i,
  output logic [  gr_ctc_pkg::ApbDataWidth-1:0] prdata_o,
  output logic                                  pready_o,
  output logic                                  pslverr_o,
  // AXI4 write address
  output logic                                  m_axi_awvalid_o,
  input  logic                                  m_axi_awready_i,
  output logic [    gr_ctc_pkg::AxiIdWidth-1:0] m_axi_awid_o,
  output logic [  gr_ctc_pkg::AxiAddrWidth-1:0] m_axi_awaddr_o,
  output logic [   gr_ctc_pkg::AxiLenWidth-1:0] m_axi_awlen_o,
  output logic [                           2:0] m_axi_awsize_o,
  output logic [                           1:0] m_axi_awburst_o,
  output logic                                  m_axi_awlock_o,
  output logic [                           3:0] m_axi_awcache_o,
  output logic [                           2:0] m_axi_awprot_o,
  output logic [                           3:0] m_axi_awqos_o,
  output logic [                           3:0] m_axi_awregion_o,
  // AXI4 write data
  output logic                                  m_axi_wvalid_o,
  input  logic                                  m_axi_wready_i,
  output logic [  gr_ctc_pkg::AxiDataWidth-1:0] m_axi_wdata_o,
  output logic [  gr_ctc_pkg::AxiStrbWidth-1:0] m_axi_wstrb_o,
  output logic                                  m_axi_wlast_o,
  // AXI4 write response
  input  logic                                  m_axi_bvalid_i,
  output logic                                  m_axi_bready_o,
  input  logic [    gr_ctc_pkg::AxiIdWidth-1:0] m_axi_bid_i,
  input  logic [                           1:0] m_axi_bresp_i,
  // AXI4 read address
  output logic                                  m_axi_arvalid_o,
  input  logic                                  m_axi_arready_i,
  output logic [    gr_ctc_pkg::AxiIdWidth-1:0] m_axi_arid_o,
  output logic [  gr_ctc_pkg::AxiAddrWidth-1:0] m_axi_araddr_o,
  output logic [   gr_ctc_pkg::AxiLenWidth-1:0] m_axi_arlen_o,
  output logic [                           2:0] m_axi_arsize_o,
  output logic [                           1:0] m_axi_arburst_o,
  output logic                                  m_axi_arlock_o,
  output logic [                           3:0] m_axi_arcache_o,
  output logic [                           2:0] m_axi_arprot_o,
  output logic [                           3:0] m_axi_arqos_o,
  output logic [                           3:0] m_axi_arregion_o,
  // AXI4 read data
  input  logic                                  m_axi_rvalid_i,
  output logic                                  m_axi_rready_o,
  input  logic [    gr_ctc_pkg::AxiIdWidth-1:0] m_axi_rid_i,
  input  logic [  gr_ctc_pkg::AxiDataWidth-1:0] m_axi_rdata_i,
  input  logic [                           1:0] m_axi_rresp_i,
  input  logic                                  m_axi_rlast_i,
  output logic                                  irq_o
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

  // The DMA is the only source of jobs, so a CTX_PUSH write finds the queue closed and is refused.
  logic                            abort;
  logic                            reg_push_valid;
  ctx_t                            reg_push_ctx;
  seq_t                            reg_push_seq;
  logic                            unused_reg_push;
  logic        [CtxLevelWidth-1:0] ctx_level;
  logic                            post_valid;
  logic                            post_ready;
  status_t                         post;
  logic                            discard;
  logic                            loading;
  logic                            decoding;
  logic                            output_busy;
  logic                            dma_busy;
  logic                            out_busy;

  logic                            ring_enable;
  logic                            quiesce;
  logic        [             63:6] ring_base;
  logic        [              8:0] ring_size;
  ring_index_t                     ring_head;
  logic                            ring_reset;
  ring_index_t                     ring_tail;
  ring_index_t                     desc_error_index;
  logic                            desc_error;
  logic                            dma_idle;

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
    .push_valid_o      (reg_push_valid),
    .push_ctx_o        (reg_push_ctx),
    .push_seq_o        (reg_push_seq),
    .push_ready_i      (1'b0),
    .push_tag_pending_i(1'b0),
    .ctx_level_i       (ctx_level),
    .status_valid_i    (post_valid),
    .status_ready_o    (post_ready),
    .status_i          (post),
    .abort_o           (abort),
    .discard_i         (discard),
    .loading_i         (loading),
    .decoding_i        (decoding),
    .output_busy_i     (output_busy),
    .encoder_busy_i    (1'b0),
    .ring_enable_o     (ring_enable),
    .quiesce_o         (quiesce),
    .ring_base_o       (ring_base),
    .ring_size_o       (ring_size),
    .ring_head_o       (ring_head),
    .ring_reset_o      (ring_reset),
    .ring_tail_i       (ring_tail),
    .desc_error_index_i(desc_error_index),
    .desc_error_i      (desc_error),
    .dma_idle_i        (dma_idle),
    .irq_o             (irq_o)
  );

  assign unused_reg_push = ^{reg_push_valid, reg_push_ctx, reg_push_seq};
  assign output_busy = out_busy || dma_busy;

  // CONTEXT QUEUE

  logic push_valid;
  logic push_ready;
  ctx_t push_ctx;
  seq_t push_seq;
  logic push_tag_pending;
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

  logic                            load_req_valid;
  tag_t                            load_req_tag;
  logic       [SoftCountWidth-1:0] load_req_count;
  logic                            soft_tvalid;
  logic                            soft_tready;
  logic       [ AxisDataWidth-1:0] soft_tdata;
  logic       [        TagWidth:0] soft_tuser;
  logic                            soft_tlast;
  logic                            soft_terror;
  logic                            soft_tshort;
  logic                            in_wr_valid;
  in_wr_req_t                      in_wr_req;
  logic                            in_release;
  logic                            in_release_buf;
  logic                            core_valid;
  logic                            core_ready;
  job_t                            core_job;
  logic                            in_rd_valid    [W];
  in_rd_req_t                      in_rd_req      [W];
  logic                            in_rd_buf;
  in_rd_rsp_t                      in_rd_rsp      [W];

  gr_depuncture #(
    .CFG(CFG)
  ) u_loader (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .abort_i         (abort),
    .job_valid_i     (setup_valid),
    .job_ready_o     (setup_ready),
    .job_i           (setup_job),
    .s_axis_tvalid_i (soft_tvalid),
    .s_axis_tready_o (soft_tready),
    .s_axis_tdata_i  (soft_tdata),
    .s_axis_tuser_i  (soft_tuser),
    .s_axis_tlast_i  (soft_tlast),
    .s_axis_terror_i (soft_terror),
    .s_axis_tshort_i (soft_tshort),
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

  // No encoder in this build, so the re-encoding handoff is always taken and never used.
  logic                          dec_tvalid;
  logic                          dec_tready;
  logic    [  AxisDataWidth-1:0] dec_tdata;
  logic    [AxisDataWidth/8-1:0] dec_tkeep;
  tag_t                          dec_tuser;
  logic                          dec_tlast;
  logic                          status_valid;
  logic                          status_ready;
  status_t                       status;
  logic                          enc_job_valid;
  job_t                          enc_job;
  logic                          enc_bits_valid;
  logic    [  AxisDataWidth-1:0] enc_bits_data;
  logic    [AxisDataWidth/8-1:0] enc_bits_keep;
  logic                          enc_bits_last;
  logic                          unused_enc;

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
    .m_axis_tvalid_o  (dec_tvalid),
    .m_axis_tready_i  (dec_tready),
    .m_axis_tdata_o   (dec_tdata),
    .m_axis_tkeep_o   (dec_tkeep),
    .m_axis_tuser_o   (dec_tuser),
    .m_axis_tlast_o   (dec_tlast),
    .enc_job_valid_o  (enc_job_valid),
    .enc_job_ready_i  (1'b1),
    .enc_job_o        (enc_job),
    .enc_bits_valid_o (enc_bits_valid),
    .enc_bits_ready_i (1'b1),
    .enc_bits_data_o  (enc_bits_data),
    .enc_bits_keep_o  (enc_bits_keep),
    .enc_bits_last_o  (enc_bits_last),
    .status_valid_o   (status_valid),
    .status_ready_i   (status_ready),
    .status_o         (status),
    .busy_o           (out_busy)
  );

  assign unused_enc = ^{
          enc_job_valid, enc_job, enc_bits_valid, enc_bits_data, enc_bits_keep, enc_bits_last
      };

  // DMA

  gr_dma #(
    .CFG(CFG)
  ) u_dma (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .abort_i           (abort),
    .ring_enable_i     (ring_enable),
    .quiesce_i         (quiesce),
    .ring_base_i       (ring_base),
    .ring_size_i       (ring_size),
    .ring_head_i       (ring_head),
    .ring_reset_i      (ring_reset),
    .ring_tail_o       (ring_tail),
    .desc_error_index_o(desc_error_index),
    .desc_error_o      (desc_error),
    .idle_o            (dma_idle),
    .push_valid_o      (push_valid),
    .push_ready_i      (push_ready),
    .push_ctx_o        (push_ctx),
    .push_seq_o        (push_seq),
    .load_req_valid_i  (load_req_valid),
    .load_req_tag_i    (load_req_tag),
    .load_req_count_i  (load_req_count),
    .m_axis_tvalid_o   (soft_tvalid),
    .m_axis_tready_i   (soft_tready),
    .m_axis_tdata_o    (soft_tdata),
    .m_axis_tuser_o    (soft_tuser),
    .m_axis_tlast_o    (soft_tlast),
    .m_axis_terror_o   (soft_terror),
    .m_axis_tshort_o   (soft_tshort),
    .s_axis_tvalid_i   (dec_tvalid),
    .s_axis_tready_o   (dec_tready),
    .s_axis_tdata_i    (dec_tdata),
    .s_axis_tkeep_i    (dec_tkeep),
    .s_axis_tuser_i    (dec_tuser),
    .s_axis_tlast_i    (dec_tlast),
    .status_valid_i    (status_valid),
    .status_ready_o    (status_ready),
    .status_i          (status),
    .post_valid_o      (post_valid),
    .post_ready_i      (post_ready),
    .post_o            (post),
    .busy_o            (dma_busy),
    .m_axi_awvalid_o   (m_axi_awvalid_o),
    .m_axi_awready_i   (m_axi_awready_i),
    .m_axi_awid_o      (m_axi_awid_o),
    .m_axi_awaddr_o    (m_axi_awaddr_o),
    .m_axi_awlen_o     (m_axi_awlen_o),
    .m_axi_awsize_o    (m_axi_awsize_o),
    .m_axi_awburst_o   (m_axi_awburst_o),
    .m_axi_awlock_o    (m_axi_awlock_o),
    .m_axi_awcache_o   (m_axi_awcache_o),
    .m_axi_awprot_o    (m_axi_awprot_o),
    .m_axi_awqos_o     (m_axi_awqos_o),
    .m_axi_awregion_o  (m_axi_awregion_o),
    .m_axi_wvalid_o    (m_axi_wvalid_o),
    .m_axi_wready_i    (m_axi_wready_i),
    .m_axi_wdata_o     (m_axi_wdata_o),
    .m_axi_wstrb_o     (m_axi_wstrb_o),
    .m_axi_wlast_o     (m_axi_wlast_o),
    .m_axi_bvalid_i    (m_axi_bvalid_i),
    .m_axi_bready_o    (m_axi_bready_o),
    .m_axi_bid_i       (m_axi_bid_i),
    .m_axi_bresp_i     (m_axi_bresp_i),
    .m_axi_arvalid_o   (m_axi_arvalid_o),
    .m_axi_arready_i   (m_axi_arready_i),
    .m_axi_arid_o      (m_axi_arid_o),
    .m_axi_araddr_o    (m_axi_araddr_o),
    .m_axi_arlen_o     (m_axi_arlen_o),
    .m_axi_arsize_o    (m_axi_arsize_o),
    .m_axi_arburst_o   (m_axi_arburst_o),
    .m_axi_arlock_o    (m_axi_arlock_o),
    .m_axi_arcache_o   (m_axi_arcache_o),
    .m_axi_arprot_o    (m_axi_arprot_o),
    .m_axi_arqos_o     (m_axi_arqos_o),
    .m_axi_arregion_o  (m_axi_arregion_o),
    .m_axi_rvalid_i    (m_axi_rvalid_i),
    .m_axi_rready_o    (m_axi_rready_o),
    .m_axi_rid_i       (m_axi_rid_i),
    .m_axi_rdata_i     (m_axi_rdata_i),
    .m_axi_rresp_i     (m_axi_rresp_i),
    .m_axi_rlast_i     (m_axi_rlast_i)
  );

  // ASSERTIONS

`ifndef SYNTHESIS
  // Slots are reused only after their status is written, long after the load released the tag.
  a_slot_tag_free :
  assert property (@(posedge clk_i) disable iff (!rst_n) push_valid |-> !push_tag_pending)
  else $error("DMA job pushed with a tag still pending");

  if (CFG.has_encoder || !CFG.has_dma) begin : g_config_check
    $error("the gateway build has a DMA and no encoder");
  end
`endif

endmodule
