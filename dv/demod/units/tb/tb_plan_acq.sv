// Test top of the burst plan and the acquisition engine, with a ring memory and a hold on requests.
module tb_plan_acq
  import gr_dmd_pkg::*;
(
  input  logic                                                clk_i,
  input  logic                                                rst_ni,
  // settings
  input  logic [     MaxCarriers-1:0]                         carrier_enable_i,
  input  logic [       Preambles-1:0][SegmentsWidth-1:0]      preamble_segments_i,
  input  logic [       Preambles-1:0][  PreambleMax-1:0][1:0] preamble_symbols_i,
  input  logic [  ThresholdWidth-1:0]                         threshold_i,
  // input samples, counted
  input  logic                                                in_valid_i,
  input  logic [    CarrierWidth-1:0]                         in_carrier_i,
  // filtered samples and ring writes
  input  logic                                                fsample_valid_i,
  input  logic [    CarrierWidth-1:0]                         fsample_carrier_i,
  input  logic [      IndexWidth-1:0]                         fsample_index_i,
  input  logic                                                mem_we_i,
  input  logic [    CarrierWidth-1:0]                         mem_carrier_i,
  input  logic [      IndexWidth-1:0]                         mem_word_i,
  input  logic [   4*SampleWidth-1:0]                         mem_data_i,
  // plan push
  input  logic                                                push_valid_i,
  output logic                                                push_ready_o,
  input  logic [      IndexWidth-1:0]                         push_start_i,
  input  logic [    CarrierWidth-1:0]                         push_carrier_i,
  input  logic [ HalfWindowWidth-1:0]                         push_half_window_i,
  input  logic [PreambleSelWidth-1:0]                         push_preamble_i,
  input  logic [                 1:0]                         push_modulation_i,
  input  logic [       DataWidth-1:0]                         push_data_symbols_i,
  input  logic [        TagWidth-1:0]                         push_tag_i,
  // requests held back by the test
  input  logic                                                hold_i,
  output logic                                                req_valid_o,
  output logic                                                req_taken_o,
  output logic [                 6:0]                         acq_queue_level_o,
  // statuses
  output logic                                                status_valid_o,
  output logic [        TagWidth-1:0]                         status_tag_o,
  output logic [    CarrierWidth-1:0]                         status_carrier_o,
  output logic [                 3:0]                         status_result_o,
  output logic [                15:0]                         status_timing_o,
  output logic [       FreqWidth-1:0]                         status_freq_o,
  output logic [        AmpWidth-1:0]                         status_amplitude_o,
  output logic [      PhaseWidth-1:0]                         status_phase_o,
  output logic [     MetricWidth-1:0]                         status_metric_o,
  // tracker starts
  output logic                                                trk_start_valid_o,
  output logic [      IndexWidth-1:0]                         trk_position_o,
  output logic [       FracWidth-1:0]                         trk_fraction_o,
  output logic [       FreqWidth-1:0]                         trk_freq_o,
  output logic [      PhaseWidth-1:0]                         trk_phase_o,
  output logic [       GainWidth-1:0]                         trk_gain_o
);

  localparam int unsigned RingWords = ring_words(GR_DMD_CFG);

  settings_t                                      settings;
  plan_entry_t                                    push_entry;
  sample_t                                        fsample;
  written_t                                       written;
  acq_req_t                                       acq_req;
  acq_rsp_t                                       acq_rsp;
  trk_start_t                                     trk_start;
  trk_abort_t                                     trk_abort;
  close_t                                         close;
  status_t                                        status;
  ring_rd_req_t                                   rd;
  ring_word_t                                     rd_data;

  logic                                           plan_req_valid;
  logic                                           acq_req_ready;
  logic                                           acq_rsp_valid;
  logic                                           rd_valid;
  logic                                           fsample_outside;
  logic                                           trk_abort_valid;
  logic                                           close_allow;
  logic                                           unused;

  logic         [MaxCarriers-1:0]                 superframe;
  logic         [MaxCarriers-1:0][IndexWidth-1:0] sf_count;
  logic         [MaxCarriers-1:0][IndexWidth-1:0] sample_count;
  logic         [MaxCarriers-1:0][           2:0] plan_level;
  logic         [MaxCarriers-1:0][NoiseWidth-1:0] noise_floor;
  index_t                                         in_index;

  always_comb begin
    settings                   = '0;
    settings.carrier_enable    = carrier_enable_i;
    settings.preamble_segments = preamble_segments_i;
    settings.preamble_symbols  = preamble_symbols_i;
    settings.threshold         = threshold_i;
    settings.noise_shift       = 4'd8;
    settings.noise_hold        = '1;
  end

  assign push_entry = '{
          start: push_start_i,
          carrier: push_carrier_i,
          half_window: push_half_window_i,
          preamble: push_preamble_i,
          modulation: modulation_e'(push_modulation_i),
          data_symbols: push_data_symbols_i,
          llr_scale: '0,
          tag: push_tag_i
      };

  assign fsample = '{carrier: fsample_carrier_i, index: fsample_index_i, iq: '0};
  assign written = '{carrier: mem_carrier_i, word: mem_word_i};

  // PLAN

  gr_dmd_plan #(
    .CFG(GR_DMD_CFG)
  ) u_plan (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .settings_i       (settings),
    .rate_error_i     ('0),
    .in_valid_i       (in_valid_i),
    .in_carrier_i     (in_carrier_i),
    .in_marker_i      (1'b0),
    .in_index_o       (in_index),
    .superframe_o     (superframe),
    .sf_count_o       (sf_count),
    .sample_count_o   (sample_count),
    .push_valid_i     (push_valid_i),
    .push_ready_o     (push_ready_o),
    .push_entry_i     (push_entry),
    .plan_level_o     (plan_level),
    .fsample_valid_i  (fsample_valid_i),
    .fsample_i        (fsample),
    .fsample_outside_o(fsample_outside),
    .written_valid_i  (mem_we_i),
    .written_i        (written),
    .acq_req_valid_o  (plan_req_valid),
    .acq_req_ready_i  (acq_req_ready && !hold_i),
    .acq_req_o        (acq_req),
    .acq_rsp_valid_i  (acq_rsp_valid),
    .acq_rsp_i        (acq_rsp),
    .acq_queue_level_o(acq_queue_level_o),
    .trk_start_valid_o(trk_start_valid_o),
    .trk_start_ready_i(1'b1),
    .trk_start_o      (trk_start),
    .trk_abort_valid_o(trk_abort_valid),
    .trk_abort_o      (trk_abort),
    .close_valid_i    (1'b0),
    .close_i          (close),
    .close_allow_o    (close_allow),
    .status_valid_o   (status_valid_o),
    .status_ready_i   (1'b1),
    .status_o         (status),
    .status_level_i   ('0)
  );

  assign close = '0;
  assign req_valid_o = plan_req_valid;
  assign req_taken_o = plan_req_valid && acq_req_ready && !hold_i;

  // ACQUISITION

  gr_dmd_acq #(
    .CFG(GR_DMD_CFG)
  ) u_acq (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .settings_i         (settings),
    .req_valid_i        (plan_req_valid && !hold_i),
    .req_ready_o        (acq_req_ready),
    .req_i              (acq_req),
    .rsp_valid_o        (acq_rsp_valid),
    .rsp_o              (acq_rsp),
    .rd_valid_o         (rd_valid),
    .rd_o               (rd),
    .rd_data_i          (rd_data),
    .fsample_valid_i    (fsample_valid_i),
    .fsample_i          (fsample),
    .fsample_outside_i  (fsample_outside),
    .noise_write_valid_i(1'b0),
    .noise_write_i      ('0),
    .noise_floor_o      (noise_floor),
    .busy_o             (unused)
  );

  // RING MEMORY

  ring_word_t                                      memory       [MaxCarriers * RingWords];
  logic       [CarrierWidth+$clog2(RingWords)-1:0] read_addr_q;
  logic                                            read_valid_q;

  always_ff @(posedge clk_i) begin
    if (mem_we_i) memory[{mem_carrier_i, mem_word_i[$clog2(RingWords)-1:0]}] <= mem_data_i;
    read_valid_q <= rd_valid;
    read_addr_q  <= {rd.carrier, rd.addr};
    // Data of a read that was not made is poisoned, so that a stray use shows.
    rd_data      <= read_valid_q ? memory[read_addr_q] : 'x;
  end

  // STATUS

  assign status_tag_o       = status.tag;
  assign status_carrier_o   = status.carrier;
  assign status_result_o    = status.result;
  assign status_timing_o    = status.timing;
  assign status_freq_o      = status.freq;
  assign status_amplitude_o = status.amplitude;
  assign status_phase_o     = status.phase;
  assign status_metric_o    = status.metric;

  assign trk_position_o     = trk_start.position;
  assign trk_fraction_o     = trk_start.fraction;
  assign trk_freq_o         = trk_start.freq;
  assign trk_phase_o        = trk_start.phase;
  assign trk_gain_o         = trk_start.gain;

endmodule
