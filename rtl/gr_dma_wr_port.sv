// AXI4 write port shared by the output writer (AWID 0) and the status writer (AWID 1).
module gr_dma_wr_port #(
  parameter gr_ctc_pkg::gr_ctc_cfg_t CFG = gr_ctc_pkg::GR_CFG_GATEWAY,
  parameter int unsigned STEER_DEPTH = 16  // bursts granted, W not finished
) (
  input  logic                                                     clk_i,
  input  logic                                                     rst_ni,
  // requesters, index = AWID
  input  logic                                                     req_valid_i     [2],
  output logic                                                     req_ready_o     [2],
  input  gr_ctc_pkg::dma_addr_req_t                                req_i           [2],
  input  logic                                                     w_valid_i       [2],
  output logic                                                     w_ready_o       [2],
  input  gr_ctc_pkg::dma_wr_beat_t                                 w_beat_i        [2],
  output logic                                                     b_valid_o       [2],
  output logic                                                     b_error_o       [2],
  // AXI4 write address
  output logic                                                     m_axi_awvalid_o,
  input  logic                                                     m_axi_awready_i,
  output logic                      [  gr_ctc_pkg::AxiIdWidth-1:0] m_axi_awid_o,
  output logic                      [gr_ctc_pkg::AxiAddrWidth-1:0] m_axi_awaddr_o,
  output logic                      [ gr_ctc_pkg::AxiLenWidth-1:0] m_axi_awlen_o,
  output logic                      [                         2:0] m_axi_awsize_o,
  output logic                      [                         1:0] m_axi_awburst_o,
  output logic                                                     m_axi_awlock_o,
  output logic                      [                         3:0] m_axi_awcache_o,
  output logic                      [                         2:0] m_axi_awprot_o,
  output logic                      [                         3:0] m_axi_awqos_o,
  output logic                      [                         3:0] m_axi_awregion_o,
  // AXI4 write data
  output logic                                                     m_axi_wvalid_o,
  input  logic                                                     m_axi_wready_i,
  output logic                      [gr_ctc_pkg::AxiDataWidth-1:0] m_axi_wdata_o,
  output logic                      [gr_ctc_pkg::AxiStrbWidth-1:0] m_axi_wstrb_o,
  output logic                                                     m_axi_wlast_o,
  // AXI4 write response
  input  logic                                                     m_axi_bvalid_i,
  output logic                                                     m_axi_bready_o,
  input  logic                      [  gr_ctc_pkg::AxiIdWidth-1:0] m_axi_bid_i,
  input  logic                      [                         1:0] m_axi_bresp_i,
  output logic                                                     idle_o
);

  import gr_ctc_pkg::*;

  localparam int unsigned Requesters = 2;
  localparam int unsigned SteerDepth = STEER_DEPTH;
  localparam int unsigned BurstLenWidth = $clog2(AxiMaxBeats);
  localparam int unsigned OutstandingWidth = $clog2(2 * SteerDepth + 1);
  localparam int unsigned OwedWidth = $clog2(SteerDepth * AxiMaxBeats + 1);
  localparam int unsigned SteerLevelWidth = $clog2(SteerDepth + 1);

  localparam logic [2:0] AxSize = 3'($clog2(AxiBeatBytes));
  localparam logic [1:0] AxBurstIncr = 2'b01;
  localparam logic [3:0] AxCache = 4'b0011;

  typedef logic [BurstLenWidth-1:0] burst_len_t;
  typedef logic [OutstandingWidth-1:0] outstanding_t;
  typedef logic [OwedWidth-1:0] owed_t;

  typedef struct packed {
    logic       id;
    burst_len_t len;
  } steer_t;

  // ADDRESS ARBITRATION

  // A requester withdraws its request under QUIESCE, so an address on the bus is held by the
  // lock rather than by the requester's valid. A request that never reached the bus is dropped,
  // and the requester keeps its payload until it sees its ready.
  logic          [Requesters-1:0] arb_req;
  logic          [Requesters-1:0] arb_gnt;
  logic                           arb_idx;
  logic                           lock_q;
  logic                           lock_id_q;
  logic                           grant_id;
  logic                           steer_ready;
  logic                           aw_take;
  dma_addr_req_t                  aw_req;

  always_comb begin
    for (int unsigned index = 0; index < Requesters; index++) begin
      arb_req[index] = req_valid_i[index] && !lock_q;
    end
  end

  gr_rr_arb #(
    .N(Requesters)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (arb_req),
    .gnt_o    (arb_gnt),
    .gnt_idx_o(arb_idx)
  );

  assign grant_id        = lock_q ? lock_id_q : arb_idx;
  assign aw_req          = req_i[grant_id];
  assign m_axi_awvalid_o = lock_q || (req_valid_i[grant_id] && steer_ready);
  assign aw_take         = m_axi_awvalid_o && m_axi_awready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q    <= 1'b0;
      lock_id_q <= 1'b0;
    end else begin
      lock_q    <= m_axi_awvalid_o && !m_axi_awready_i;
      lock_id_q <= grant_id;
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < Requesters; index++) begin
      req_ready_o[index] = aw_take && grant_id == index[0];
    end
  end

  assign m_axi_awid_o     = AxiIdWidth'(grant_id);
  assign m_axi_awaddr_o   = {aw_req.addr, 4'b0000};
  assign m_axi_awlen_o    = aw_req.len;
  assign m_axi_awsize_o   = AxSize;
  assign m_axi_awburst_o  = AxBurstIncr;
  assign m_axi_awlock_o   = 1'b0;
  assign m_axi_awcache_o  = AxCache;
  assign m_axi_awprot_o   = '0;
  assign m_axi_awqos_o    = '0;
  assign m_axi_awregion_o = '0;

  // WRITE DATA STEERING

  steer_t                             steer_in;
  steer_t                             steer_head;
  logic                               steer_valid;
  logic         [SteerLevelWidth-1:0] steer_level;
  logic                               w_take;
  logic                               w_last_take;
  dma_wr_beat_t                       w_beat;
  burst_len_t                         w_count_q;

  assign steer_in.id  = grant_id;
  assign steer_in.len = burst_len_t'(aw_req.len);

  gr_fifo #(
    .data_t(steer_t),
    .DEPTH (SteerDepth)
  ) u_steer_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(aw_take),
    .push_ready_o(steer_ready),
    .push_data_i (steer_in),
    .pop_valid_o (steer_valid),
    .pop_ready_i (w_last_take),
    .pop_data_o  (steer_head),
    .level_o     (steer_level)
  );

  assign w_beat         = w_beat_i[steer_head.id];
  assign m_axi_wvalid_o = steer_valid && w_valid_i[steer_head.id];
  assign m_axi_wdata_o  = w_beat.data;
  assign m_axi_wstrb_o  = w_beat.strb;
  assign m_axi_wlast_o  = w_beat.last;
  assign w_take         = m_axi_wvalid_o && m_axi_wready_i;
  assign w_last_take    = w_take && w_beat.last;

  always_comb begin
    for (int unsigned index = 0; index < Requesters; index++) begin
      w_ready_o[index] = steer_valid && steer_head.id == index[0] && m_axi_wready_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_count_q <= '0;
    end else if (w_take) begin
      w_count_q <= w_beat.last ? '0 : w_count_q + 1'b1;
    end
  end

  // WRITE RESPONSES

  logic bready_q;
  logic b_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  assign m_axi_bready_o = bready_q;
  assign b_take         = m_axi_bvalid_i && bready_q;

  always_comb begin
    for (int unsigned index = 0; index < Requesters; index++) begin
      b_valid_o[index] = b_take && m_axi_bid_i[0] == index[0];
      b_error_o[index] = m_axi_bresp_i[1];
    end
  end

  // OUTSTANDING TRANSFERS

  outstanding_t outstanding_q;  // addresses without a response
  owed_t        owed_q;  // data beats not yet sent

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      owed_q        <= '0;
    end else begin
      outstanding_q <= outstanding_q + outstanding_t'(aw_take) - outstanding_t'(b_take);
      owed_q <= owed_q + (aw_take ? owed_t'(aw_req.len) + 1'b1 : '0) - owed_t'(w_take);
    end
  end

  assign idle_o = !lock_q && !req_valid_i[0] && !req_valid_i[1] && outstanding_q == '0
      && owed_q == '0;

  logic unused_port;
  assign unused_port = ^{steer_level, arb_gnt, m_axi_bresp_i[0], m_axi_bid_i[AxiIdWidth-1:1]};

  // ASSERTIONS

`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable(
      {m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o}
  ));

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable(
      {m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}
  ));

  a_burst_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid_o |-> int'(m_axi_awlen_o) < AxiMaxBeats);

  a_no_4k_cross :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid_o |-> {1'b0, m_axi_awaddr_o[11:4]} + 9'(m_axi_awlen_o) < 9'd256);

  // The requesters keep fewer bursts in flight than the steering FIFO holds, so a waiting
  // address is never held back by it, and QUIESCE cannot strand a request behind it.
  a_steer_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i[0] || req_valid_i[1] |-> steer_ready);

  a_wlast_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_wvalid_o |-> m_axi_wlast_o == (w_count_q == steer_head.len));

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_take |-> outstanding_q != '0)
  else $error("write response with no address outstanding");

  a_bid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_take |-> m_axi_bid_i[AxiIdWidth-1:1] == '0);

  a_owed_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(owed_q) <= SteerDepth * AxiMaxBeats);

  a_outstanding_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(outstanding_q) < 2 * SteerDepth);

  // Every burst whose data is still owed also waits for its response.
  a_owed_with_steer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (owed_q == '0) == (steer_level == '0)
      && int'(steer_level) <= int'(outstanding_q) && int'(owed_q) >= int'(steer_level));

  a_w_after_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_wvalid_o |-> steer_valid);

  a_idle_nothing_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle_o |-> !m_axi_awvalid_o && outstanding_q == '0 && owed_q == '0);

  if (!CFG.has_dma) begin : g_build_check
    $error("the AXI write port belongs to a build with a DMA");
  end
`endif

endmodule
