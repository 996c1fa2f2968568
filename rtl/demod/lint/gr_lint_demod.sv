// Lint top of the demodulator with a chosen carrier count and counter width.
module gr_lint_demod
  import gr_dmd_pkg::*;
#(
  parameter int unsigned Carriers     = 16,
  parameter int unsigned CounterWidth = 32
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      psel_i,
  input  logic                      penable_i,
  input  logic                      pwrite_i,
  input  logic [  ApbAddrWidth-1:0] paddr_i,
  input  logic [  ApbDataWidth-1:0] pwdata_i,
  input  logic [ApbDataWidth/8-1:0] pstrb_i,
  input  logic [               2:0] pprot_i,
  output logic [  ApbDataWidth-1:0] prdata_o,
  output logic                      pready_o,
  output logic                      pslverr_o,
  input  logic                      s_axis_sample_tvalid_i,
  output logic                      s_axis_sample_tready_o,
  input  logic [   AxisInWidth-1:0] s_axis_sample_tdata_i,
  input  logic [  CarrierWidth-1:0] s_axis_sample_tid_i,
  input  logic                      s_axis_sample_tuser_i,
  output logic                      m_axis_soft_tvalid_o,
  input  logic                      m_axis_soft_tready_i,
  output logic [  AxisOutWidth-1:0] m_axis_soft_tdata_o,
  output logic [AxisOutWidth/8-1:0] m_axis_soft_tkeep_o,
  output logic [  CarrierWidth-1:0] m_axis_soft_tid_o,
  output logic [        TagWidth:0] m_axis_soft_tuser_o,
  output logic                      m_axis_soft_tlast_o,
  output logic                      irq_o
);

  function automatic gr_dmd_cfg_t demod_cfg(int unsigned carriers, int unsigned counter_width);
    gr_dmd_cfg_t cfg = GR_DMD_CFG;
    cfg.carriers = carriers;
    cfg.counter_width = counter_width;
    return cfg;
  endfunction

  gr_tdma_demod #(
    .CFG(demod_cfg(Carriers, CounterWidth))
  ) u_demod (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .psel_i                (psel_i),
    .penable_i             (penable_i),
    .pwrite_i              (pwrite_i),
    .paddr_i               (paddr_i),
    .pwdata_i              (pwdata_i),
    .pstrb_i               (pstrb_i),
    .pprot_i               (pprot_i),
    .prdata_o              (prdata_o),
    .pready_o              (pready_o),
    .pslverr_o             (pslverr_o),
    .s_axis_sample_tvalid_i(s_axis_sample_tvalid_i),
    .s_axis_sample_tready_o(s_axis_sample_tready_o),
    .s_axis_sample_tdata_i (s_axis_sample_tdata_i),
    .s_axis_sample_tid_i   (s_axis_sample_tid_i),
    .s_axis_sample_tuser_i (s_axis_sample_tuser_i),
    .m_axis_soft_tvalid_o  (m_axis_soft_tvalid_o),
    .m_axis_soft_tready_i  (m_axis_soft_tready_i),
    .m_axis_soft_tdata_o   (m_axis_soft_tdata_o),
    .m_axis_soft_tkeep_o   (m_axis_soft_tkeep_o),
    .m_axis_soft_tid_o     (m_axis_soft_tid_o),
    .m_axis_soft_tuser_o   (m_axis_soft_tuser_o),
    .m_axis_soft_tlast_o   (m_axis_soft_tlast_o),
    .irq_o                 (irq_o)
  );

endmodule
