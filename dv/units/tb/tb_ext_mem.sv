// Test top of the extrinsic memory with flattened window ports and arbitration monitors.
module tb_ext_mem
  import gr_ctc_pkg::*;
#(
  parameter  int unsigned WINDOWS     = 4,
  parameter  int unsigned N_MAX       = 256,
  localparam int unsigned RdReqBits   = $bits(ext_rd_req_t),
  localparam int unsigned RdRspBits   = $bits(ext_rd_rsp_t),
  localparam int unsigned WrReqBits   = $bits(ext_wr_req_t),
  localparam int unsigned DecReqBits  = $bits(dec_rd_req_t),
  localparam int unsigned DecRspBits  = $bits(dec_rd_rsp_t),
  localparam int unsigned WordBits    = $bits(ext_word_t),
  localparam int unsigned BankDepth   = N_MAX / WINDOWS,
  localparam int unsigned OffsetWidth = (BankDepth > 1) ? $clog2(BankDepth) : 1
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic                           flush_i,
  input  logic [      WinCountWidth-1:0] win_eff_i,
  input  logic                           dec_buf_i,
  output logic                           idle_o,
  input  logic [            WINDOWS-1:0] ext_rd_valid_i,
  output logic [            WINDOWS-1:0] ext_rd_ready_o,
  input  logic [  WINDOWS*RdReqBits-1:0] ext_rd_req_i,
  output logic [            WINDOWS-1:0] ext_rd_rsp_valid_o,
  output logic [  WINDOWS*RdRspBits-1:0] ext_rd_rsp_o,
  input  logic [            WINDOWS-1:0] ext_wr_valid_i,
  output logic [            WINDOWS-1:0] ext_wr_ready_o,
  input  logic [  WINDOWS*WrReqBits-1:0] ext_wr_req_i,
  input  logic                           dec_rd_valid_i,
  input  logic [         DecReqBits-1:0] dec_rd_req_i,
  output logic [         DecRspBits-1:0] dec_rd_rsp_o,
  output logic [            WINDOWS-1:0] mon_rd_head_valid,
  output logic [            WINDOWS-1:0] mon_rd_grant,
  output logic [            WINDOWS-1:0] mon_wr_head_valid,
  output logic [            WINDOWS-1:0] mon_wr_grant,
  output logic [            WINDOWS-1:0] mon_bank_wr_en,
  output logic [WINDOWS*OffsetWidth-1:0] mon_bank_wr_offset,
  output logic [   WINDOWS*WordBits-1:0] mon_bank_wr_word
);

  function automatic gr_ctc_cfg_t make_cfg();
    gr_ctc_cfg_t cfg;
    cfg = GR_CFG_PAYLOAD;
    cfg.windows = WINDOWS;
    cfg.n_max = N_MAX;
    return cfg;
  endfunction

  localparam gr_ctc_cfg_t Cfg = make_cfg();

  logic        rd_valid [WINDOWS];
  logic        rd_ready [WINDOWS];
  ext_rd_req_t rd_req   [WINDOWS];
  logic        rsp_valid[WINDOWS];
  ext_rd_rsp_t rsp      [WINDOWS];
  logic        wr_valid [WINDOWS];
  logic        wr_ready [WINDOWS];
  ext_wr_req_t wr_req   [WINDOWS];
  dec_rd_req_t dec_req;
  dec_rd_rsp_t dec_rsp;

  for (genvar w = 0; w < WINDOWS; w++) begin : g_window
    assign rd_valid[w] = ext_rd_valid_i[w];
    assign rd_req[w] = ext_rd_req_i[w*RdReqBits+:RdReqBits];
    assign ext_rd_ready_o[w] = rd_ready[w];
    assign ext_rd_rsp_valid_o[w] = rsp_valid[w];
    assign ext_rd_rsp_o[w*RdRspBits+:RdRspBits] = rsp[w];
    assign wr_valid[w] = ext_wr_valid_i[w];
    assign wr_req[w] = ext_wr_req_i[w*WrReqBits+:WrReqBits];
    assign ext_wr_ready_o[w] = wr_ready[w];

    assign mon_rd_head_valid[w] = u_dut.u_xbar.rd_head_valid[w];
    assign mon_rd_grant[w] = u_dut.u_xbar.rd_grant[w];
    assign mon_wr_head_valid[w] = u_dut.u_xbar.wr_head_valid[w];
    assign mon_wr_grant[w] = u_dut.u_xbar.wr_grant[w];
    assign mon_bank_wr_en[w] = u_dut.bank_wr_en[w];
    assign mon_bank_wr_offset[w*OffsetWidth+:OffsetWidth] = u_dut.bank_wr_offset[w];
    assign mon_bank_wr_word[w*WordBits+:WordBits] = u_dut.bank_wr_word[w];
  end

  assign dec_req = dec_rd_req_i;
  assign dec_rd_rsp_o = dec_rsp;

  gr_ext_mem #(
    .CFG(Cfg)
  ) u_dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .flush_i           (flush_i),
    .win_eff_i         (win_eff_i),
    .dec_buf_i         (dec_buf_i),
    .idle_o            (idle_o),
    .ext_rd_valid_i    (rd_valid),
    .ext_rd_ready_o    (rd_ready),
    .ext_rd_req_i      (rd_req),
    .ext_rd_rsp_valid_o(rsp_valid),
    .ext_rd_rsp_o      (rsp),
    .ext_wr_valid_i    (wr_valid),
    .ext_wr_ready_o    (wr_ready),
    .ext_wr_req_i      (wr_req),
    .dec_rd_valid_i    (dec_rd_valid_i),
    .dec_rd_req_i      (dec_req),
    .dec_rd_rsp_o      (dec_rsp)
  );

endmodule
