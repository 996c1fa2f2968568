// Test top for the register file and the context queue, with flat ports for cocotb.
module tb_fe_regs
  import gr_ctc_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  // APB4
  input  logic                      apb_psel,
  input  logic                      apb_penable,
  input  logic                      apb_pwrite,
  input  logic [  ApbAddrWidth-1:0] apb_paddr,
  input  logic [  ApbDataWidth-1:0] apb_pwdata,
  input  logic [ApbDataWidth/8-1:0] apb_pstrb,
  input  logic [               2:0] apb_pprot,
  output logic [  ApbDataWidth-1:0] apb_prdata,
  output logic                      apb_pready,
  output logic                      apb_pslverr,
  // queue head as seen by setup
  output logic                      ctx_valid_o,
  input  logic                      ctx_ready_i,
  output logic [  $bits(ctx_t)-1:0] ctx_o,
  output logic [      SeqWidth-1:0] seq_o,
  output logic                      ctx_aborted_o,
  // tag releases
  input  logic                      setup_release_i,
  input  logic [      TagWidth-1:0] setup_release_tag_i,
  input  logic                      setup_handoff_i,
  input  logic                      load_release_i,
  input  logic [      TagWidth-1:0] load_release_tag_i,
  input  logic [      TagWidth-1:0] query_tag_i,
  output logic                      query_pending_o,
  // status words and events
  input  logic                      status_valid_i,
  output logic                      status_ready_o,
  input  logic [              31:0] status_i,
  input  logic                      discard_i,
  input  logic [               3:0] busy_i,
  output logic                      abort_o,
  output logic                      irq_o
);

  localparam gr_ctc_cfg_t Cfg = GR_CFG_PAYLOAD;
  localparam int unsigned LevelWidth = $clog2(Cfg.ctx_depth + 1);

  logic                  push_valid;
  logic                  push_ready;
  logic                  push_tag_pending;
  ctx_t                  push_ctx;
  seq_t                  push_seq;
  ctx_t                  ctx;
  logic [LevelWidth-1:0] ctx_level;

  logic                  unused_ring;
  logic [          63:6] ring_base;
  logic [           8:0] ring_size;
  logic [           7:0] ring_head;
  logic                  ring_enable;
  logic                  ring_reset;
  logic                  quiesce;

  // The reset synchronizer releases PREADY and the reset on the same edge, so one input drives
  // both here.
  gr_apb_regs #(
    .CFG(Cfg)
  ) u_regs (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .ready_i           (rst_ni),
    .psel_i            (apb_psel),
    .penable_i         (apb_penable),
    .pwrite_i          (apb_pwrite),
    .paddr_i           (apb_paddr),
    .pwdata_i          (apb_pwdata),
    .pstrb_i           (apb_pstrb),
    .pprot_i           (apb_pprot),
    .prdata_o          (apb_prdata),
    .pready_o          (apb_pready),
    .pslverr_o         (apb_pslverr),
    .push_valid_o      (push_valid),
    .push_ctx_o        (push_ctx),
    .push_seq_o        (push_seq),
    .push_ready_i      (push_ready),
    .push_tag_pending_i(push_tag_pending),
    .ctx_level_i       (ctx_level),
    .status_valid_i    (status_valid_i),
    .status_ready_o    (status_ready_o),
    .status_i          (status_t'(status_i)),
    .abort_o           (abort_o),
    .discard_i         (discard_i),
    .loading_i         (busy_i[0]),
    .decoding_i        (busy_i[1]),
    .output_busy_i     (busy_i[2]),
    .encoder_busy_i    (busy_i[3]),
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

  gr_ctx_queue #(
    .CFG(Cfg)
  ) u_queue (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .abort_i            (abort_o),
    .push_valid_i       (push_valid),
    .push_ready_o       (push_ready),
    .push_ctx_i         (push_ctx),
    .push_seq_i         (push_seq),
    .push_tag_pending_o (push_tag_pending),
    .level_o            (ctx_level),
    .ctx_valid_o        (ctx_valid_o),
    .ctx_ready_i        (ctx_ready_i),
    .ctx_o              (ctx),
    .seq_o              (seq_o),
    .ctx_aborted_o      (ctx_aborted_o),
    .setup_release_i    (setup_release_i),
    .setup_release_tag_i(setup_release_tag_i),
    .setup_handoff_i    (setup_handoff_i),
    .load_release_i     (load_release_i),
    .load_release_tag_i (load_release_tag_i),
    .query_tag_i        (query_tag_i),
    .query_pending_o    (query_pending_o)
  );

  assign ctx_o = ctx;

endmodule
