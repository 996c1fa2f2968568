// Banked extrinsic memory with its crossbars and the decision memory beside it.
module gr_ext_mem
  import gr_ctc_pkg::*;
#(
  parameter  gr_ctc_cfg_t CFG            = GR_CFG_UNIT,
  parameter  type         ext_rd_req_t   = gr_ctc_pkg::ext_rd_req_t,
  parameter  type         ext_rd_rsp_t   = gr_ctc_pkg::ext_rd_rsp_t,
  parameter  type         ext_wr_req_t   = gr_ctc_pkg::ext_wr_req_t,
  parameter  type         dec_rd_req_t   = gr_ctc_pkg::dec_rd_req_t,
  parameter  type         dec_rd_rsp_t   = gr_ctc_pkg::dec_rd_rsp_t,
  parameter  int unsigned RD_QUEUE_DEPTH = 2,
  parameter  int unsigned WR_QUEUE_DEPTH = 4,
  localparam int unsigned Windows        = CFG.windows
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        flush_i,
  input  win_count_t  win_eff_i,
  input  logic        dec_buf_i,
  output logic        idle_o,
  // windows
  input  logic        ext_rd_valid_i    [Windows],
  output logic        ext_rd_ready_o    [Windows],
  input  ext_rd_req_t ext_rd_req_i      [Windows],
  output logic        ext_rd_rsp_valid_o[Windows],
  output ext_rd_rsp_t ext_rd_rsp_o      [Windows],
  input  logic        ext_wr_valid_i    [Windows],
  output logic        ext_wr_ready_o    [Windows],
  input  ext_wr_req_t ext_wr_req_i      [Windows],
  // output stage
  input  logic        dec_rd_valid_i,
  input  dec_rd_req_t dec_rd_req_i,
  output dec_rd_rsp_t dec_rd_rsp_o
);

  localparam int unsigned BankDepth = CFG.n_max / CFG.windows;
  localparam int unsigned OffsetWidth = (BankDepth > 1) ? $clog2(BankDepth) : 1;
  localparam int unsigned WordWidth = $bits(ext_word_t);

  logic                        bank_rd_en    [Windows];
  logic      [OffsetWidth-1:0] bank_rd_offset[Windows];
  ext_word_t                   bank_rd_word  [Windows];
  logic                        bank_wr_en    [Windows];
  logic      [OffsetWidth-1:0] bank_wr_offset[Windows];
  ext_word_t                   bank_wr_word  [Windows];
  logic      [            1:0] bank_wr_dec   [Windows];

  // CROSSBARS

  gr_ext_xbar #(
    .CFG           (CFG),
    .ext_rd_req_t  (ext_rd_req_t),
    .ext_rd_rsp_t  (ext_rd_rsp_t),
    .ext_wr_req_t  (ext_wr_req_t),
    .RD_QUEUE_DEPTH(RD_QUEUE_DEPTH),
    .WR_QUEUE_DEPTH(WR_QUEUE_DEPTH)
  ) u_xbar (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .flush_i           (flush_i),
    .win_eff_i         (win_eff_i),
    .ext_rd_valid_i    (ext_rd_valid_i),
    .ext_rd_ready_o    (ext_rd_ready_o),
    .ext_rd_req_i      (ext_rd_req_i),
    .ext_rd_rsp_valid_o(ext_rd_rsp_valid_o),
    .ext_rd_rsp_o      (ext_rd_rsp_o),
    .ext_wr_valid_i    (ext_wr_valid_i),
    .ext_wr_ready_o    (ext_wr_ready_o),
    .ext_wr_req_i      (ext_wr_req_i),
    .bank_rd_en_o      (bank_rd_en),
    .bank_rd_offset_o  (bank_rd_offset),
    .bank_rd_word_i    (bank_rd_word),
    .bank_wr_en_o      (bank_wr_en),
    .bank_wr_offset_o  (bank_wr_offset),
    .bank_wr_word_o    (bank_wr_word),
    .idle_o            (idle_o)
  );

  // EXCHANGE BANKS

  for (genvar b = 0; b < Windows; b++) begin : g_bank
    gr_ram_2p #(
      .DEPTH(BankDepth),
      .WIDTH(WordWidth)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (bank_wr_en[b]),
      .waddr_i(bank_wr_offset[b]),
      .wdata_i(bank_wr_word[b]),
      .wmask_i({WordWidth{1'b1}}),
      .re_i   (bank_rd_en[b]),
      .raddr_i(bank_rd_offset[b]),
      .rdata_o(bank_rd_word[b])
    );

    assign bank_wr_dec[b] = bank_wr_word[b].dec;
  end

  // DECISIONS

  gr_dec_mem #(
    .CFG         (CFG),
    .dec_rd_req_t(dec_rd_req_t),
    .dec_rd_rsp_t(dec_rd_rsp_t)
  ) u_dec_mem (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .wr_buf_i   (dec_buf_i),
    .wr_en_i    (bank_wr_en),
    .wr_offset_i(bank_wr_offset),
    .wr_dec_i   (bank_wr_dec),
    .rd_valid_i (dec_rd_valid_i),
    .rd_req_i   (dec_rd_req_i),
    .rd_rsp_o   (dec_rd_rsp_o)
  );

  // ASSERTIONS

`ifndef SYNTHESIS
  a_dec_buf_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(dec_buf_i) |-> $past(idle_o));
`endif

endmodule
