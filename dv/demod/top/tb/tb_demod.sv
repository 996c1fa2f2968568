// Demodulator top with integer build parameters and port names for the testbench drivers.
module tb_demod
  import gr_dmd_pkg::*;
#(
  parameter int unsigned Carriers     = 16,
  parameter int unsigned CounterWidth = 32
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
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
  input  logic                      s_axis_tvalid,
  output logic                      s_axis_tready,
  input  logic [   AxisInWidth-1:0] s_axis_tdata,
  input  logic [  CarrierWidth-1:0] s_axis_tid,
  input  logic                      s_axis_tuser,
  output logic                      m_axis_tvalid,
  input  logic                      m_axis_tready,
  output logic [  AxisOutWidth-1:0] m_axis_tdata,
  output logic [AxisOutWidth/8-1:0] m_axis_tkeep,
  output logic [  CarrierWidth-1:0] m_axis_tid,
  output logic [        TagWidth:0] m_axis_tuser,
  output logic                      m_axis_tlast,
  output logic                      irq_o
);

  function automatic gr_dmd_cfg_t build_cfg();
    gr_dmd_cfg_t cfg;
    cfg = GR_DMD_CFG;
    cfg.carriers = Carriers;
    cfg.counter_width = CounterWidth;
    return cfg;
  endfunction

  localparam gr_dmd_cfg_t Cfg = build_cfg();

  gr_tdma_demod #(
    .CFG(Cfg)
  ) u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .psel_i                (apb_psel),
      .penable_i             (apb_penable),
      .pwrite_i              (apb_pwrite),
      .paddr_i               (apb_paddr),
      .pwdata_i              (apb_pwdata),
      .pstrb_i               (apb_pstrb),
      .pprot_i               (apb_pprot),
      .prdata_o              (apb_prdata),
      .pready_o              (apb_pready),
      .pslverr_o             (apb_pslverr),
      .s_axis_sample_tvalid_i(s_axis_tvalid),
      .s_axis_sample_tready_o(s_axis_tready),
      .s_axis_sample_tdata_i (s_axis_tdata),
      .s_axis_sample_tid_i   (s_axis_tid),
      .s_axis_sample_tuser_i (s_axis_tuser),
      .m_axis_soft_tvalid_o  (m_axis_tvalid),
      .m_axis_soft_tready_i  (m_axis_tready),
      .m_axis_soft_tdata_o   (m_axis_tdata),
      .m_axis_soft_tkeep_o   (m_axis_tkeep),
      .m_axis_soft_tid_o     (m_axis_tid),
      .m_axis_soft_tuser_o   (m_axis_tuser),
      .m_axis_soft_tlast_o   (m_axis_tlast),
      .irq_o                 (irq_o)
  );

endmodule
