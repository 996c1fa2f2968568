// Gateway DMA: descriptor ring, input reads, output and status writes on one AXI4 master.
module gr_dma #(
  parameter gr_ctc_pkg::gr_ctc_cfg_t CFG      = gr_ctc_pkg::GR_CFG_GATEWAY,
  parameter type                     ctx_t    = gr_ctc_pkg::ctx_t,
  parameter type                     status_t = gr_ctc_pkg::status_t
) (
  input logic clk_i,
  input logic rst_ni,
  input logic abort_i,
  // ring registers
  input logic ring_enable_i,
  input logic quiesce_i,  // one cycle
  input logic [63:6] ring_base_i,
  input logic [8:0] ring_size_i,
  input gr_ctc_pkg::ring_index_t ring_head_i,
  input logic ring_reset_i,
  output gr_ctc_pkg::ring_index_t ring_tail_o,
  output gr_ctc_pkg::ring_index_t desc_error_index_o,
  output logic desc_error_o,
  output logic idle_o,
  // jobs into the context queue
  output logic push_valid_o,
  input logic push_ready_i,
  output ctx_t push_ctx_o,
  output gr_ctc_pkg::seq_t push_seq_o,
  // soft input to the loader
  input logic load_req_valid_i,
  input gr_ctc_pkg::tag_t load_req_tag_i,
  input logic [gr_ctc_pkg::SoftCountWidth-1:0] load_req_count_i,
  output logic m_axis_tvalid_o,
  input logic m_axis_tready_i,
  output logic [gr_ctc_pkg::AxisDataWidth-1:0] m_axis_tdata_o,
  output logic [gr_ctc_pkg::TagWidth:0] m_axis_tuser_o,
  output logic m_axis_tlast_o,
  output logic m_axis_terror_o,
  output logic m_axis_tshort_o,
  // decoded bits and statuses from the output stage
  input logic s_axis_tvalid_i,
  output logic s_axis_tready_o,
  input logic [gr_ctc_pkg::AxisDataWidth-1:0] s_axis_tdata_i,
  input logic [gr_ctc_pkg::AxisDataWidth/8-1:0] s_axis_tkeep_i,
  input gr_ctc_pkg::tag_t s_axis_tuser_i,
  input logic s_axis_tlast_i,
  input logic status_valid_i,
  output logic status_ready_o,
  input status_t status_i,
  // status FIFO
  output logic post_valid_o,
  input logic post_ready_i,
  output status_t post_o,
  output logic busy_o,  // writes pending
  // AXI4 write address
  output logic m_axi_awvalid_o,
  input logic m_axi_awready_i,
  output logic [gr_ctc_pkg::AxiIdWidth-1:0] m_axi_awid_o,
  output logic [gr_ctc_pkg::AxiAddrWidth-1:0] m_axi_awaddr_o,
  output logic [gr_ctc_pkg::AxiLenWidth-1:0] m_axi_awlen_o,
  output logic [2:0] m_axi_awsize_o,
  output logic [1:0] m_axi_awburst_o,
  output logic m_axi_awlock_o,
  output logic [3:0] m_axi_awcache_o,
  output logic [2:0] m_axi_awprot_o,
  output logic [3:0] m_axi_awqos_o,
  output logic [3:0] m_axi_awregion_o,
  // AXI4 write data
  output logic m_axi_wvalid_o,
  input logic m_axi_wready_i,
  output logic [gr_ctc_pkg::AxiDataWidth-1:0] m_axi_wdata_o,
  output logic [gr_ctc_pkg::AxiStrbWidth-1:0] m_axi_wstrb_o,
  output logic m_axi_wlast_o,
  // AXI4 write response
  input logic m_axi_bvalid_i,
  output logic m_axi_bready_o,
  input logic [gr_ctc_pkg::AxiIdWidth-1:0] m_axi_bid_i,
  input logic [1:0] m_axi_bresp_i,
  // AXI4 read address
  output logic m_axi_arvalid_o,
  input logic m_axi_arready_i,
  output logic [gr_ctc_pkg::AxiIdWidth-1:0] m_axi_arid_o,
  output logic [gr_ctc_pkg::AxiAddrWidth-1:0] m_axi_araddr_o,
  output logic [gr_ctc_pkg::AxiLenWidth-1:0] m_axi_arlen_o,
  output logic [2:0] m_axi_arsize_o,
  output logic [1:0] m_axi_arburst_o,
  output logic m_axi_arlock_o,
  output logic [3:0] m_axi_arcache_o,
  output logic [2:0] m_axi_arprot_o,
  output logic [3:0] m_axi_arqos_o,
  output logic [3:0] m_axi_arregion_o,
  // AXI4 read data
  input logic m_axi_rvalid_i,
  output logic m_axi_rready_o,
  input logic [gr_ctc_pkg::AxiIdWidth-1:0] m_axi_rid_i,
  input logic [gr_ctc_pkg::AxiDataWidth-1:0] m_axi_rdata_i,
  input logic [1:0] m_axi_rresp_i,
  input logic m_axi_rlast_i
);

  import gr_ctc_pkg::*;

  localparam int unsigned DescId = 0;
  localparam int unsigned InputId = 1;
  localparam int unsigned OutputId = 0;
  localparam int unsigned StatusId = 1;
  localparam int unsigned OutputBursts = 8;  // output addresses without a response
  localparam int unsigned StatusWrites = 4;  // status writes from address to slot release

  // QUIESCE

  // The pulse acts in its own cycle, so no address is offered from the cycle after the write.
  logic quiesce_q;
  logic quiesce;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiesce_q <= 1'b0;
    end else if (quiesce_i) begin
      quiesce_q <= 1'b1;
    end
  end

  assign quiesce = quiesce_i || quiesce_q;

  // SLOT TABLE

  logic      slot_wr_valid;
  slot_t     slot_wr_index;
  dma_slot_t slot_wr;
  slot_t     rd_slot;
  slot_t     wr_slot;
  slot_t     status_slot;
  dma_slot_t rd_slot_entry;
  dma_slot_t wr_slot_entry;
  dma_slot_t status_slot_entry;

  gr_dma_slots u_slots (
    .clk_i         (clk_i),
    .wr_valid_i    (slot_wr_valid),
    .wr_index_i    (slot_wr_index),
    .wr_slot_i     (slot_wr),
    .input_index_i (rd_slot),
    .input_slot_o  (rd_slot_entry),
    .output_index_i(wr_slot),
    .output_slot_o (wr_slot_entry),
    .status_index_i(status_slot),
    .status_slot_o (status_slot_entry)
  );

  // READ PORT

  logic          rd_req_valid  [2];
  logic          rd_req_ready  [2];
  dma_addr_req_t rd_req        [2];
  logic          rd_valid      [2];
  dma_rd_beat_t  rd_beat;
  logic          rd_idle;
  logic          unused_exokay;

  // EXOKAY counts as OKAY, so only bit 1 of RRESP tells an error.
  assign rd_beat.data  = m_axi_rdata_i;
  assign rd_beat.error = m_axi_rresp_i[1];
  assign rd_beat.last  = m_axi_rlast_i;
  assign unused_exokay = m_axi_rresp_i[0];

  gr_dma_rd_port #(
    .CFG(CFG)
  ) u_rd_port (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .quiesce_i       (quiesce),
    .req_valid_i     (rd_req_valid),
    .req_ready_o     (rd_req_ready),
    .req_i           (rd_req),
    .r_valid_o       (rd_valid),
    .m_axi_arvalid_o (m_axi_arvalid_o),
    .m_axi_arready_i (m_axi_arready_i),
    .m_axi_arid_o    (m_axi_arid_o),
    .m_axi_araddr_o  (m_axi_araddr_o),
    .m_axi_arlen_o   (m_axi_arlen_o),
    .m_axi_arsize_o  (m_axi_arsize_o),
    .m_axi_arburst_o (m_axi_arburst_o),
    .m_axi_arlock_o  (m_axi_arlock_o),
    .m_axi_arcache_o (m_axi_arcache_o),
    .m_axi_arprot_o  (m_axi_arprot_o),
    .m_axi_arqos_o   (m_axi_arqos_o),
    .m_axi_arregion_o(m_axi_arregion_o),
    .m_axi_rvalid_i  (m_axi_rvalid_i),
    .m_axi_rready_o  (m_axi_rready_o),
    .m_axi_rid_i     (m_axi_rid_i),
    .m_axi_rlast_i   (m_axi_rlast_i),
    .idle_o          (rd_idle)
  );

  // DESCRIPTOR FETCH

  logic free;

  gr_dma_desc #(
    .CFG  (CFG),
    .ctx_t(ctx_t)
  ) u_desc (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .abort_i           (abort_i),
    .quiesce_i         (quiesce),
    .ring_enable_i     (ring_enable_i),
    .ring_base_i       (ring_base_i),
    .ring_size_i       (ring_size_i),
    .ring_head_i       (ring_head_i),
    .ring_reset_i      (ring_reset_i),
    .ring_tail_o       (ring_tail_o),
    .desc_error_index_o(desc_error_index_o),
    .desc_error_o      (desc_error_o),
    .ar_valid_o        (rd_req_valid[DescId]),
    .ar_ready_i        (rd_req_ready[DescId]),
    .ar_req_o          (rd_req[DescId]),
    .r_valid_i         (rd_valid[DescId]),
    .r_beat_i          (rd_beat),
    .slot_wr_valid_o   (slot_wr_valid),
    .slot_wr_index_o   (slot_wr_index),
    .slot_wr_o         (slot_wr),
    .free_i            (free),
    .push_valid_o      (push_valid_o),
    .push_ready_i      (push_ready_i),
    .push_ctx_o        (push_ctx_o),
    .push_seq_o        (push_seq_o)
  );

  // INPUT READER

  gr_dma_rd #(
    .CFG(CFG)
  ) u_rd (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .abort_i         (abort_i),
    .quiesce_i       (quiesce),
    .load_req_valid_i(load_req_valid_i),
    .load_req_tag_i  (load_req_tag_i),
    .load_req_count_i(load_req_count_i),
    .slot_o          (rd_slot),
    .slot_i          (rd_slot_entry),
    .alloc_valid_i   (slot_wr_valid),
    .alloc_slot_i    (slot_wr_index),
    .ar_valid_o      (rd_req_valid[InputId]),
    .ar_ready_i      (rd_req_ready[InputId]),
    .ar_req_o        (rd_req[InputId]),
    .r_valid_i       (rd_valid[InputId]),
    .r_beat_i        (rd_beat),
    .m_axis_tvalid_o (m_axis_tvalid_o),
    .m_axis_tready_i (m_axis_tready_i),
    .m_axis_tdata_o  (m_axis_tdata_o),
    .m_axis_tuser_o  (m_axis_tuser_o),
    .m_axis_tlast_o  (m_axis_tlast_o),
    .m_axis_terror_o (m_axis_terror_o),
    .m_axis_tshort_o (m_axis_tshort_o)
  );

  // WRITE PORT

  logic          wr_req_valid[2];
  logic          wr_req_ready[2];
  dma_addr_req_t wr_req      [2];
  logic          w_valid     [2];
  logic          w_ready     [2];
  dma_wr_beat_t  w_beat      [2];
  logic          b_valid     [2];
  logic          b_error     [2];
  logic          wr_idle;

  gr_dma_wr_port #(
    .CFG(CFG)
  ) u_wr_port (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .req_valid_i     (wr_req_valid),
    .req_ready_o     (wr_req_ready),
    .req_i           (wr_req),
    .w_valid_i       (w_valid),
    .w_ready_o       (w_ready),
    .w_beat_i        (w_beat),
    .b_valid_o       (b_valid),
    .b_error_o       (b_error),
    .m_axi_awvalid_o (m_axi_awvalid_o),
    .m_axi_awready_i (m_axi_awready_i),
    .m_axi_awid_o    (m_axi_awid_o),
    .m_axi_awaddr_o  (m_axi_awaddr_o),
    .m_axi_awlen_o   (m_axi_awlen_o),
    .m_axi_awsize_o  (m_axi_awsize_o),
    .m_axi_awburst_o (m_axi_awburst_o),
    .m_axi_awlock_o  (m_axi_awlock_o),
    .m_axi_awcache_o (m_axi_awcache_o),
    .m_axi_awprot_o  (m_axi_awprot_o),
    .m_axi_awqos_o   (m_axi_awqos_o),
    .m_axi_awregion_o(m_axi_awregion_o),
    .m_axi_wvalid_o  (m_axi_wvalid_o),
    .m_axi_wready_i  (m_axi_wready_i),
    .m_axi_wdata_o   (m_axi_wdata_o),
    .m_axi_wstrb_o   (m_axi_wstrb_o),
    .m_axi_wlast_o   (m_axi_wlast_o),
    .m_axi_bvalid_i  (m_axi_bvalid_i),
    .m_axi_bready_o  (m_axi_bready_o),
    .m_axi_bid_i     (m_axi_bid_i),
    .m_axi_bresp_i   (m_axi_bresp_i),
    .idle_o          (wr_idle)
  );

  // OUTPUT WRITER

  logic done_valid;
  logic done_error;
  logic wr_busy;
  logic status_busy;

  gr_dma_wr #(
    .CFG        (CFG),
    .OPEN_BURSTS(OutputBursts)
  ) u_wr (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .quiesce_i      (quiesce),
    .s_axis_tvalid_i(s_axis_tvalid_i),
    .s_axis_tready_o(s_axis_tready_o),
    .s_axis_tdata_i (s_axis_tdata_i),
    .s_axis_tkeep_i (s_axis_tkeep_i),
    .s_axis_tuser_i (s_axis_tuser_i),
    .s_axis_tlast_i (s_axis_tlast_i),
    .slot_o         (wr_slot),
    .slot_i         (wr_slot_entry),
    .aw_valid_o     (wr_req_valid[OutputId]),
    .aw_ready_i     (wr_req_ready[OutputId]),
    .aw_req_o       (wr_req[OutputId]),
    .w_valid_o      (w_valid[OutputId]),
    .w_ready_i      (w_ready[OutputId]),
    .w_beat_o       (w_beat[OutputId]),
    .b_valid_i      (b_valid[OutputId]),
    .b_error_i      (b_error[OutputId]),
    .done_valid_o   (done_valid),
    .done_error_o   (done_error),
    .busy_o         (wr_busy)
  );

  // STATUS WRITER

  gr_dma_status #(
    .CFG          (CFG),
    .STATUS_WRITES(StatusWrites)
  ) u_status (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .quiesce_i     (quiesce),
    .status_valid_i(status_valid_i),
    .status_ready_o(status_ready_o),
    .status_i      (status_i),
    .done_valid_i  (done_valid),
    .done_error_i  (done_error),
    .slot_o        (status_slot),
    .slot_i        (status_slot_entry),
    .aw_valid_o    (wr_req_valid[StatusId]),
    .aw_ready_i    (wr_req_ready[StatusId]),
    .aw_req_o      (wr_req[StatusId]),
    .w_valid_o     (w_valid[StatusId]),
    .w_ready_i     (w_ready[StatusId]),
    .w_beat_o      (w_beat[StatusId]),
    .b_valid_i     (b_valid[StatusId]),
    .b_error_i     (b_error[StatusId]),
    .post_valid_o  (post_valid_o),
    .post_ready_i  (post_ready_i),
    .post_o        (post_o),
    .free_o        (free),
    .busy_o        (status_busy)
  );

  assign busy_o = wr_busy || status_busy;

  // IDLE

  assign idle_o = rd_idle && wr_idle;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_quiesce_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiesce_q |=> quiesce_q);

  a_no_read_address_in_quiesce :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiesce && m_axi_arvalid_o |-> $past(
      m_axi_arvalid_o && !m_axi_arready_i
  ))
  else $error("read address offered after QUIESCE");

  a_no_write_address_in_quiesce :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiesce && m_axi_awvalid_o |-> $past(
      m_axi_awvalid_o && !m_axi_awready_i
  ))
  else $error("write address offered after QUIESCE");

  // Cycles since QUIESCE in which the slave held nothing up: it took every address and W beat
  // offered and gave an R beat or a B response whenever one was owed. Once the slave has
  // answered that long, every transaction has drained.
  localparam int unsigned ReadDrain = DmaRdBursts * AxiMaxBeats + DescBeats;
  localparam int unsigned WriteDrain = OutputBursts * (AxiMaxBeats + 1) + 2 * StatusWrites + 1;
  localparam int unsigned DrainCycles = (ReadDrain > WriteDrain) ? ReadDrain : WriteDrain;

  logic                             answered;
  logic [$clog2(DrainCycles+1)-1:0] drain_age_q;

  assign answered = (!m_axi_arvalid_o || m_axi_arready_i) && (!m_axi_awvalid_o || m_axi_awready_i)
      && (!m_axi_wvalid_o || m_axi_wready_i) && (u_rd_port.bursts_q == '0 || m_axi_rvalid_i)
      && (int'(u_wr_port.outstanding_q) == int'(u_wr_port.steer_level) || m_axi_bvalid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_age_q <= '0;
    end else if (quiesce && answered && 32'(drain_age_q) < DrainCycles) begin
      drain_age_q <= drain_age_q + 1'b1;
    end
  end

  a_idle_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(drain_age_q) == DrainCycles |-> idle_o)
  else $error("DMA not idle after QUIESCE with the slave answering");

  if (!CFG.has_dma) begin : g_config_check
    $error("the DMA belongs to a build with has_dma set");
  end
`endif

endmodule
