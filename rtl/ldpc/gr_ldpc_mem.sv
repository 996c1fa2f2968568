// APP and message memories of the two frame slots, and the three hard-decision buffers.
module gr_ldpc_mem
  import gr_ldpc_pkg::*;
#(
  parameter  gr_ldpc_cfg_t CFG   = GR_LDPC_CFG,
  localparam int unsigned  Lanes = CFG.lanes
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  // APP memory, {frame slot, column}
  input  logic                   app_re_i,
  input  logic                   app_rframe_i,
  input  col_t                   app_rcol_i,
  output app_t       [Lanes-1:0] app_rdata_o,
  input  logic                   app_we_i,
  input  logic                   app_wframe_i,
  input  col_t                   app_wcol_i,
  input  app_t       [Lanes-1:0] app_wdata_i,
  // message memory, {frame slot, entry}
  input  logic                   msg_re_i,
  input  logic                   msg_rframe_i,
  input  entry_idx_t             msg_rentry_i,
  output msg_t       [Lanes-1:0] msg_rdata_o,
  input  logic                   msg_we_i,
  input  logic                   msg_wframe_i,
  input  entry_idx_t             msg_wentry_i,
  input  msg_t       [Lanes-1:0] msg_wdata_i,
  // hard decisions, {buffer, column}
  input  logic                   hd_we_i,
  input  hd_buf_t                hd_wbuf_i,
  input  col_t                   hd_wcol_i,
  input  logic       [Lanes-1:0] hd_wdata_i,
  input  logic                   hd_re_i,
  input  hd_buf_t                hd_rbuf_i,
  input  col_t                   hd_rcol_i,
  output logic       [Lanes-1:0] hd_rdata_o
);

  localparam int unsigned AppWordWidth = Lanes * AppWidth;
  localparam int unsigned MsgWordWidth = Lanes * MsgWidth;
  localparam int unsigned AppDepth = FrameSlots * MaxColumns;
  localparam int unsigned MsgDepth = FrameSlots * MaxEntries;
  localparam int unsigned HdDepth = HdBuffers * MaxColumns;
  localparam int unsigned HdAddrWidth = HdBufWidth + ColWidth;

  // APP MEMORY

  // The macros need no collision handling, because the scheduler keeps a read of a column out
  // of the cycle of its write and the two frame slots never share a word.
  gr_ram_2p #(
    .DEPTH(AppDepth),
    .WIDTH(AppWordWidth)
  ) u_app (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (app_we_i),
    .waddr_i({app_wframe_i, app_wcol_i}),
    .wdata_i(app_wdata_i),
    .wmask_i({AppWordWidth{1'b1}}),
    .re_i   (app_re_i),
    .raddr_i({app_rframe_i, app_rcol_i}),
    .rdata_o(app_rdata_o)
  );

  // MESSAGE MEMORY

  gr_ram_2p #(
    .DEPTH(MsgDepth),
    .WIDTH(MsgWordWidth)
  ) u_msg (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (msg_we_i),
    .waddr_i({msg_wframe_i, msg_wentry_i}),
    .wdata_i(msg_wdata_i),
    .wmask_i({MsgWordWidth{1'b1}}),
    .re_i   (msg_re_i),
    .raddr_i({msg_rframe_i, msg_rentry_i}),
    .rdata_o(msg_rdata_o)
  );

  // DECISION BUFFERS

  // Buffer 3 of the address space does not exist. The core writes a running frame's buffer and
  // the output stage reads a finished one.
  logic [HdAddrWidth-1:0] hd_waddr;
  logic [HdAddrWidth-1:0] hd_raddr;

  assign hd_waddr = {hd_wbuf_i, hd_wcol_i};
  assign hd_raddr = {hd_rbuf_i, hd_rcol_i};

  gr_ram_2p #(
    .DEPTH(HdDepth),
    .WIDTH(Lanes)
  ) u_hd (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (hd_we_i),
    .waddr_i(hd_waddr),
    .wdata_i(hd_wdata_i),
    .wmask_i({Lanes{1'b1}}),
    .re_i   (hd_re_i),
    .raddr_i(hd_raddr),
    .rdata_o(hd_rdata_o)
  );

  // ASSERTIONS

`ifndef SYNTHESIS
  a_app_no_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      app_we_i && app_re_i |-> {app_wframe_i, app_wcol_i} != {app_rframe_i, app_rcol_i});

  a_msg_no_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      msg_we_i && msg_re_i |-> {msg_wframe_i, msg_wentry_i} != {msg_rframe_i, msg_rentry_i});

  a_hd_no_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hd_we_i && hd_re_i |-> hd_waddr != hd_raddr);

  a_hd_write_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hd_we_i |-> 32'(hd_wbuf_i) < HdBuffers);

  a_hd_read_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hd_re_i |-> 32'(hd_rbuf_i) < HdBuffers);
`endif

endmodule
