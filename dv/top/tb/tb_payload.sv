// Payload top with a chosen window count, ports named for the stream and APB drivers.
module tb_payload
  import gr_ctc_pkg::*;
#(
  parameter int unsigned Windows = 1
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic                                  apb_psel,
  input  logic                                  apb_penable,
  input  logic                                  apb_pwrite,
  input  logic  [             ApbAddrWidth-1:0] apb_paddr,
  input  logic  [             ApbDataWidth-1:0] apb_pwdata,
  input  logic  [           ApbDataWidth/8-1:0] apb_pstrb,
  input  logic  [                          2:0] apb_pprot,
  output logic  [             ApbDataWidth-1:0] apb_prdata,
  output logic                                  apb_pready,
  output logic                                  apb_pslverr,
  input  logic                                  s_axis_tvalid,
  output logic                                  s_axis_tready,
  input  logic  [            AxisDataWidth-1:0] s_axis_tdata,
  input  logic  [                   TagWidth:0] s_axis_tuser,
  input  logic                                  s_axis_tlast,
  output logic                                  m_axis_dec_tvalid,
  input  logic                                  m_axis_dec_tready,
  output logic  [            AxisDataWidth-1:0] m_axis_dec_tdata,
  output logic  [          AxisDataWidth/8-1:0] m_axis_dec_tkeep,
  output logic  [                 TagWidth-1:0] m_axis_dec_tuser,
  output logic                                  m_axis_dec_tlast,
  output logic                                  m_axis_enc_tvalid,
  input  logic                                  m_axis_enc_tready,
  output logic  [            AxisDataWidth-1:0] m_axis_enc_tdata,
  output logic  [          AxisDataWidth/8-1:0] m_axis_enc_tkeep,
  output logic  [                 TagWidth-1:0] m_axis_enc_tuser,
  output logic                                  m_axis_enc_tlast,
  output logic                                  irq_o,
  output half_t                                 obs_half,
  output logic                                  obs_wr_any,
  output logic  [                  Windows-1:0] obs_wr_valid,
  output logic  [        Windows*BankWidth-1:0] obs_wr_bank,
  output logic  [      Windows*CoupleWidth-1:0] obs_wr_offset,
  output logic  [Windows*$bits(ext_word_t)-1:0] obs_wr_word
);

  function automatic gr_ctc_cfg_t build_cfg();
    gr_ctc_cfg_t cfg;
    cfg = GR_CFG_PAYLOAD;
    cfg.windows = Windows;
    return cfg;
  endfunction

  localparam gr_ctc_cfg_t Cfg = build_cfg();

  gr_ctc_payload #(
    .CFG(Cfg)
  ) u_dut (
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

  // OBSERVATION POINTS

  assign obs_half   = u_dut.u_engine.u_core.obs_half;

  assign obs_wr_any = |obs_wr_valid;

  for (genvar w = 0; w < Windows; w++) begin : g_obs
    assign obs_wr_valid[w] = u_dut.u_engine.u_core.obs_wr_valid[w];
    assign obs_wr_bank[w*BankWidth+:BankWidth] = u_dut.u_engine.u_core.obs_wr_bank[w];
    assign obs_wr_offset[w*CoupleWidth+:CoupleWidth] = u_dut.u_engine.u_core.obs_wr_offset[w];
    assign obs_wr_word[w*$bits(ext_word_t)+:$bits(ext_word_t)] =
        u_dut.u_engine.u_core.obs_wr_word[w];
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  // Output streams hold a beat until it is taken
  a_dec_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axis_dec_tvalid && !m_axis_dec_tready |=> m_axis_dec_tvalid
      && $stable(
    {m_axis_dec_tdata, m_axis_dec_tkeep, m_axis_dec_tuser, m_axis_dec_tlast}
  ));

  a_enc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axis_enc_tvalid && !m_axis_enc_tready |=> m_axis_enc_tvalid
      && $stable(
    {m_axis_enc_tdata, m_axis_enc_tkeep, m_axis_enc_tuser, m_axis_enc_tlast}
  ));

  // Every beat keeps at least one byte
  a_dec_keep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axis_dec_tvalid |-> m_axis_dec_tkeep != '0);

  a_enc_keep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axis_enc_tvalid |-> m_axis_enc_tkeep != '0);
`endif

endmodule
