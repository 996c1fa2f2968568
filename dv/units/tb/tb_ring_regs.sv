// Test top for the register file of the gateway build, with its ring ports flat for cocotb.
module tb_ring_regs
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
  // descriptor ring
  output logic                      ring_enable_o,
  output logic                      quiesce_o,
  output logic [              63:6] ring_base_o,
  output logic [               8:0] ring_size_o,
  output logic [               7:0] ring_head_o,
  output logic                      ring_reset_o,
  input  logic [               7:0] ring_tail_i,
  input  logic [               7:0] desc_error_index_i,
  input  logic                      desc_error_i,
  input  logic                      dma_idle_i,
  // status posts
  input  logic                      status_valid_i,
  output logic                      status_ready_o,
  input  logic [              31:0] status_i,
  output logic                      push_valid_o,
  output logic                      irq_o
);

  localparam gr_ctc_cfg_t Cfg = GR_CFG_GATEWAY;

  ctx_t push_ctx;
  seq_t push_seq;
  logic abort;
  logic unused_push;

  // The gateway top refuses every CTX_PUSH, so the queue's ready is tied low as there. PREADY
  // is released with the reset, as by the reset synchronizer.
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
    .push_valid_o      (push_valid_o),
    .push_ctx_o        (push_ctx),
    .push_seq_o        (push_seq),
    .push_ready_i      (1'b0),
    .push_tag_pending_i(1'b0),
    .ctx_level_i       ('0),
    .status_valid_i    (status_valid_i),
    .status_ready_o    (status_ready_o),
    .status_i          (status_t'(status_i)),
    .abort_o           (abort),
    .discard_i         (1'b0),
    .loading_i         (1'b0),
    .decoding_i        (1'b0),
    .output_busy_i     (1'b0),
    .encoder_busy_i    (1'b0),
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

  assign unused_push = ^{push_ctx, push_seq, abort};

endmodule
