// Test top for the DMA write side: output writer, status writer and write port, with a slot table.
module tb_dma_wr
  import gr_ctc_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       quiesce_i,
  // decoded stream
  input  logic                       s_axis_tvalid,
  output logic                       s_axis_tready,
  input  logic [  AxisDataWidth-1:0] s_axis_tdata,
  input  logic [AxisDataWidth/8-1:0] s_axis_tkeep,
  input  logic [       TagWidth-1:0] s_axis_tuser,
  input  logic                       s_axis_tlast,
  // status words
  input  logic                       status_valid_i,
  output logic                       status_ready_o,
  input  logic [               31:0] status_i,
  // slot table write
  input  logic                       slot_we_i,
  input  logic [   DmaSlotWidth-1:0] slot_index_i,
  input  logic [   AxiAddrWidth-1:0] slot_out_addr_i,
  input  logic [   AxiAddrWidth-1:0] slot_status_addr_i,
  input  logic                       slot_post_i,
  // status FIFO side, completion and state
  output logic                       post_valid_o,
  input  logic                       post_ready_i,
  output logic [               31:0] post_o,
  output logic                       free_o,
  output logic                       done_valid_o,
  output logic                       done_error_o,
  output logic                       busy_o,
  output logic                       idle_o,
  // AXI4 write channels
  output logic                       m_axi_awvalid,
  input  logic                       m_axi_awready,
  output logic [     AxiIdWidth-1:0] m_axi_awid,
  output logic [   AxiAddrWidth-1:0] m_axi_awaddr,
  output logic [    AxiLenWidth-1:0] m_axi_awlen,
  output logic [                2:0] m_axi_awsize,
  output logic [                1:0] m_axi_awburst,
  output logic                       m_axi_awlock,
  output logic [                3:0] m_axi_awcache,
  output logic [                2:0] m_axi_awprot,
  output logic [                3:0] m_axi_awqos,
  output logic [                3:0] m_axi_awregion,
  output logic                       m_axi_wvalid,
  input  logic                       m_axi_wready,
  output logic [   AxiDataWidth-1:0] m_axi_wdata,
  output logic [   AxiStrbWidth-1:0] m_axi_wstrb,
  output logic                       m_axi_wlast,
  input  logic                       m_axi_bvalid,
  output logic                       m_axi_bready,
  input  logic [     AxiIdWidth-1:0] m_axi_bid,
  input  logic [                1:0] m_axi_bresp
);

  localparam gr_ctc_cfg_t Cfg = GR_CFG_GATEWAY;

  // SLOT TABLE

  dma_slot_t slots_q     [DmaSlots];
  slot_t     wr_slot;
  slot_t     status_slot;

  always_ff @(posedge clk_i) begin
    if (slot_we_i) begin
      slots_q[slot_index_i]             <= '0;
      slots_q[slot_index_i].out_addr    <= slot_out_addr_i[AxiAddrWidth-1:4];
      slots_q[slot_index_i].status_addr <= slot_status_addr_i[AxiAddrWidth-1:4];
      slots_q[slot_index_i].post        <= slot_post_i;
    end
  end

  // UNITS

  logic          req_valid   [2];
  logic          req_ready   [2];
  dma_addr_req_t req         [2];
  logic          w_valid     [2];
  logic          w_ready     [2];
  dma_wr_beat_t  w_beat      [2];
  logic          b_valid     [2];
  logic          b_error     [2];
  logic          wr_busy;
  logic          status_busy;
  status_t       post;

  gr_dma_wr #(
    .CFG(Cfg)
  ) u_wr (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .quiesce_i      (quiesce_i),
    .s_axis_tvalid_i(s_axis_tvalid),
    .s_axis_tready_o(s_axis_tready),
    .s_axis_tdata_i (s_axis_tdata),
    .s_axis_tkeep_i (s_axis_tkeep),
    .s_axis_tuser_i (s_axis_tuser),
    .s_axis_tlast_i (s_axis_tlast),
    .slot_o         (wr_slot),
    .slot_i         (slots_q[wr_slot]),
    .aw_valid_o     (req_valid[0]),
    .aw_ready_i     (req_ready[0]),
    .aw_req_o       (req[0]),
    .w_valid_o      (w_valid[0]),
    .w_ready_i      (w_ready[0]),
    .w_beat_o       (w_beat[0]),
    .b_valid_i      (b_valid[0]),
    .b_error_i      (b_error[0]),
    .done_valid_o   (done_valid_o),
    .done_error_o   (done_error_o),
    .busy_o         (wr_busy)
  );

  gr_dma_status #(
    .CFG(Cfg)
  ) u_status (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .quiesce_i     (quiesce_i),
    .status_valid_i(status_valid_i),
    .status_ready_o(status_ready_o),
    .status_i      (status_t'(status_i)),
    .done_valid_i  (done_valid_o),
    .done_error_i  (done_error_o),
    .slot_o        (status_slot),
    .slot_i        (slots_q[status_slot]),
    .aw_valid_o    (req_valid[1]),
    .aw_ready_i    (req_ready[1]),
    .aw_req_o      (req[1]),
    .w_valid_o     (w_valid[1]),
    .w_ready_i     (w_ready[1]),
    .w_beat_o      (w_beat[1]),
    .b_valid_i     (b_valid[1]),
    .b_error_i     (b_error[1]),
    .post_valid_o  (post_valid_o),
    .post_ready_i  (post_ready_i),
    .post_o        (post),
    .free_o        (free_o),
    .busy_o        (status_busy)
  );

  assign post_o = post;
  assign busy_o = wr_busy || status_busy;

  gr_dma_wr_port #(
    .CFG(Cfg)
  ) u_port (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .req_valid_i     (req_valid),
    .req_ready_o     (req_ready),
    .req_i           (req),
    .w_valid_i       (w_valid),
    .w_ready_o       (w_ready),
    .w_beat_i        (w_beat),
    .b_valid_o       (b_valid),
    .b_error_o       (b_error),
    .m_axi_awvalid_o (m_axi_awvalid),
    .m_axi_awready_i (m_axi_awready),
    .m_axi_awid_o    (m_axi_awid),
    .m_axi_awaddr_o  (m_axi_awaddr),
    .m_axi_awlen_o   (m_axi_awlen),
    .m_axi_awsize_o  (m_axi_awsize),
    .m_axi_awburst_o (m_axi_awburst),
    .m_axi_awlock_o  (m_axi_awlock),
    .m_axi_awcache_o (m_axi_awcache),
    .m_axi_awprot_o  (m_axi_awprot),
    .m_axi_awqos_o   (m_axi_awqos),
    .m_axi_awregion_o(m_axi_awregion),
    .m_axi_wvalid_o  (m_axi_wvalid),
    .m_axi_wready_i  (m_axi_wready),
    .m_axi_wdata_o   (m_axi_wdata),
    .m_axi_wstrb_o   (m_axi_wstrb),
    .m_axi_wlast_o   (m_axi_wlast),
    .m_axi_bvalid_i  (m_axi_bvalid),
    .m_axi_bready_o  (m_axi_bready),
    .m_axi_bid_i     (m_axi_bid),
    .m_axi_bresp_i   (m_axi_bresp),
    .idle_o          (idle_o)
  );

endmodule
