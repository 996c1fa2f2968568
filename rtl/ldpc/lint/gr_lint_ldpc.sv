// Lint top of the LDPC decoder with a chosen lane count.
module gr_lint_ldpc
  import gr_ldpc_pkg::*;
#(
  parameter int unsigned Lanes = 96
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
  input  logic                      s_axis_llr_tvalid_i,
  output logic                      s_axis_llr_tready_o,
  input  logic [ AxisDataWidth-1:0] s_axis_llr_tdata_i,
  input  logic [        TagWidth:0] s_axis_llr_tuser_i,
  input  logic                      s_axis_llr_tlast_i,
  output logic                      m_axis_dec_tvalid_o,
  input  logic                      m_axis_dec_tready_i,
  output logic [ AxisDataWidth-1:0] m_axis_dec_tdata_o,
  output logic [AxisDataWidth/8-1:0] m_axis_dec_tkeep_o,
  output logic [      TagWidth-1:0] m_axis_dec_tuser_o,
  output logic                      m_axis_dec_tlast_o,
  output logic                      irq_o
);

  function automatic gr_ldpc_cfg_t ldpc_cfg(int unsigned lanes);
    gr_ldpc_cfg_t cfg = GR_LDPC_CFG;
    cfg.lanes = lanes;
    return cfg;
  endfunction

  gr_ldpc_dec #(
    .CFG(ldpc_cfg(Lanes))
  ) u_dec (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .psel_i             (psel_i),
    .penable_i          (penable_i),
    .pwrite_i           (pwrite_i),
    .paddr_i            (paddr_i),
    .pwdata_i           (pwdata_i),
    .pstrb_i            (pstrb_i),
    .pprot_i            (pprot_i),
    .prdata_o           (prdata_o),
    .pready_o           (pready_o),
    .pslverr_o          (pslverr_o),
    .s_axis_llr_tvalid_i(s_axis_llr_tvalid_i),
    .s_axis_llr_tready_o(s_axis_llr_tready_o),
    .s_axis_llr_tdata_i (s_axis_llr_tdata_i),
    .s_axis_llr_tuser_i (s_axis_llr_tuser_i),
    .s_axis_llr_tlast_i (s_axis_llr_tlast_i),
    .m_axis_dec_tvalid_o(m_axis_dec_tvalid_o),
    .m_axis_dec_tready_i(m_axis_dec_tready_i),
    .m_axis_dec_tdata_o (m_axis_dec_tdata_o),
    .m_axis_dec_tkeep_o (m_axis_dec_tkeep_o),
    .m_axis_dec_tuser_o (m_axis_dec_tuser_o),
    .m_axis_dec_tlast_o (m_axis_dec_tlast_o),
    .irq_o              (irq_o)
  );

endmodule
