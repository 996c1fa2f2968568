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

  // DECODER ENGINE

  logic                              rst_n;
  logic                              abort;
  logic                              ring_enable;
  logic                              quiesce;
  logic        [               63:6] ring_base;
  logic        [                8:0] ring_size;
  ring_index_t                       ring_head;
  logic                              ring_reset;
  ring_index_t                       ring_tail;
  ring_index_t                       desc_error_index;
  logic                              desc_error;
  logic                              dma_idle;
  logic                              dma_busy;
  logic                              push_valid;
  logic                              push_ready;
  ctx_t                              push_ctx;
  seq_t                              push_seq;
  logic                              load_req_valid;
  tag_t                              load_req_tag;
  logic        [ SoftCountWidth-1:0] load_req_count;
  logic                              soft_tvalid;
  logic                              soft_tready;
  logic        [  AxisDataWidth-1:0] soft_tdata;
  logic        [         TagWidth:0] soft_tuser;
  logic                              soft_tlast;
  logic                              soft_terror;
  logic                              soft_tshort;
  logic                              dec_tvalid;
  logic                              dec_tready;
  logic        [  AxisDataWidth-1:0] dec_tdata;
  logic        [AxisDataWidth/8-1:0] dec_tkeep;
  tag_t                              dec_tuser;
  logic                              dec_tlast;
  logic                              status_valid;
  logic                              status_ready;
  status_t                           status;
  logic                              post_valid;
  logic                              post_ready;
  status_t                           post;

  // No encoder in this build, so the re-encoding handoff is always taken and never used.
  logic                              enc_job_valid;
  job_t                              enc_job;
  logic                              enc_bits_valid;
  logic        [  AxisDataWidth-1:0] enc_bits_data;
  logic        [AxisDataWidth/8-1:0] enc_bits_keep;
  logic                              enc_bits_last;
  logic                              unused_enc;

  assign unused_enc = ^{
          enc_job_valid, enc_job, enc_bits_valid, enc_bits_data, enc_bits_keep, enc_bits_last
      };

  gr_ctc_engine #(
    .CFG(CFG)
  ) u_engine (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .rst_no            (rst_n),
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
    .irq_o             (irq_o),
    .abort_o           (abort),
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
    .push_valid_i      (push_valid),
    .push_ready_o      (push_ready),
    .push_ctx_i        (push_ctx),
    .push_seq_i        (push_seq),
    .load_req_valid_o  (load_req_valid),
    .load_req_tag_o    (load_req_tag),
    .load_req_count_o  (load_req_count),
    .s_axis_tvalid_i   (soft_tvalid),
    .s_axis_tready_o   (soft_tready),
    .s_axis_tdata_i    (soft_tdata),
    .s_axis_tuser_i    (soft_tuser),
    .s_axis_tlast_i    (soft_tlast),
    .s_axis_terror_i   (soft_terror),
    .s_axis_tshort_i   (soft_tshort),
    .m_axis_tvalid_o   (dec_tvalid),
    .m_axis_tready_i   (dec_tready),
    .m_axis_tdata_o    (dec_tdata),
    .m_axis_tkeep_o    (dec_tkeep),
    .m_axis_tuser_o    (dec_tuser),
    .m_axis_tlast_o    (dec_tlast),
    .enc_job_valid_o   (enc_job_valid),
    .enc_job_ready_i   (1'b1),
    .enc_job_o         (enc_job),
    .enc_bits_valid_o  (enc_bits_valid),
    .enc_bits_ready_i  (1'b1),
    .enc_bits_data_o   (enc_bits_data),
    .enc_bits_keep_o   (enc_bits_keep),
    .enc_bits_last_o   (enc_bits_last),
    .status_valid_o    (status_valid),
    .status_ready_i    (status_ready),
    .status_o          (status),
    .post_valid_i      (post_valid),
    .post_ready_o      (post_ready),
    .post_i            (post),
    .encoder_busy_i    (1'b0),
    .dma_busy_i        (dma_busy)
  );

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
  if (CFG.has_encoder || !CFG.has_dma) begin : g_config_check
    $error("the gateway build has a DMA and no encoder");
  end
`endif

endmodule
