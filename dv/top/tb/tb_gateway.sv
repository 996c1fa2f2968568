// Gateway top with a chosen window count, ports named for the AXI memory and APB drivers.
module tb_gateway
  import gr_ctc_pkg::*;
#(
  parameter int unsigned Windows = 16
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic                                  apb_psel,
  input  logic                                  apb_penable,
  input  logic                                  apb_pwrite,
  input  logic  [             ApbAddrWidth-1:0] apb_paddr,
  input  logic  [             ApbDataWidth-1:0] apb_pwdata,
  input  logic  [           ApbDataWidth/8-1:0] apb_pstrb,
  input  logic  [                          2:0] apb_pprot,
  output logic  [             ApbDataWidth-1:0] apb_prdata,
  output logic                                  apb_pready,
  output logic                                  apb_pslverr,
  output logic                                  axi_awvalid,
  input  logic                                  axi_awready,
  output logic  [               AxiIdWidth-1:0] axi_awid,
  output logic  [             AxiAddrWidth-1:0] axi_awaddr,
  output logic  [              AxiLenWidth-1:0] axi_awlen,
  output logic  [                          2:0] axi_awsize,
  output logic  [                          1:0] axi_awburst,
  output logic                                  axi_awlock,
  output logic  [                          3:0] axi_awcache,
  output logic  [                          2:0] axi_awprot,
  output logic  [                          3:0] axi_awqos,
  output logic  [                          3:0] axi_awregion,
  output logic                                  axi_wvalid,
  input  logic                                  axi_wready,
  output logic  [             AxiDataWidth-1:0] axi_wdata,
  output logic  [             AxiStrbWidth-1:0] axi_wstrb,
  output logic                                  axi_wlast,
  input  logic                                  axi_bvalid,
  output logic                                  axi_bready,
  input  logic  [               AxiIdWidth-1:0] axi_bid,
  input  logic  [                          1:0] axi_bresp,
  output logic                                  axi_arvalid,
  input  logic                                  axi_arready,
  output logic  [               AxiIdWidth-1:0] axi_arid,
  output logic  [             AxiAddrWidth-1:0] axi_araddr,
  output logic  [              AxiLenWidth-1:0] axi_arlen,
  output logic  [                          2:0] axi_arsize,
  output logic  [                          1:0] axi_arburst,
  output logic                                  axi_arlock,
  output logic  [                          3:0] axi_arcache,
  output logic  [                          2:0] axi_arprot,
  output logic  [                          3:0] axi_arqos,
  output logic  [                          3:0] axi_arregion,
  input  logic                                  axi_rvalid,
  output logic                                  axi_rready,
  input  logic  [               AxiIdWidth-1:0] axi_rid,
  input  logic  [             AxiDataWidth-1:0] axi_rdata,
  input  logic  [                          1:0] axi_rresp,
  input  logic                                  axi_rlast,
  output logic                                  irq_o,
  output half_t                                 obs_half,
  output logic                                  obs_wr_any,
  output logic  [                  Windows-1:0] obs_wr_valid,
  output logic  [        Windows*BankWidth-1:0] obs_wr_bank,
  output logic  [      Windows*CoupleWidth-1:0] obs_wr_offset,
  output logic  [Windows*$bits(ext_word_t)-1:0] obs_wr_word
);

  function automatic gr_ctc_cfg_t build_cfg();
    gr_ctc_cfg_t cfg;
    cfg = GR_CFG_GATEWAY;
    cfg.windows = Windows;
    return cfg;
  endfunction

  localparam gr_ctc_cfg_t Cfg = build_cfg();

  gr_ctc_gateway #(
    .CFG(Cfg)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .psel_i          (apb_psel),
    .penable_i       (apb_penable),
    .pwrite_i        (apb_pwrite),
    .paddr_i         (apb_paddr),
    .pwdata_i        (apb_pwdata),
    .pstrb_i         (apb_pstrb),
    .pprot_i         (apb_pprot),
    .prdata_o        (apb_prdata),
    .pready_o        (apb_pready),
    .pslverr_o       (apb_pslverr),
    .m_axi_awvalid_o (axi_awvalid),
    .m_axi_awready_i (axi_awready),
    .m_axi_awid_o    (axi_awid),
    .m_axi_awaddr_o  (axi_awaddr),
    .m_axi_awlen_o   (axi_awlen),
    .m_axi_awsize_o  (axi_awsize),
    .m_axi_awburst_o (axi_awburst),
    .m_axi_awlock_o  (axi_awlock),
    .m_axi_awcache_o (axi_awcache),
    .m_axi_awprot_o  (axi_awprot),
    .m_axi_awqos_o   (axi_awqos),
    .m_axi_awregion_o(axi_awregion),
    .m_axi_wvalid_o  (axi_wvalid),
    .m_axi_wready_i  (axi_wready),
    .m_axi_wdata_o   (axi_wdata),
    .m_axi_wstrb_o   (axi_wstrb),
    .m_axi_wlast_o   (axi_wlast),
    .m_axi_bvalid_i  (axi_bvalid),
    .m_axi_bready_o  (axi_bready),
    .m_axi_bid_i     (axi_bid),
    .m_axi_bresp_i   (axi_bresp),
    .m_axi_arvalid_o (axi_arvalid),
    .m_axi_arready_i (axi_arready),
    .m_axi_arid_o    (axi_arid),
    .m_axi_araddr_o  (axi_araddr),
    .m_axi_arlen_o   (axi_arlen),
    .m_axi_arsize_o  (axi_arsize),
    .m_axi_arburst_o (axi_arburst),
    .m_axi_arlock_o  (axi_arlock),
    .m_axi_arcache_o (axi_arcache),
    .m_axi_arprot_o  (axi_arprot),
    .m_axi_arqos_o   (axi_arqos),
    .m_axi_arregion_o(axi_arregion),
    .m_axi_rvalid_i  (axi_rvalid),
    .m_axi_rready_o  (axi_rready),
    .m_axi_rid_i     (axi_rid),
    .m_axi_rdata_i   (axi_rdata),
    .m_axi_rresp_i   (axi_rresp),
    .m_axi_rlast_i   (axi_rlast),
    .irq_o           (irq_o)
  );

  // OBSERVATION POINTS

  assign obs_half   = u_dut.u_engine.u_core.obs_half;

  assign obs_wr_any = |obs_wr_valid;

  for (genvar w = 0; w < Windows; w++) begin : g_obs
    assign obs_wr_valid[w] = u_dut.u_engine.u_core.obs_wr_valid[w];
    assign obs_wr_bank[w*BankWidth+:BankWidth] = u_dut.u_engine.u_core.obs_wr_bank[w];
    assign obs_wr_offset[w*CoupleWidth+:CoupleWidth] = u_dut.u_engine.u_core.obs_wr_offset[w];
    assign obs_wr_word[w*$bits(ext_word_t)+:$bits(ext_word_t)] =
        u_dut.u_engine.u_core.obs_wr_word[w];
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  // Address and data held until taken
  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_awvalid && !axi_awready |=> axi_awvalid && $stable(
      {axi_awid, axi_awaddr, axi_awlen}
  ));

  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      {axi_wdata, axi_wstrb, axi_wlast}
  ));

  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      {axi_arid, axi_araddr, axi_arlen}
  ));

  // Every W beat writes at least one byte
  a_w_strb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_wvalid |-> axi_wstrb != '0);
`endif

endmodule
