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

  // DECODER ENGINE

  logic                              rst_n;
  logic                              encoder_busy;
  logic                              status_valid;
  logic                              status_ready;
  status_t                           status;
  logic                              enc_job_valid;
  logic                              enc_job_ready;
  job_t                              enc_job;
  logic                              enc_bits_valid;
  logic                              enc_bits_ready;
  logic        [  AxisDataWidth-1:0] enc_bits_data;
  logic        [AxisDataWidth/8-1:0] enc_bits_keep;
  logic                              enc_bits_last;

  // The stream build has no descriptor ring, and its soft input needs no load requests.
  logic                              abort;
  logic                              ring_enable;
  logic                              quiesce;
  logic        [               63:6] ring_base;
  logic        [                8:0] ring_size;
  ring_index_t                       ring_head;
  logic                              ring_reset;
  logic                              dma_push_ready;
  logic                              load_req_valid;
  tag_t                              load_req_tag;
  logic        [ SoftCountWidth-1:0] load_req_count;
  logic                              unused_engine;

  assign unused_engine = ^{
          abort,
          ring_enable,
          quiesce,
          ring_base,
          ring_size,
          ring_head,
          ring_reset,
          dma_push_ready,
          load_req_valid,
          load_req_tag,
          load_req_count
      };

  // Without a DMA the status words pass straight to the register file.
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
    .ring_tail_i       ('0),
    .desc_error_index_i('0),
    .desc_error_i      (1'b0),
    .dma_idle_i        (1'b0),
    .push_valid_i      (1'b0),
    .push_ready_o      (dma_push_ready),
    .push_ctx_i        ('0),
    .push_seq_i        ('0),
    .load_req_valid_o  (load_req_valid),
    .load_req_tag_o    (load_req_tag),
    .load_req_count_o  (load_req_count),
    .s_axis_tvalid_i   (s_axis_tvalid_i),
    .s_axis_tready_o   (s_axis_tready_o),
    .s_axis_tdata_i    (s_axis_tdata_i),
    .s_axis_tuser_i    (s_axis_tuser_i),
    .s_axis_tlast_i    (s_axis_tlast_i),
    .s_axis_terror_i   (1'b0),
    .s_axis_tshort_i   (1'b0),
    .m_axis_tvalid_o   (m_axis_dec_tvalid_o),
    .m_axis_tready_i   (m_axis_dec_tready_i),
    .m_axis_tdata_o    (m_axis_dec_tdata_o),
    .m_axis_tkeep_o    (m_axis_dec_tkeep_o),
    .m_axis_tuser_o    (m_axis_dec_tuser_o),
    .m_axis_tlast_o    (m_axis_dec_tlast_o),
    .enc_job_valid_o   (enc_job_valid),
    .enc_job_ready_i   (enc_job_ready),
    .enc_job_o         (enc_job),
    .enc_bits_valid_o  (enc_bits_valid),
    .enc_bits_ready_i  (enc_bits_ready),
    .enc_bits_data_o   (enc_bits_data),
    .enc_bits_keep_o   (enc_bits_keep),
    .enc_bits_last_o   (enc_bits_last),
    .status_valid_o    (status_valid),
    .status_ready_i    (status_ready),
    .status_o          (status),
    .post_valid_i      (status_valid),
    .post_ready_o      (status_ready),
    .post_i            (status),
    .encoder_busy_i    (encoder_busy),
    .dma_busy_i        (1'b0)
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
