// QC-LDPC decoder top: APB control, code table, stream front end, layered core and output stage.
module gr_ldpc_dec #(
  parameter gr_ldpc_pkg::gr_ldpc_cfg_t CFG = gr_ldpc_pkg::GR_LDPC_CFG
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  // APB4
  input  logic                                    psel_i,
  input  logic                                    penable_i,
  input  logic                                    pwrite_i,
  input  logic [   gr_ldpc_pkg::ApbAddrWidth-1:0] paddr_i,
  input  logic [   gr_ldpc_pkg::ApbDataWidth-1:0] pwdata_i,
  input  logic [ gr_ldpc_pkg::ApbDataWidth/8-1:0] pstrb_i,
  input  logic [                             2:0] pprot_i,
  output logic [   gr_ldpc_pkg::ApbDataWidth-1:0] prdata_o,
  output logic                                    pready_o,
  output logic                                    pslverr_o,
  // soft input
  input  logic                                    s_axis_llr_tvalid_i,
  output logic                                    s_axis_llr_tready_o,
  input  logic [  gr_ldpc_pkg::AxisDataWidth-1:0] s_axis_llr_tdata_i,
  input  logic [         gr_ldpc_pkg::TagWidth:0] s_axis_llr_tuser_i,
  input  logic                                    s_axis_llr_tlast_i,
  // decoded bits
  output logic                                    m_axis_dec_tvalid_o,
  input  logic                                    m_axis_dec_tready_i,
  output logic [  gr_ldpc_pkg::AxisDataWidth-1:0] m_axis_dec_tdata_o,
  output logic [gr_ldpc_pkg::AxisDataWidth/8-1:0] m_axis_dec_tkeep_o,
  output logic [       gr_ldpc_pkg::TagWidth-1:0] m_axis_dec_tuser_o,
  output logic                                    m_axis_dec_tlast_o,
  output logic                                    irq_o
);

  import gr_ldpc_pkg::*;

  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned EntryAddrWidth = CodeSlotWidth + EntryWidth;
  localparam int unsigned CtxLevelWidth = $clog2(CFG.ctx_depth + 1);

  typedef llr_t [Lanes-1:0] llr_vec_t;
  typedef logic [Lanes-1:0] bit_vec_t;

  // RESET

  logic rst_n;
  logic apb_ready;

  gr_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n),
    .ready_o(apb_ready)
  );

  // REGISTERS

  logic                             abort;
  logic                             push_valid;
  ctx_t                             push_ctx;
  seq_t                             push_seq;
  logic                             push_ready;
  tag_t                             query_tag;
  logic                             query_pending;
  logic       [CtxLevelWidth-1:0]   ctx_level;
  logic                             code_req_valid;
  code_req_t                        code_req;
  code_rsp_t                        code_rsp;
  logic                             code_invalid;
  logic                             status_valid;
  logic                             status_ready;
  status_t                          status;
  logic                             discard;
  logic                             loading;
  logic                             decoding;
  logic                             output_busy;

  gr_ldpc_regs #(
    .CFG       (CFG),
    .ctx_t     (ctx_t),
    .status_t  (status_t),
    .code_req_t(code_req_t),
    .code_rsp_t(code_rsp_t)
  ) u_regs (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .ready_i         (apb_ready),
    .psel_i          (psel_i),
    .penable_i       (penable_i),
    .pwrite_i        (pwrite_i),
    .paddr_i         (paddr_i),
    .pwdata_i        (pwdata_i),
    .pstrb_i         (pstrb_i),
    .pprot_i         (pprot_i),
    .prdata_o        (prdata_o),
    .pready_o        (pready_o),
    .pslverr_o       (pslverr_o),
    .abort_o         (abort),
    .push_valid_o    (push_valid),
    .push_ctx_o      (push_ctx),
    .push_seq_o      (push_seq),
    .push_ready_i    (push_ready),
    .query_tag_o     (query_tag),
    .query_pending_i (query_pending),
    .ctx_level_i     (ctx_level),
    .code_req_valid_o(code_req_valid),
    .code_req_o      (code_req),
    .code_rsp_i      (code_rsp),
    .code_invalid_i  (code_invalid),
    .status_valid_i  (status_valid),
    .status_ready_o  (status_ready),
    .status_i        (status),
    .discard_i       (discard),
    .loading_i       (loading),
    .decoding_i      (decoding),
    .output_busy_i   (output_busy),
    .irq_o           (irq_o)
  );

  // CODE TABLE

  slot_info_t [CodeSlots-1:0]      slot_info;
  logic                            use_dec;
  code_slot_t                      use_dec_slot;
  logic                            entry_re;
  logic       [EntryAddrWidth-1:0] entry_raddr;
  entry_t                          entry;

  gr_ldpc_code #(
    .CFG        (CFG),
    .code_req_t (code_req_t),
    .code_rsp_t (code_rsp_t),
    .slot_info_t(slot_info_t),
    .entry_t    (entry_t)
  ) u_code (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .req_valid_i   (code_req_valid),
    .req_i         (code_req),
    .rsp_o         (code_rsp),
    .invalid_o     (code_invalid),
    .use_inc_i     (push_valid),
    .use_inc_slot_i(push_ctx.code),
    .use_dec_i     (use_dec),
    .use_dec_slot_i(use_dec_slot),
    .slot_info_o   (slot_info),
    .entry_re_i    (entry_re),
    .entry_raddr_i (entry_raddr),
    .entry_o       (entry)
  );

  // FRONT END

  logic             rec_valid;
  logic             rec_ready;
  rec_t             rec;
  logic             job_valid;
  logic             job_ready;
  job_t             job;
  logic             in_re;
  logic             in_slot;
  col_t             in_col;
  llr_vec_t         in_rdata;
  logic             in_release;
  logic             in_release_slot;

  gr_ldpc_front #(
    .CFG        (CFG),
    .ctx_t      (ctx_t),
    .slot_info_t(slot_info_t),
    .job_t      (job_t),
    .rec_t      (rec_t)
  ) u_front (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .abort_i          (abort),
    .push_valid_i     (push_valid),
    .push_ctx_i       (push_ctx),
    .push_seq_i       (push_seq),
    .push_ready_o     (push_ready),
    .query_tag_i      (query_tag),
    .query_pending_o  (query_pending),
    .level_o          (ctx_level),
    .slot_info_i      (slot_info),
    .s_axis_tvalid_i  (s_axis_llr_tvalid_i),
    .s_axis_tready_o  (s_axis_llr_tready_o),
    .s_axis_tdata_i   (s_axis_llr_tdata_i),
    .s_axis_tuser_i   (s_axis_llr_tuser_i),
    .s_axis_tlast_i   (s_axis_llr_tlast_i),
    .discard_o        (discard),
    .rec_valid_o      (rec_valid),
    .rec_ready_i      (rec_ready),
    .rec_o            (rec),
    .job_valid_o      (job_valid),
    .job_ready_i      (job_ready),
    .job_o            (job),
    .in_re_i          (in_re),
    .in_slot_i        (in_slot),
    .in_col_i         (in_col),
    .in_rdata_o       (in_rdata),
    .in_release_i     (in_release),
    .in_release_slot_i(in_release_slot),
    .loading_o        (loading)
  );

  // DECODER CORE

  logic     done_valid;
  done_t    done;
  logic     hd_re;
  hd_buf_t  hd_rbuf;
  col_t     hd_rcol;
  bit_vec_t hd_rdata;
  logic     hd_free;
  hd_buf_t  hd_free_buf;

  gr_ldpc_core #(
    .CFG    (CFG),
    .job_t  (job_t),
    .entry_t(entry_t),
    .done_t (done_t),
    .etag_t (etag_t)
  ) u_core (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .abort_i          (abort),
    .job_valid_i      (job_valid),
    .job_ready_o      (job_ready),
    .job_i            (job),
    .in_re_o          (in_re),
    .in_slot_o        (in_slot),
    .in_col_o         (in_col),
    .in_rdata_i       (in_rdata),
    .in_release_o     (in_release),
    .in_release_slot_o(in_release_slot),
    .entry_re_o       (entry_re),
    .entry_raddr_o    (entry_raddr),
    .entry_i          (entry),
    .done_valid_o     (done_valid),
    .done_o           (done),
    .hd_re_i          (hd_re),
    .hd_buf_i         (hd_rbuf),
    .hd_col_i         (hd_rcol),
    .hd_rdata_o       (hd_rdata),
    .hd_free_i        (hd_free),
    .hd_free_buf_i    (hd_free_buf),
    .decoding_o       (decoding)
  );

  // OUTPUT STAGE

  gr_ldpc_out #(
    .CFG     (CFG),
    .rec_t   (rec_t),
    .done_t  (done_t),
    .status_t(status_t)
  ) u_out (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .rec_valid_i    (rec_valid),
    .rec_ready_o    (rec_ready),
    .rec_i          (rec),
    .done_valid_i   (done_valid),
    .done_i         (done),
    .hd_re_o        (hd_re),
    .hd_buf_o       (hd_rbuf),
    .hd_col_o       (hd_rcol),
    .hd_rdata_i     (hd_rdata),
    .hd_free_o      (hd_free),
    .hd_free_buf_o  (hd_free_buf),
    .m_axis_tvalid_o(m_axis_dec_tvalid_o),
    .m_axis_tready_i(m_axis_dec_tready_i),
    .m_axis_tdata_o (m_axis_dec_tdata_o),
    .m_axis_tkeep_o (m_axis_dec_tkeep_o),
    .m_axis_tuser_o (m_axis_dec_tuser_o),
    .m_axis_tlast_o (m_axis_dec_tlast_o),
    .status_valid_o (status_valid),
    .status_ready_i (status_ready),
    .status_o       (status),
    .use_dec_o      (use_dec),
    .use_dec_slot_o (use_dec_slot),
    .busy_o         (output_busy)
  );

  // ASSERTIONS

`ifndef SYNTHESIS
  a_stream_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_n |-> !s_axis_llr_tready_o && !m_axis_dec_tvalid_o);

  a_rec_with_job :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      job_valid && job_ready |-> rec_valid && rec_ready && rec.decoded);

  if (CFG.lanes < 1 || CFG.lanes > MaxLanes) begin : g_lanes_check
    $error("CFG.lanes must be 1 .. 96");
  end
`endif

endmodule
