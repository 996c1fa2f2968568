// AXI4 read port of the DMA: address arbitration, response steering by ID and burst tracking.
module gr_dma_rd_port #(
  parameter gr_ctc_pkg::gr_ctc_cfg_t CFG          = gr_ctc_pkg::GR_CFG_GATEWAY,
  parameter int unsigned             INPUT_BURSTS = gr_ctc_pkg::DmaRdBursts
) (
  input  logic                                                     clk_i,
  input  logic                                                     rst_ni,
  input  logic                                                     quiesce_i,
  // requesters, index = ARID
  input  logic                                                     req_valid_i     [2],
  output logic                                                     req_ready_o     [2],
  input  gr_ctc_pkg::dma_addr_req_t                                req_i           [2],
  output logic                                                     r_valid_o       [2],
  // AXI4 read address
  output logic                                                     m_axi_arvalid_o,
  input  logic                                                     m_axi_arready_i,
  output logic                      [  gr_ctc_pkg::AxiIdWidth-1:0] m_axi_arid_o,
  output logic                      [gr_ctc_pkg::AxiAddrWidth-1:0] m_axi_araddr_o,
  output logic                      [ gr_ctc_pkg::AxiLenWidth-1:0] m_axi_arlen_o,
  output logic                      [                         2:0] m_axi_arsize_o,
  output logic                      [                         1:0] m_axi_arburst_o,
  output logic                                                     m_axi_arlock_o,
  output logic                      [                         3:0] m_axi_arcache_o,
  output logic                      [                         2:0] m_axi_arprot_o,
  output logic                      [                         3:0] m_axi_arqos_o,
  output logic                      [                         3:0] m_axi_arregion_o,
  // AXI4 read data
  input  logic                                                     m_axi_rvalid_i,
  output logic                                                     m_axi_rready_o,
  input  logic                      [  gr_ctc_pkg::AxiIdWidth-1:0] m_axi_rid_i,
  input  logic                                                     m_axi_rlast_i,
  output logic                                                     idle_o
);

  import gr_ctc_pkg::*;

  localparam int unsigned Requesters = 2;
  localparam int unsigned MaxBursts = INPUT_BURSTS + 1;  // input reads and one descriptor read
  localparam int unsigned BurstCountWidth = $clog2(MaxBursts + 1);
  localparam logic [2:0] BeatSize = 3'($clog2(AxiBeatBytes));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0011;

  typedef logic [BurstCountWidth-1:0] burst_count_t;

  // ARBITRATION

  // Requester 0 (descriptors) has priority. It keeps at most one read outstanding and then waits
  // for its data, so the input reads never starve. A request shown on the bus keeps its grant until
  // the handshake, and QUIESCE only stops a new request from being shown.
  logic lock_q;
  logic lock_id_q;
  logic grant_id;
  logic ar_take;

  always_comb begin
    if (lock_q) begin
      grant_id = lock_id_q;
    end else begin
      grant_id = !req_valid_i[0];
    end
  end

  assign m_axi_arvalid_o = lock_q || (!quiesce_i && (req_valid_i[0] || req_valid_i[1]));
  assign ar_take = m_axi_arvalid_o && m_axi_arready_i;

  always_comb begin
    for (int unsigned index = 0; index < Requesters; index++) begin
      req_ready_o[index] = ar_take && grant_id == 1'(index);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q    <= 1'b0;
      lock_id_q <= 1'b0;
    end else begin
      lock_q    <= m_axi_arvalid_o && !m_axi_arready_i;
      lock_id_q <= grant_id;
    end
  end

  // ADDRESS CHANNEL

  assign m_axi_arid_o     = AxiIdWidth'(grant_id);
  assign m_axi_araddr_o   = {req_i[grant_id].addr, 4'b0000};
  assign m_axi_arlen_o    = req_i[grant_id].len;
  assign m_axi_arsize_o   = BeatSize;
  assign m_axi_arburst_o  = BurstIncr;
  assign m_axi_arlock_o   = 1'b0;
  assign m_axi_arcache_o  = CacheModifiable;
  assign m_axi_arprot_o   = 3'b000;
  assign m_axi_arqos_o    = 4'b0000;
  assign m_axi_arregion_o = 4'b0000;

  // READ DATA

  logic ready_q;
  logic r_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign m_axi_rready_o = ready_q;
  assign r_take = m_axi_rvalid_i && ready_q;

  // Only the valid is steered. The beat goes from the bus to both requesters outside this unit.
  always_comb begin
    for (int unsigned index = 0; index < Requesters; index++) begin
      r_valid_o[index] = r_take && m_axi_rid_i[0] == 1'(index);
    end
  end

  // OUTSTANDING BURSTS

  burst_count_t bursts_q;
  logic         burst_end;

  assign burst_end = r_take && m_axi_rlast_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts_q <= '0;
    end else if (ar_take != burst_end) begin
      bursts_q <= ar_take ? bursts_q + 1'b1 : bursts_q - 1'b1;
    end
  end

  assign idle_o = !m_axi_arvalid_o && bursts_q == '0;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable(
      {m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o}
  ));

  a_locked_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_q |-> req_valid_i[lock_id_q])
  else $error("read request withdrawn while shown on the bus");

  dma_addr_req_t request_0;
  dma_addr_req_t request_1;

  assign request_0 = req_i[0];
  assign request_1 = req_i[1];

  a_request_0_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i[0] && !req_ready_o[0] |=> req_valid_i[0] && $stable(
      request_0
  ));

  a_request_1_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i[1] && !req_ready_o[1] |=> req_valid_i[1] && $stable(
      request_1
  ));

  a_no_new_address_in_quiesce :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiesce_i && m_axi_arvalid_o |-> lock_q);

  a_burst_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid_o |-> int'(m_axi_arlen_o) < AxiMaxBeats);

  a_no_4k_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid_o |-> {1'b0, m_axi_araddr_o[11:4]} + 9'(m_axi_arlen_o) < 9'd256);

  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_take |-> bursts_q != '0)
  else $error("read data with no burst outstanding");

  a_response_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_take |-> m_axi_rid_i[AxiIdWidth-1:1] == '0);

  a_burst_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(bursts_q) <= MaxBursts);

  a_rready_while_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bursts_q != '0 |-> m_axi_rready_o);

  a_idle_nothing_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle_o |-> !m_axi_arvalid_o && bursts_q == '0);

  if (!CFG.has_dma) begin : g_config_check
    $error("the read port belongs to a build with a DMA");
  end
`endif

endmodule
