// Acquisition engine: preamble search over a burst's region, detection and estimates.
module gr_dmd_acq #(
  parameter gr_dmd_pkg::gr_dmd_cfg_t CFG           = gr_dmd_pkg::GR_DMD_CFG,
  parameter type                     acq_req_t     = gr_dmd_pkg::acq_req_t,
  parameter type                     acq_rsp_t     = gr_dmd_pkg::acq_rsp_t,
  parameter type                     sample_t      = gr_dmd_pkg::sample_t,
  parameter type                     ring_rd_req_t = gr_dmd_pkg::ring_rd_req_t,
  parameter type                     ring_word_t   = gr_dmd_pkg::ring_word_t,
  parameter type                     noise_write_t = gr_dmd_pkg::noise_write_t
) (
  input logic clk_i,
  input logic rst_ni,
  // The engine reads the preamble table, threshold and noise-floor fields only.
  /* verilator lint_off UNUSEDSIGNAL */
  input gr_dmd_pkg::settings_t settings_i,
  /* verilator lint_on UNUSEDSIGNAL */
  // requests and results
  input logic req_valid_i,
  output logic req_ready_o,
  input acq_req_t req_i,
  output logic rsp_valid_o,
  output acq_rsp_t rsp_o,
  // ring reads, data two cycles later
  output logic rd_valid_o,
  output ring_rd_req_t rd_o,
  input ring_word_t rd_data_i,
  // filtered samples for the noise floor
  input logic fsample_valid_i,
  // The noise floor needs a sample's carrier and value, not its index.
  /* verilator lint_off UNUSEDSIGNAL */
  input sample_t fsample_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic fsample_outside_i,
  input logic noise_write_valid_i,
  input noise_write_t noise_write_i,
  output logic [gr_dmd_pkg::MaxCarriers-1:0][gr_dmd_pkg::NoiseWidth-1:0] noise_floor_o,
  output logic busy_o
);

  import gr_dmd_pkg::*;

  localparam int unsigned CorrWidth = 17;
  localparam int unsigned TauWidth = 8;
  localparam int unsigned WordCountWidth = 7;  // up to P + 2H + 1 = 97 words
  localparam int unsigned ReadLatency = 2;
  localparam int unsigned ThresholdShift = 17;
  localparam int unsigned FloorProductWidth = ThresholdWidth + NoiseWidth;
  localparam int unsigned LimitWidth = FloorProductWidth + SegmentsWidth + 3;

  typedef logic signed [TauWidth-1:0] tau_t;
  typedef logic [WordCountWidth-1:0] word_count_t;
  typedef logic [PreambleMax-1:0][1:0] coef_t;
  typedef logic signed [SegmentsMax-1:0][1:0][CorrWidth-1:0] corr_vec_t;

  typedef enum logic [1:0] {
    AcqIdle,      // ready for a request
    AcqSearch,    // reading the region and searching for the peak
    AcqEstimate,  // estimates of a detected burst
    AcqRespond    // result on the response port
  } acq_state_e;

  // Line position 8j + m holds preamble symbol P - 1 - 8j - m, so line segment j is preamble
  // segment G - 1 - j in reverse order.
  function automatic coef_t line_coefficients(logic [PreambleMax-1:0][1:0] symbols,
                                              segments_t segments);
    coef_t coefficients;
    coefficients = '0;
    for (int unsigned line_segment = 0; line_segment < SegmentsMax; line_segment++) begin
      for (int unsigned source = 0; source < SegmentsMax; source++) begin
        if (int'(source) == int'(segments) - 1 - int'(line_segment)) begin
          for (int unsigned symbol = 0; symbol < SegmentLen; symbol++) begin
            coefficients[line_segment*SegmentLen+symbol] =
                symbols[source*SegmentLen+SegmentLen-1-symbol];
          end
        end
      end
    end
    return coefficients;
  endfunction

  // CONTROL

  acq_state_e                        state_q;
  carrier_t                          carrier_q;
  slot_t                             slot_q;
  index_t                            centre_q;
  logic        [HalfWindowWidth-1:0] half_window_q;
  segments_t                         segments_q;
  coef_t                             coef_q;
  logic        [ ThresholdWidth-1:0] threshold_q;
  logic        [     NoiseWidth-1:0] floor_q;

  logic                              read_active_q;
  logic        [                7:0] read_word_q;
  word_count_t                       read_left_q;
  logic        [    ReadLatency-1:0] read_pending_q;
  word_count_t                       data_count_q;
  word_count_t                       words_q;
  tau_t                              first_tau_q;

  logic                              take;
  logic                              peak_done;
  logic                              detected;
  logic                              est_done;

  logic        [     NoiseWidth-1:0] request_floor;
  logic        [  HalfWindowWidth:0] twice_half;
  logic        [                7:0] first_word;

  assign take = req_valid_i && req_ready_o;
  assign req_ready_o = state_q == AcqIdle;
  assign busy_o = state_q != AcqIdle;

  always_comb begin
    request_floor = '0;
    for (int unsigned carrier = 0; carrier < CFG.carriers; carrier++) begin
      if (req_i.carrier == carrier_t'(carrier)) request_floor = noise_floor_o[carrier];
    end
  end

  // The region's first word holds sample c - 2H - 1.
  assign twice_half = {req_i.half_window, 1'b0};
  assign first_word = 8'((req_i.centre[8:0] - 9'(twice_half) - 9'd1) >> 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= AcqIdle;
      read_active_q  <= 1'b0;
      read_left_q    <= '0;
      read_pending_q <= '0;
      data_count_q   <= '0;
    end else begin
      read_pending_q <= {read_pending_q[ReadLatency-2:0], rd_valid_o};
      if (read_pending_q[ReadLatency-1]) data_count_q <= data_count_q + 1'b1;
      if (read_active_q) begin
        read_left_q   <= read_left_q - 1'b1;
        read_active_q <= read_left_q != word_count_t'(1);
      end

      case (state_q)
        AcqIdle: begin
          if (take) begin
            state_q <= AcqSearch;
            read_active_q <= 1'b1;
            read_left_q   <= word_count_t'({req_i.segments, 3'b000}) +
                word_count_t'({req_i.half_window, 1'b1});
            data_count_q <= '0;
          end
        end
        AcqSearch: begin
          if (peak_done) state_q <= detected ? AcqEstimate : AcqRespond;
        end
        AcqEstimate: begin
          if (est_done) state_q <= AcqRespond;
        end
        default: begin
          state_q <= AcqIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      carrier_q <= req_i.carrier;
      slot_q <= req_i.slot;
      centre_q <= req_i.centre;
      half_window_q <= req_i.half_window;
      segments_q <= req_i.segments;
      coef_q <= line_coefficients(settings_i.preamble_symbols[req_i.preamble], req_i.segments);
      threshold_q <= settings_i.threshold;
      floor_q <= request_floor;
      read_word_q <= first_word;
      words_q <= word_count_t'({req_i.segments, 3'b000}) + word_count_t'({req_i.half_window, 1'b1});
      first_tau_q <= -tau_t'(twice_half) - tau_t'(2) + tau_t'(req_i.centre[0]);
    end else if (read_active_q) begin
      read_word_q <= read_word_q + 1'b1;
    end
  end

  // RING READS

  ring_rd_req_t rd;

  always_comb begin
    rd         = '0;
    rd.carrier = carrier_q;
    rd.addr    = read_word_q;
  end

  assign rd_valid_o = read_active_q;
  assign rd_o       = rd;

  // CORRELATOR

  logic                               window;
  logic                               last_word;
  tau_t                               window_tau;
  word_count_t                        window_index;
  logic                               corr_valid;
  tau_t                               corr_tau;
  logic                               corr_last;
  logic        [1:0][MetricWidth-1:0] corr_metric;
  logic        [1:0][MetricWidth-1:0] corr_energy;
  corr_vec_t   [1:0]                  corr_segments;

  // A window is complete once P words are in the line. Its even lane is at offset
  // first + 2 (count - P + 1).
  assign window       = data_count_q >= word_count_t'({segments_q, 3'b000}) - 1'b1;
  assign last_word    = data_count_q == words_q - 1'b1;
  assign window_index = data_count_q - word_count_t'({segments_q, 3'b000}) + 1'b1;
  assign window_tau   = first_tau_q + tau_t'({window_index, 1'b0});

  gr_dmd_acq_corr #(
    .ring_word_t(ring_word_t),
    .CorrWidth  (CorrWidth),
    .TauWidth   (TauWidth)
  ) u_corr (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (read_pending_q[ReadLatency-1]),
    .in_word_i   (rd_data_i),
    .in_window_i (window),
    .in_tau_i    (window_tau),
    .in_last_i   (last_word),
    .coef_i      (coef_q),
    .segments_i  (segments_q),
    .out_valid_o (corr_valid),
    .out_tau_o   (corr_tau),
    .out_last_o  (corr_last),
    .out_metric_o(corr_metric),
    .out_energy_o(corr_energy),
    .out_corr_o  (corr_segments)
  );

  // PEAK SEARCH

  tau_t                        peak_tau;
  logic      [MetricWidth-1:0] peak_metric;
  logic      [MetricWidth-1:0] peak_left;
  logic      [MetricWidth-1:0] peak_right;
  logic      [MetricWidth-1:0] peak_energy;
  corr_vec_t                   peak_corr;
  corr_vec_t                   peak_left_corr;
  corr_vec_t                   peak_right_corr;

  gr_dmd_acq_peak #(
    .CorrWidth(CorrWidth),
    .TauWidth (TauWidth)
  ) u_peak (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (take),
    .half_window_i(half_window_q),
    .in_valid_i   (corr_valid),
    .in_tau_i     (corr_tau),
    .in_last_i    (corr_last),
    .in_metric_i  (corr_metric),
    .in_energy_i  (corr_energy),
    .in_corr_i    (corr_segments),
    .done_o       (peak_done),
    .tau_o        (peak_tau),
    .metric_o     (peak_metric),
    .left_o       (peak_left),
    .right_o      (peak_right),
    .energy_o     (peak_energy),
    .corr_o       (peak_corr),
    .left_corr_o  (peak_left_corr),
    .right_corr_o (peak_right_corr)
  );

  // DETECTION

  // R x N x P settles within three cycles of the request and is compared with M0 x 2^17.
  logic [ThresholdWidth+NoiseWidth/2-1:0] floor_low_q;
  logic [ThresholdWidth+NoiseWidth/2-1:0] floor_high_q;
  logic [          FloorProductWidth-1:0] floor_product_q;
  logic [                 LimitWidth-1:0] limit_q;

  always_ff @(posedge clk_i) begin
    floor_low_q <= (ThresholdWidth + NoiseWidth / 2)'(threshold_q * floor_q[NoiseWidth/2-1:0]);
    floor_high_q    <= (ThresholdWidth + NoiseWidth / 2)'(threshold_q *
                                                          floor_q[NoiseWidth-1:NoiseWidth/2]);
    floor_product_q <= FloorProductWidth'(floor_low_q) +
        (FloorProductWidth'(floor_high_q) << (NoiseWidth / 2));
    limit_q <= LimitWidth'(floor_product_q * segments_q) << 3;
  end

  assign detected = LimitWidth'({peak_metric, ThresholdShift'(0)}) > limit_q;

  // ESTIMATES

  index_t peak_base;
  index_t est_position;
  logic [FracWidth-1:0] est_fraction;
  logic signed [FreqWidth-1:0] est_freq;
  logic [PhaseWidth-1:0] est_phase;
  logic [AmpWidth-1:0] est_amplitude;
  logic [GainWidth-1:0] est_gain;

  assign peak_base = centre_q + index_t'(peak_tau);

  gr_dmd_acq_est #(
    .CorrWidth(CorrWidth)
  ) u_est (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start_i     (state_q == AcqSearch && peak_done && detected),
    .segments_i  (segments_q),
    .base_i      (peak_base),
    .metric_i    (peak_metric),
    .left_i      (peak_left),
    .right_i     (peak_right),
    .energy_i    (peak_energy),
    .corr_i      (peak_corr),
    .left_corr_i (peak_left_corr),
    .right_corr_i(peak_right_corr),
    .done_o      (est_done),
    .position_o  (est_position),
    .fraction_o  (est_fraction),
    .freq_o      (est_freq),
    .phase_o     (est_phase),
    .amplitude_o (est_amplitude),
    .gain_o      (est_gain)
  );

  // RESULT

  acq_rsp_t rsp_q;

  always_ff @(posedge clk_i) begin
    if (state_q == AcqSearch && peak_done) begin
      rsp_q          <= '0;
      rsp_q.carrier  <= carrier_q;
      rsp_q.slot     <= slot_q;
      rsp_q.detected <= 1'b0;
      rsp_q.metric   <= peak_metric;
    end else if (state_q == AcqEstimate && est_done) begin
      rsp_q.detected  <= 1'b1;
      rsp_q.position  <= est_position;
      rsp_q.fraction  <= est_fraction;
      rsp_q.freq      <= est_freq;
      rsp_q.phase     <= est_phase;
      rsp_q.amplitude <= est_amplitude;
      rsp_q.gain      <= est_gain;
    end
  end

  assign rsp_valid_o = state_q == AcqRespond;
  assign rsp_o       = rsp_q;

  // NOISE FLOOR

  gr_dmd_acq_noise #(
    .CFG          (CFG),
    .noise_write_t(noise_write_t)
  ) u_noise (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .noise_shift_i      (settings_i.noise_shift),
    .noise_hold_i       (settings_i.noise_hold),
    .fsample_valid_i    (fsample_valid_i),
    .fsample_carrier_i  (fsample_i.carrier),
    .fsample_iq_i       (fsample_i.iq),
    .fsample_outside_i  (fsample_outside_i),
    .noise_write_valid_i(noise_write_valid_i),
    .noise_write_i      (noise_write_i),
    .noise_floor_o      (noise_floor_o)
  );

  // ASSERTIONS

`ifndef SYNTHESIS
  localparam int unsigned Budget = 136;

  logic [7:0] budget_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_count_q <= '0;
    end else if (take) begin
      budget_count_q <= '0;
    end else if (busy_o && budget_count_q != '1) begin
      budget_count_q <= budget_count_q + 1'b1;
    end
  end

  a_req_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> req_ready_o);

  a_req_segments :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take |-> req_i.segments >= segments_t'(SegmentsMin) &&
      req_i.segments <= segments_t'(SegmentsMax) &&
      req_i.half_window <= (HalfWindowWidth)'(HalfWindowMax));

  a_req_carrier :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take |-> 32'(req_i.carrier) < CFG.carriers);

  a_reads_in_search :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_o |-> state_q == AcqSearch);

  a_rsp_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |=> !rsp_valid_o);

  a_stream_in_search :
  assert property (@(posedge clk_i) disable iff (!rst_ni) corr_valid |-> state_q == AcqSearch);

  // Cycles since the first read
  a_budget :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o |-> budget_count_q <= 8'(Budget));

  // P + 2H + 39 for a detected burst and 30 fewer for a missed one
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o |-> budget_count_q == 8'(words_q) + (rsp_q.detected ? 8'd38 : 8'd8));
`endif

endmodule
