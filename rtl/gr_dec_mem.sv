// Ping-pong decision memory, written beside the exchange words and read by the output stage.
module gr_dec_mem
  import gr_ctc_pkg::*;
#(
  parameter  gr_ctc_cfg_t CFG          = GR_CFG_UNIT,
  parameter  type         dec_rd_req_t = gr_ctc_pkg::dec_rd_req_t,
  parameter  type         dec_rd_rsp_t = gr_ctc_pkg::dec_rd_rsp_t,
  localparam int unsigned Windows      = CFG.windows,
  localparam int unsigned BankDepth    = CFG.n_max / CFG.windows,
  localparam int unsigned OffsetWidth  = (BankDepth > 1) ? $clog2(BankDepth) : 1
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  // writes, one a bank a cycle
  input  logic                          wr_buf_i,
  input  logic                          wr_en_i    [Windows],
  input  logic        [OffsetWidth-1:0] wr_offset_i[Windows],
  input  logic        [            1:0] wr_dec_i   [Windows],  // {x1, x2}
  // output stage
  input  logic                          rd_valid_i,
  input  dec_rd_req_t                   rd_req_i,
  output dec_rd_rsp_t                   rd_rsp_o
);

  localparam int unsigned CouplesPerWord = 8;
  localparam int unsigned WordBits = 2 * CouplesPerWord;
  localparam int unsigned WordDepth = (BankDepth + CouplesPerWord - 1) / CouplesPerWord;
  localparam int unsigned WordAddrWidth = (WordDepth > 1) ? $clog2(WordDepth) : 1;
  localparam int unsigned SlotWidth = $clog2(CouplesPerWord);
  localparam int unsigned IndexWidth = (Windows > 1) ? $clog2(Windows) : 1;
  localparam int unsigned Buffers = 2;
  localparam int unsigned RamDepth = Buffers * (1 << WordAddrWidth);
  localparam int unsigned RamAddrWidth = WordAddrWidth + 1;

  typedef logic [WordAddrWidth-1:0] word_addr_t;
  typedef logic [RamAddrWidth-1:0] ram_addr_t;  // {half, word}
  typedef logic [WordBits-1:0] word_t;
  typedef logic [IndexWidth-1:0] index_t;

  ram_addr_t   rd_addr;
  index_t      rd_bank_q;
  word_t       rd_word   [Windows];
  dec_rd_rsp_t rsp_d;
  dec_rd_rsp_t rsp_q;

  assign rd_addr = {rd_req_i.buf_sel, word_addr_t'(rd_req_i.offset >> SlotWidth)};

  // BANKS

  // One RAM a bank, with the half as the top address bit
  for (genvar b = 0; b < Windows; b++) begin : g_bank
    logic                      read;
    logic      [SlotWidth-1:0] slot;
    ram_addr_t                 waddr;
    word_t                     wdata;
    word_t                     wmask;

    // Couple i sits in bits 2i+1:2i with x1 in the lower bit, the reverse of the exchange word.
    assign slot  = wr_offset_i[b][SlotWidth-1:0];
    assign waddr = {wr_buf_i, word_addr_t'(wr_offset_i[b] >> SlotWidth)};
    assign wdata = {CouplesPerWord{wr_dec_i[b][0], wr_dec_i[b][1]}};
    assign wmask = word_t'(2'b11) << {slot, 1'b0};
    assign read  = rd_valid_i && rd_req_i.bank == bank_t'(b);

    // No collision handling, as the decoder writes its own half and the reader a finished one.
    gr_ram_2p #(
      .DEPTH(RamDepth),
      .WIDTH(WordBits)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_en_i[b]),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .wmask_i(wmask),
      .re_i   (read),
      .raddr_i(rd_addr),
      .rdata_o(rd_word[b])
    );
  end

  // READ RETURN

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= '0;
    end else if (rd_valid_i) begin
      rd_bank_q <= index_t'(rd_req_i.bank);
    end
  end

  always_comb begin
    rsp_d = '0;
    rsp_d.bits = rd_word[rd_bank_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
    end
  end

  assign rd_rsp_o = rsp_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  if (DecRdLatency != 2) begin : g_latency_check
    $error("the read path has two register stages, DecRdLatency must be 2");
  end

  a_rd_offset_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_i |-> rd_req_i.offset[SlotWidth-1:0] == '0);

  a_rd_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_i |-> int'(rd_req_i.bank) < Windows && int'(rd_req_i.offset) < BankDepth);

  for (genvar b = 0; b < Windows; b++) begin : g_write_assert
    a_wr_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_en_i[b] |-> int'(wr_offset_i[b]) < BankDepth);
  end
`endif

endmodule
