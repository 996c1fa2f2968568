// Multi-carrier TDMA burst demodulator: sample stream in, tagged soft values out, APB control.
module gr_tdma_demod #(
  parameter gr_dmd_pkg::gr_dmd_cfg_t CFG = gr_dmd_pkg::GR_DMD_CFG
) (
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  // APB4
  input  logic                                          psel_i,
  input  logic                                          penable_i,
  input  logic                                          pwrite_i,
  input  logic [              gr_dmd_pkg::ApbAddrWidth-1:0] paddr_i,
  input  logic [              gr_dmd_pkg::ApbDataWidth-1:0] pwdata_i,
  input  logic [            gr_dmd_pkg::ApbDataWidth/8-1:0] pstrb_i,
  input  logic [                                       2:0] pprot_i,
  output logic [              gr_dmd_pkg::ApbDataWidth-1:0] prdata_o,
  output logic                                          pready_o,
  output logic                                          pslverr_o,
  // channelized samples
  input  logic                                          s_axis_sample_tvalid_i,
  output logic                                          s_axis_sample_tready_o,
  input  logic [               gr_dmd_pkg::AxisInWidth-1:0] s_axis_sample_tdata_i,
  input  logic [              gr_dmd_pkg::CarrierWidth-1:0] s_axis_sample_tid_i,
  input  logic                                          s_axis_sample_tuser_i,
  // soft values
  output logic                                          m_axis_soft_tvalid_o,
  input  logic                                          m_axis_soft_tready_i,
  output logic [              gr_dmd_pkg::AxisOutWidth-1:0] m_axis_soft_tdata_o,
  output logic [            gr_dmd_pkg::AxisOutWidth/8-1:0] m_axis_soft_tkeep_o,
  output logic [              gr_dmd_pkg::CarrierWidth-1:0] m_axis_soft_tid_o,
  output logic [                  gr_dmd_pkg::TagWidth:0] m_axis_soft_tuser_o,
  output logic                                          m_axis_soft_tlast_o,
  output logic                                          irq_o
);

  import gr_dmd_pkg::*;

  localparam int unsigned LevelWidth = $clog2(CFG.status_depth + 1);
  localparam int unsigned OutLevelWidth = $clog2(CFG.out_depth + 1);

  // RESET

  logic rst_n;
  logic port_ready;

  gr_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n),
    .ready_o(port_ready)
  );

  assign pready_o = port_ready;
  assign s_axis_sample_tready_o = port_ready;

  // INPUT REGISTER

  logic     in_valid_q;
  carrier_t in_carrier_q;
  logic     in_marker_q;
  in_iq_t   in_iq_q;
  logic     in_take;

  assign in_take = s_axis_sample_tvalid_i && port_ready &&
      32'(s_axis_sample_tid_i) < CFG.carriers;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= in_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_take) begin
      in_carrier_q <= s_axis_sample_tid_i;
      in_marker_q  <= s_axis_sample_tuser_i;
      in_iq_q      <= s_axis_sample_tdata_i;
    end
  end

  // REGISTERS

  settings_t                                     settings;
  logic                                          push_valid;
  logic                                          push_ready;
  plan_entry_t                                   push_entry;
  logic                                          status_valid;
  logic                                          status_ready;
  status_t                                       status;
  logic        [                LevelWidth-1:0] status_level;
  logic        [               MaxCarriers-1:0] rate_error_set;
  logic        [               MaxCarriers-1:0] rate_error;
  logic        [               MaxCarriers-1:0] superframe_set;
  logic        [MaxCarriers-1:0][IndexWidth-1:0] sf_count;
  logic        [MaxCarriers-1:0][IndexWidth-1:0] sample_count;
  logic        [MaxCarriers-1:0][           2:0] plan_level;
  logic        [MaxCarriers-1:0][NoiseWidth-1:0] noise_floor;
  logic                                          noise_write_valid;
  noise_write_t                                  noise_write;
  logic        [             OutLevelWidth-1:0] out_level;
  logic                                          acq_busy;
  logic        [                           6:0] acq_queue_level;

  gr_dmd_regs #(
    .CFG          (CFG),
    .plan_entry_t (plan_entry_t),
    .status_t     (status_t),
    .settings_t   (settings_t),
    .noise_write_t(noise_write_t)
  ) u_regs (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .psel_i             (psel_i),
    .penable_i          (penable_i),
    .pwrite_i           (pwrite_i),
    .paddr_i            (paddr_i),
    .pwdata_i           (pwdata_i),
    .pstrb_i            (pstrb_i),
    .pprot_i            (pprot_i),
    .prdata_o           (prdata_o),
    .pslverr_o          (pslverr_o),
    .settings_o         (settings),
    .push_valid_o       (push_valid),
    .push_ready_i       (push_ready),
    .push_entry_o       (push_entry),
    .status_valid_i     (status_valid),
    .status_ready_o     (status_ready),
    .status_i           (status),
    .status_level_o     (status_level),
    .rate_error_set_i   (rate_error_set),
    .rate_error_o       (rate_error),
    .superframe_set_i   (superframe_set),
    .sf_count_i         (sf_count),
    .sample_count_i     (sample_count),
    .plan_level_i       (plan_level),
    .noise_floor_i      (noise_floor),
    .noise_write_valid_o(noise_write_valid),
    .noise_write_o      (noise_write),
    .out_level_i        (out_level),
    .acq_busy_i         (acq_busy),
    .acq_queue_level_i  (acq_queue_level),
    .irq_o              (irq_o)
  );

  // PLAN

  index_t     in_index;
  logic       fsample_valid;
  sample_t    fsample;
  logic       fsample_outside;
  logic       written_valid;
  written_t   written;
  logic       acq_req_valid;
  logic       acq_req_ready;
  acq_req_t   acq_req;
  logic       acq_rsp_valid;
  acq_rsp_t   acq_rsp;
  logic       trk_start_valid;
  logic       trk_start_ready;
  trk_start_t trk_start;
  logic       trk_abort_valid;
  trk_abort_t trk_abort;
  logic       close_valid;
  close_t     close;
  logic       close_allow;

  gr_dmd_plan #(
    .CFG         (CFG),
    .plan_entry_t(plan_entry_t),
    .acq_req_t   (acq_req_t),
    .acq_rsp_t   (acq_rsp_t),
    .trk_start_t (trk_start_t),
    .trk_abort_t (trk_abort_t),
    .close_t     (close_t),
    .status_t    (status_t)
  ) u_plan (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .settings_i       (settings),
    .rate_error_i     (rate_error),
    .in_valid_i       (in_valid_q),
    .in_carrier_i     (in_carrier_q),
    .in_marker_i      (in_marker_q),
    .in_index_o       (in_index),
    .superframe_o     (superframe_set),
    .sf_count_o       (sf_count),
    .sample_count_o   (sample_count),
    .push_valid_i     (push_valid),
    .push_ready_o     (push_ready),
    .push_entry_i     (push_entry),
    .plan_level_o     (plan_level),
    .fsample_valid_i  (fsample_valid),
    .fsample_i        (fsample),
    .fsample_outside_o(fsample_outside),
    .written_valid_i  (written_valid),
    .written_i        (written),
    .acq_req_valid_o  (acq_req_valid),
    .acq_req_ready_i  (acq_req_ready),
    .acq_req_o        (acq_req),
    .acq_rsp_valid_i  (acq_rsp_valid),
    .acq_rsp_i        (acq_rsp),
    .acq_queue_level_o(acq_queue_level),
    .trk_start_valid_o(trk_start_valid),
    .trk_start_ready_i(trk_start_ready),
    .trk_start_o      (trk_start),
    .trk_abort_valid_o(trk_abort_valid),
    .trk_abort_o      (trk_abort),
    .close_valid_i    (close_valid),
    .close_i          (close),
    .close_allow_o    (close_allow),
    .status_valid_o   (status_valid),
    .status_ready_i   (status_ready),
    .status_o         (status),
    .status_level_i   (status_level)
  );

  // MATCHED FILTER

  in_sample_t mf_in;

  assign mf_in = '{carrier: in_carrier_q, index: in_index, iq: in_iq_q};

  gr_dmd_mf #(
    .CFG        (CFG),
    .in_sample_t(in_sample_t),
    .sample_t   (sample_t)
  ) u_mf (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .settings_i  (settings),
    .in_valid_i  (in_valid_q),
    .in_sample_i (mf_in),
    .out_valid_o (fsample_valid),
    .out_sample_o(fsample),
    .rate_error_o(rate_error_set)
  );

  // RING BUFFER

  logic         acq_rd_valid;
  ring_rd_req_t acq_rd;
  ring_word_t   acq_rd_data;
  logic         trk_rd_valid;
  ring_rd_req_t trk_rd;
  ring_word_t   trk_rd_data;

  gr_dmd_buf #(
    .CFG          (CFG),
    .sample_t     (sample_t),
    .written_t    (written_t),
    .ring_rd_req_t(ring_rd_req_t),
    .ring_word_t  (ring_word_t)
  ) u_buf (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .in_valid_i     (fsample_valid),
    .in_sample_i    (fsample),
    .written_valid_o(written_valid),
    .written_o      (written),
    .acq_rd_valid_i (acq_rd_valid),
    .acq_rd_i       (acq_rd),
    .acq_rd_data_o  (acq_rd_data),
    .trk_rd_valid_i (trk_rd_valid),
    .trk_rd_i       (trk_rd),
    .trk_rd_data_o  (trk_rd_data)
  );

  // ACQUISITION

  gr_dmd_acq #(
    .CFG          (CFG),
    .acq_req_t    (acq_req_t),
    .acq_rsp_t    (acq_rsp_t),
    .sample_t     (sample_t),
    .ring_rd_req_t(ring_rd_req_t),
    .ring_word_t  (ring_word_t),
    .noise_write_t(noise_write_t)
  ) u_acq (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .settings_i         (settings),
    .req_valid_i        (acq_req_valid),
    .req_ready_o        (acq_req_ready),
    .req_i              (acq_req),
    .rsp_valid_o        (acq_rsp_valid),
    .rsp_o              (acq_rsp),
    .rd_valid_o         (acq_rd_valid),
    .rd_o               (acq_rd),
    .rd_data_i          (acq_rd_data),
    .fsample_valid_i    (fsample_valid),
    .fsample_i          (fsample),
    .fsample_outside_i  (fsample_outside),
    .noise_write_valid_i(noise_write_valid),
    .noise_write_i      (noise_write),
    .noise_floor_o      (noise_floor),
    .busy_o             (acq_busy)
  );

  // TRACKER

  logic    sym_valid;
  logic    sym_ready;
  symbol_t sym;

  gr_dmd_track #(
    .CFG          (CFG),
    .trk_start_t  (trk_start_t),
    .trk_abort_t  (trk_abort_t),
    .written_t    (written_t),
    .ring_rd_req_t(ring_rd_req_t),
    .ring_word_t  (ring_word_t),
    .symbol_t     (symbol_t)
  ) u_track (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .settings_i     (settings),
    .start_valid_i  (trk_start_valid),
    .start_ready_o  (trk_start_ready),
    .start_i        (trk_start),
    .abort_valid_i  (trk_abort_valid),
    .abort_i        (trk_abort),
    .written_valid_i(written_valid),
    .written_i      (written),
    .rd_valid_o     (trk_rd_valid),
    .rd_o           (trk_rd),
    .rd_data_i      (trk_rd_data),
    .sym_valid_o    (sym_valid),
    .sym_ready_i    (sym_ready),
    .sym_o          (sym)
  );

  // DEMAPPER AND OUTPUT

  gr_dmd_demap #(
    .CFG     (CFG),
    .symbol_t(symbol_t),
    .close_t (close_t)
  ) u_demap (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .sym_valid_i  (sym_valid),
    .sym_ready_o  (sym_ready),
    .sym_i        (sym),
    .m_tvalid_o   (m_axis_soft_tvalid_o),
    .m_tready_i   (m_axis_soft_tready_i),
    .m_tdata_o    (m_axis_soft_tdata_o),
    .m_tkeep_o    (m_axis_soft_tkeep_o),
    .m_tid_o      (m_axis_soft_tid_o),
    .m_tuser_o    (m_axis_soft_tuser_o),
    .m_tlast_o    (m_axis_soft_tlast_o),
    .close_allow_i(close_allow),
    .close_valid_o(close_valid),
    .close_o      (close),
    .level_o      (out_level)
  );

  // ASSERTIONS

`ifndef SYNTHESIS
  a_tready_out_of_reset :
  assert property (@(posedge clk_i) s_axis_sample_tready_o == rst_n);

  a_out_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      m_axis_soft_tvalid_o && !m_axis_soft_tready_i |=> m_axis_soft_tvalid_o);

  a_out_beat_held :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      m_axis_soft_tvalid_o && !m_axis_soft_tready_i |=>
      $stable({m_axis_soft_tdata_o, m_axis_soft_tkeep_o, m_axis_soft_tid_o, m_axis_soft_tuser_o,
               m_axis_soft_tlast_o}));

  if (CFG.carriers < 1 || CFG.carriers > MaxCarriers) begin : g_carriers_check
    $error("carriers must be 1 .. %0d", MaxCarriers);
  end
`endif

endmodule
