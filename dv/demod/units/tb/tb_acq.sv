// Test top for the acquisition engine with a ring memory that answers reads two cycles later.
module tb_acq
  import gr_dmd_pkg::*;
(
  input  logic                                                    clk_i,
  input  logic                                                    rst_ni,
  // settings
  input  logic       [       Preambles-1:0][PreambleMax-1:0][1:0] preamble_symbols_i,
  input  logic       [  ThresholdWidth-1:0]                       threshold_i,
  input  logic       [                 3:0]                       noise_shift_i,
  input  logic       [     MaxCarriers-1:0]                       noise_hold_i,
  // ring memory load
  input  logic                                                    mem_we_i,
  input  logic       [                11:0]                       mem_addr_i,
  input  ring_word_t                                              mem_data_i,
  // requests
  input  logic                                                    req_valid_i,
  output logic                                                    req_ready_o,
  input  carrier_t                                                req_carrier_i,
  input  slot_t                                                   req_slot_i,
  input  index_t                                                  req_centre_i,
  input  logic       [ HalfWindowWidth-1:0]                       req_half_window_i,
  input  logic       [PreambleSelWidth-1:0]                       req_preamble_i,
  input  segments_t                                               req_segments_i,
  // results
  output logic                                                    rsp_valid_o,
  output carrier_t                                                rsp_carrier_o,
  output slot_t                                                   rsp_slot_o,
  output logic                                                    rsp_detected_o,
  output index_t                                                  rsp_position_o,
  output logic       [       FracWidth-1:0]                       rsp_fraction_o,
  output logic       [       FreqWidth-1:0]                       rsp_freq_o,
  output logic       [      PhaseWidth-1:0]                       rsp_phase_o,
  output logic       [       GainWidth-1:0]                       rsp_gain_o,
  output logic       [        AmpWidth-1:0]                       rsp_amplitude_o,
  output logic       [     MetricWidth-1:0]                       rsp_metric_o,
  output logic                                                    rd_valid_o,
  output logic                                                    busy_o,
  // noise floor
  input  logic                                                    fsample_valid_i,
  input  carrier_t                                                fsample_carrier_i,
  input  iq_t                                                     fsample_iq_i,
  input  logic                                                    fsample_outside_i,
  input  logic                                                    noise_write_valid_i,
  input  carrier_t                                                noise_write_carrier_i,
  input  logic       [      NoiseWidth-1:0]                       noise_write_value_i,
  output logic       [     MaxCarriers-1:0][ NoiseWidth-1:0]      noise_floor_o
);

  settings_t    settings;
  acq_req_t     req;
  acq_rsp_t     rsp;
  ring_rd_req_t rd;
  ring_word_t   rd_data;
  sample_t      fsample;
  noise_write_t noise_write;

  always_comb begin
    settings                  = '0;
    settings.preamble_symbols = preamble_symbols_i;
    settings.threshold        = threshold_i;
    settings.noise_shift      = noise_shift_i;
    settings.noise_hold       = noise_hold_i;
  end

  assign req = '{
          carrier: req_carrier_i,
          slot: req_slot_i,
          centre: req_centre_i,
          half_window: req_half_window_i,
          preamble: req_preamble_i,
          segments: req_segments_i
      };

  assign fsample = '{carrier: fsample_carrier_i, index: '0, iq: fsample_iq_i};
  assign noise_write = '{carrier: noise_write_carrier_i, value: noise_write_value_i};

  gr_dmd_acq #(
    .CFG(GR_DMD_CFG)
  ) u_acq (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .settings_i         (settings),
    .req_valid_i        (req_valid_i),
    .req_ready_o        (req_ready_o),
    .req_i              (req),
    .rsp_valid_o        (rsp_valid_o),
    .rsp_o              (rsp),
    .rd_valid_o         (rd_valid_o),
    .rd_o               (rd),
    .rd_data_i          (rd_data),
    .fsample_valid_i    (fsample_valid_i),
    .fsample_i          (fsample),
    .fsample_outside_i  (fsample_outside_i),
    .noise_write_valid_i(noise_write_valid_i),
    .noise_write_i      (noise_write),
    .noise_floor_o      (noise_floor_o),
    .busy_o             (busy_o)
  );

  assign rsp_carrier_o   = rsp.carrier;
  assign rsp_slot_o      = rsp.slot;
  assign rsp_detected_o  = rsp.detected;
  assign rsp_position_o  = rsp.position;
  assign rsp_fraction_o  = rsp.fraction;
  assign rsp_freq_o      = rsp.freq;
  assign rsp_phase_o     = rsp.phase;
  assign rsp_gain_o      = rsp.gain;
  assign rsp_amplitude_o = rsp.amplitude;
  assign rsp_metric_o    = rsp.metric;

  // RING MEMORY

  ring_word_t        memory       [MaxCarriers * 256];
  logic       [11:0] read_addr_q;
  logic              read_valid_q;

  always_ff @(posedge clk_i) begin
    if (mem_we_i) memory[mem_addr_i] <= mem_data_i;
    read_valid_q <= rd_valid_o;
    read_addr_q  <= {rd.carrier, rd.addr};
    // Data of a read that was not made is poisoned, so that a stray use shows.
    rd_data      <= read_valid_q ? memory[read_addr_q] : 'x;
  end

endmodule
