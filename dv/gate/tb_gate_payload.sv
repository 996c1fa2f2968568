// Synthesized payload netlist under the port names of the top-level testbench.
module tb_gate_payload #(
  localparam int unsigned ApbAddrWidth  = 12,
  localparam int unsigned ApbDataWidth  = 32,
  localparam int unsigned AxisDataWidth = 64,
  localparam int unsigned TagWidth      = 8
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       apb_psel,
  input  logic                       apb_penable,
  input  logic                       apb_pwrite,
  input  logic [   ApbAddrWidth-1:0] apb_paddr,
  input  logic [   ApbDataWidth-1:0] apb_pwdata,
  input  logic [ ApbDataWidth/8-1:0] apb_pstrb,
  input  logic [                2:0] apb_pprot,
  output logic [   ApbDataWidth-1:0] apb_prdata,
  output logic                       apb_pready,
  output logic                       apb_pslverr,
  input  logic                       s_axis_tvalid,
  output logic                       s_axis_tready,
  input  logic [  AxisDataWidth-1:0] s_axis_tdata,
  input  logic [         TagWidth:0] s_axis_tuser,
  input  logic                       s_axis_tlast,
  output logic                       m_axis_dec_tvalid,
  input  logic                       m_axis_dec_tready,
  output logic [  AxisDataWidth-1:0] m_axis_dec_tdata,
  output logic [AxisDataWidth/8-1:0] m_axis_dec_tkeep,
  output logic [       TagWidth-1:0] m_axis_dec_tuser,
  output logic                       m_axis_dec_tlast,
  output logic                       m_axis_enc_tvalid,
  input  logic                       m_axis_enc_tready,
  output logic [  AxisDataWidth-1:0] m_axis_enc_tdata,
  output logic [AxisDataWidth/8-1:0] m_axis_enc_tkeep,
  output logic [       TagWidth-1:0] m_axis_enc_tuser,
  output logic                       m_axis_enc_tlast,
  output logic                       irq_o,
  output logic                       obs_wr_any
);

  gr_lint_payload u_dut (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .psel_i             (apb_psel),
    .penable_i          (apb_penable),
    .pwrite_i           (apb_pwrite),
    .paddr_i            (apb_paddr),
    .pwdata_i           (apb_pwdata),
    .pstrb_i            (apb_pstrb),
    .pprot_i            (apb_pprot),
    .prdata_o           (apb_prdata),
    .pready_o           (apb_pready),
    .pslverr_o          (apb_pslverr),
    .s_axis_tvalid_i    (s_axis_tvalid),
    .s_axis_tready_o    (s_axis_tready),
    .s_axis_tdata_i     (s_axis_tdata),
    .s_axis_tuser_i     (s_axis_tuser),
    .s_axis_tlast_i     (s_axis_tlast),
    .m_axis_dec_tvalid_o(m_axis_dec_tvalid),
    .m_axis_dec_tready_i(m_axis_dec_tready),
    .m_axis_dec_tdata_o (m_axis_dec_tdata),
    .m_axis_dec_tkeep_o (m_axis_dec_tkeep),
    .m_axis_dec_tuser_o (m_axis_dec_tuser),
    .m_axis_dec_tlast_o (m_axis_dec_tlast),
    .m_axis_enc_tvalid_o(m_axis_enc_tvalid),
    .m_axis_enc_tready_i(m_axis_enc_tready),
    .m_axis_enc_tdata_o (m_axis_enc_tdata),
    .m_axis_enc_tkeep_o (m_axis_enc_tkeep),
    .m_axis_enc_tuser_o (m_axis_enc_tuser),
    .m_axis_enc_tlast_o (m_axis_enc_tlast),
    .irq_o              (irq_o)
  );

  // The netlist has no exchange observation points, so the monitor of the shared testbench
  // sees no writes and the test checks the ports alone.
  assign obs_wr_any = 1'b0;

endmodule
