// Ping-pong input memory, one single-port RAM per buffer and window bank, two couples a word.
module gr_input_mem #(
  parameter  gr_ctc_pkg::gr_ctc_cfg_t CFG      = gr_ctc_pkg::GR_CFG_UNIT,
  parameter  type                     wr_req_t = gr_ctc_pkg::in_wr_req_t,
  parameter  type                     rd_req_t = gr_ctc_pkg::in_rd_req_t,
  parameter  type                     rd_rsp_t = gr_ctc_pkg::in_rd_rsp_t,
  localparam int unsigned             W        = CFG.windows
) (
  input  logic    clk_i,
  input  logic    rst_ni,
  // loader writes
  input  logic    wr_valid_i,
  input  wr_req_t wr_req_i,
  // window reads of the decoding buffer
  input  logic    rd_buf_i,
  input  logic    rd_valid_i[W],
  input  rd_req_t rd_req_i  [W],
  output rd_rsp_t rd_rsp_o  [W]
);

  import gr_ctc_pkg::*;

  localparam int unsigned NumBuffers = 2;
  localparam int unsigned CouplesPerWord = 2;
  localparam int unsigned CoupleBits = $bits(couple_in_t);
  localparam int unsigned WordBits = CouplesPerWord * CoupleBits;
  localparam int unsigned Words = CFG.n_max / W / CouplesPerWord;
  localparam int unsigned WordAddrWidth = (Words > 1) ? $clog2(Words) : 1;

  typedef logic [WordAddrWidth-1:0] word_addr_t;

  logic       [WordBits-1:0] wr_word;
  logic       [WordBits-1:0] wr_mask;
  word_addr_t                wr_addr;

  // WRITE WORD

  assign wr_word = {wr_req_i.couple1, wr_req_i.couple0};
  assign wr_mask = {{CoupleBits{wr_req_i.valid[1]}}, {CoupleBits{wr_req_i.valid[0]}}};
  assign wr_addr = word_addr_t'(wr_req_i.offset >> 1);

  for (genvar w = 0; w < W; w++) begin : g_bank

    logic                      rd_buf_q;
    logic                      rd_odd_q;
    logic       [WordBits-1:0] rdata    [NumBuffers];
    word_addr_t                rd_addr;
    rd_rsp_t                   rsp_q;

    assign rd_addr = word_addr_t'(rd_req_i[w].offset >> 1);

    for (genvar b = 0; b < NumBuffers; b++) begin : g_buffer
      logic write;
      logic read;

      // Buffer ownership keeps the loader and the windows on different buffers.
      assign write = wr_valid_i && wr_req_i.buf_sel == 1'(b) && wr_req_i.bank == bank_t'(w);
      assign read  = rd_valid_i[w] && rd_buf_i == 1'(b);

      gr_ram_1p #(
        .DEPTH(Words),
        .WIDTH(WordBits)
      ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (write || read),
        .we_i   (write),
        .addr_i (write ? wr_addr : rd_addr),
        .wdata_i(wr_word),
        .wmask_i(wr_mask),
        .rdata_o(rdata[b])
      );

`ifndef SYNTHESIS
      a_no_collision :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(write && read))
      else $error("loader write meets a window read on buffer %0d bank %0d", b, w);
`endif
    end

    // READ PIPELINE

    always_ff @(posedge clk_i) begin
      if (rd_valid_i[w]) begin
        rd_buf_q <= rd_buf_i;
        rd_odd_q <= rd_req_i[w].offset[0];
      end
      rsp_q.couple <= rd_odd_q ? rdata[rd_buf_q][WordBits-1:CoupleBits]
                               : rdata[rd_buf_q][CoupleBits-1:0];
    end

    assign rd_rsp_o[w] = rsp_q;

`ifndef SYNTHESIS
    a_read_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_valid_i[w] |-> int'(rd_req_i[w].offset) < Words * CouplesPerWord);
`endif
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  a_write_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |-> int'(wr_req_i.bank) < W);

  a_write_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_i |-> int'(wr_req_i.offset) < Words * CouplesPerWord && !wr_req_i.offset[0]);
`endif

endmodule
