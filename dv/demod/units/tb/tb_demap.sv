// Test top of the demapper and output stage with flat symbol and close ports.
module tb_demap
  import gr_dmd_pkg::*;
#(
  localparam int unsigned LevelWidth = $clog2(GR_DMD_CFG.out_depth + 1)
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  // symbols
  input  logic                      sym_valid_i,
  output logic                      sym_ready_o,
  input  logic [  CarrierWidth-1:0] sym_carrier_i,
  input  logic [               1:0] sym_kind_i,
  input  logic [               3:0] sym_result_i,
  input  logic [               1:0] sym_modulation_i,
  input  logic [    ScaleWidth-1:0] sym_llr_scale_i,
  input  logic [      TagWidth-1:0] sym_tag_i,
  input  logic [   SymbolWidth-1:0] sym_i_i,
  input  logic [   SymbolWidth-1:0] sym_q_i,
  // soft values
  output logic                      m_tvalid_o,
  input  logic                      m_tready_i,
  output logic [  AxisOutWidth-1:0] m_tdata_o,
  output logic [AxisOutWidth/8-1:0] m_tkeep_o,
  output logic [  CarrierWidth-1:0] m_tid_o,
  output logic [        TagWidth:0] m_tuser_o,
  output logic                      m_tlast_o,
  // closes
  input  logic                      close_allow_i,
  output logic                      close_valid_o,
  output logic [  CarrierWidth-1:0] close_carrier_o,
  output logic [               3:0] close_result_o,
  output logic [     DataWidth-1:0] close_symbols_o,
  output logic [    LevelWidth-1:0] level_o
);

  symbol_t sym;
  close_t  close;

  assign sym = '{
          carrier: sym_carrier_i,
          kind: symbol_kind_e'(sym_kind_i),
          result: result_e'(sym_result_i),
          modulation: modulation_e'(sym_modulation_i),
          llr_scale: sym_llr_scale_i,
          tag: sym_tag_i,
          symbol: '{q: sym_q_i, i: sym_i_i}
      };

  gr_dmd_demap #(
    .CFG(GR_DMD_CFG)
  ) u_demap (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .sym_valid_i  (sym_valid_i),
    .sym_ready_o  (sym_ready_o),
    .sym_i        (sym),
    .m_tvalid_o   (m_tvalid_o),
    .m_tready_i   (m_tready_i),
    .m_tdata_o    (m_tdata_o),
    .m_tkeep_o    (m_tkeep_o),
    .m_tid_o      (m_tid_o),
    .m_tuser_o    (m_tuser_o),
    .m_tlast_o    (m_tlast_o),
    .close_allow_i(close_allow_i),
    .close_valid_o(close_valid_o),
    .close_o      (close),
    .level_o      (level_o)
  );

  assign close_carrier_o = close.carrier;
  assign close_result_o  = close.result;
  assign close_symbols_o = close.symbols;

endmodule
