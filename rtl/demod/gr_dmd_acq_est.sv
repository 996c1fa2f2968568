// Estimates of a detected burst: timing, frequency, phase, amplitude and gain at the peak.
module gr_dmd_acq_est #(
  parameter int unsigned CorrWidth = 17
) (
  input logic clk_i,
  input logic rst_ni,
  // inputs are held from start to done
  input logic start_i,
  input logic [gr_dmd_pkg::SegmentsWidth-1:0] segments_i,
  input gr_dmd_pkg::index_t base_i,  // c + T
  input logic [gr_dmd_pkg::MetricWidth-1:0] metric_i,
  input logic [gr_dmd_pkg::MetricWidth-1:0] left_i,
  input logic [gr_dmd_pkg::MetricWidth-1:0] right_i,
  input logic [gr_dmd_pkg::MetricWidth-1:0] energy_i,  // E0 = E(T) / 4
  // segment correlations in line order, the last preamble segment first, at the peak and at
  // its two neighbours
  input logic signed [gr_dmd_pkg::SegmentsMax-1:0][1:0][CorrWidth-1:0] corr_i,
  input logic signed [gr_dmd_pkg::SegmentsMax-1:0][1:0][CorrWidth-1:0] left_corr_i,
  input logic signed [gr_dmd_pkg::SegmentsMax-1:0][1:0][CorrWidth-1:0] right_corr_i,
  output logic done_o,
  output gr_dmd_pkg::index_t position_o,
  output logic [gr_dmd_pkg::FracWidth-1:0] fraction_o,
  output logic signed [gr_dmd_pkg::FreqWidth-1:0] freq_o,
  output logic [gr_dmd_pkg::PhaseWidth-1:0] phase_o,
  output logic [gr_dmd_pkg::AmpWidth-1:0] amplitude_o,
  output logic [gr_dmd_pkg::GainWidth-1:0] gain_o
);

  import gr_dmd_pkg::*;

  localparam int unsigned Segments = SegmentsMax;
  localparam int unsigned Pairs = Segments / 2;
  localparam int unsigned PairWidth = $clog2(Pairs);
  localparam int unsigned ProductWidth = 2 * CorrWidth + 1;
  localparam int unsigned AccWidth = ProductWidth + 3;
  localparam int unsigned AngleWidth = 24;
  localparam int unsigned TableWidth = 16;  // cosine table, 16384 at zero
  localparam int unsigned TableIndexWidth = 8;
  localparam int unsigned CordicPerCycle = 3;

  typedef logic signed [CorrWidth-1:0] corr_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [AccWidth-1:0] acc_t;
  typedef logic [AngleWidth-1:0] angle_t;
  typedef logic signed [TableWidth-1:0] table_t;
  typedef logic [TableIndexWidth-1:0] table_index_t;

  typedef enum logic [3:0] {
    EstIdle,      // waiting for a burst
    EstCurve,     // parabola terms of the peak registered
    EstWeight,    // interpolation weight known, correlations being interpolated
    EstMix,       // interpolated correlations ready
    EstProducts,  // segment products towards the frequency vector
    EstFreq,      // angle of the frequency vector
    EstRotate,    // segments turned back by the frequency
    EstPhase,     // angle of the phase vector
    EstDone       // waiting for the divider and the gain
  } est_state_e;

  // round(16384 cos(2 pi k / 256)) for k = 0 .. 64
  localparam table_t QuarterCos[65] = '{
      16'sd16384,
      16'sd16379,
      16'sd16364,
      16'sd16340,
      16'sd16305,
      16'sd16261,
      16'sd16207,
      16'sd16143,
      16'sd16069,
      16'sd15986,
      16'sd15893,
      16'sd15791,
      16'sd15679,
      16'sd15557,
      16'sd15426,
      16'sd15286,
      16'sd15137,
      16'sd14978,
      16'sd14811,
      16'sd14635,
      16'sd14449,
      16'sd14256,
      16'sd14053,
      16'sd13842,
      16'sd13623,
      16'sd13395,
      16'sd13160,
      16'sd12916,
      16'sd12665,
      16'sd12406,
      16'sd12140,
      16'sd11866,
      16'sd11585,
      16'sd11297,
      16'sd11003,
      16'sd10702,
      16'sd10394,
      16'sd10080,
      16'sd9760,
      16'sd9434,
      16'sd9102,
      16'sd8765,
      16'sd8423,
      16'sd8076,
      16'sd7723,
      16'sd7366,
      16'sd7005,
      16'sd6639,
      16'sd6270,
      16'sd5897,
      16'sd5520,
      16'sd5139,
      16'sd4756,
      16'sd4370,
      16'sd3981,
      16'sd3590,
      16'sd3196,
      16'sd2801,
      16'sd2404,
      16'sd2006,
      16'sd1606,
      16'sd1205,
      16'sd804,
      16'sd402,
      16'sd0
  };

  function automatic table_t cos_value(table_index_t index);
    logic [6:0] offset;
    offset = 7'(index[5:0]);
    case (index[7:6])
      2'd0: return QuarterCos[offset];
      2'd1: return -QuarterCos[7'd64-offset];
      2'd2: return -QuarterCos[offset];
      default: return QuarterCos[7'd64-offset];
    endcase
  endfunction

  // (cos, -sin) of the rounded angle of preamble segment g, g r + 1/2 table step
  function automatic corr_t [1:0] turn_back(angle_t freq_angle, logic [2:0] segment);
    /* verilator lint_off UNUSEDSIGNAL */
    angle_t turn;  // only the table index is used
    /* verilator lint_on UNUSEDSIGNAL */
    table_index_t index;
    corr_t [1:0] result;
    turn = angle_t'(freq_angle * segment) + (angle_t'(1) << 15);
    index = turn[AngleWidth-1-:TableIndexWidth];
    result[0] = corr_t'(cos_value(index));
    result[1] = -corr_t'(cos_value(index - 8'd64));
    return result;
  endfunction

  // round(r / 2^11) of the signed frequency angle r
  function automatic logic signed [FreqWidth-1:0] freq_from_angle(angle_t angle);
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [AngleWidth:0] rounded;  // within -4096 .. 4096
    /* verilator lint_on UNUSEDSIGNAL */
    rounded = ((AngleWidth + 1)'(signed'(angle)) + 25'sd1024) >>> 11;
    return FreqWidth'(rounded);
  endfunction

  // round((16 s - 7 r) / 2^12) modulo 2^16: the phase vector is centred on symbol 3.5
  function automatic logic [PhaseWidth-1:0] phase_from_angles(angle_t phase_angle,
                                                              angle_t freq_angle);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [AngleWidth+3:0] turn;  // only the bits above the rounding are used
    /* verilator lint_on UNUSEDSIGNAL */
    turn = ((AngleWidth + 4)'(phase_angle) << 4) -
        (AngleWidth + 4)'(7 * (AngleWidth + 4)'(signed'(freq_angle))) +
        (AngleWidth + 4)'(1 << 11);
    return turn[AngleWidth+3-:PhaseWidth];
  endfunction

  // SEQUENCE

  // A sequence issues four pairs of operands, one a cycle, the first in the cycle it starts.
  est_state_e                 state_q;
  logic       [PairWidth-1:0] pair_q;
  logic                       more_q;  // pairs 1 .. 3 of a sequence remain
  logic                       operand_valid_q;
  logic                       product_valid_q;
  logic                       products_done_q;
  logic                       issue;
  logic                       rotate;
  logic                       begin_products;
  logic                       begin_rotate;
  logic                       cordic_done;
  angle_t                     cordic_angle;
  logic                       frac_done;
  logic                       amp_done;
  logic                       frac_ready_q;
  logic                       amp_ready_q;

  assign begin_products = state_q == EstMix;
  assign begin_rotate   = state_q == EstFreq && cordic_done;
  assign issue          = begin_products || begin_rotate || more_q;
  assign rotate         = state_q == EstFreq || state_q == EstRotate;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= EstIdle;
      pair_q          <= '0;
      more_q          <= 1'b0;
      operand_valid_q <= 1'b0;
      product_valid_q <= 1'b0;
      products_done_q <= 1'b0;
      frac_ready_q    <= 1'b0;
      amp_ready_q     <= 1'b0;
    end else begin
      operand_valid_q <= issue;
      product_valid_q <= operand_valid_q;
      products_done_q <= product_valid_q && !operand_valid_q;
      if (issue) begin
        pair_q <= pair_q + 1'b1;
        more_q <= pair_q != PairWidth'(Pairs - 1);
      end
      if (frac_done) frac_ready_q <= 1'b1;
      if (amp_done) amp_ready_q <= 1'b1;

      case (state_q)
        EstIdle: begin
          if (start_i) begin
            state_q      <= EstCurve;
            frac_ready_q <= 1'b0;
            amp_ready_q  <= 1'b0;
          end
        end
        EstCurve: begin
          state_q <= EstWeight;
        end
        EstWeight: begin
          state_q <= EstMix;
        end
        EstMix: begin
          state_q <= EstProducts;
        end
        EstProducts: begin
          if (products_done_q) state_q <= EstFreq;
        end
        EstFreq: begin
          if (cordic_done) state_q <= EstRotate;
        end
        EstRotate: begin
          if (products_done_q) state_q <= EstPhase;
        end
        EstPhase: begin
          if (cordic_done) state_q <= EstDone;
        end
        default: begin
          if (frac_ready_q && amp_ready_q) state_q <= EstIdle;
        end
      endcase
    end
  end

  // INTERPOLATION

  // The correlations are moved towards the neighbour on the higher side by m / 16 of a sample,
  // m = round(8 |n| / D) at most 8: m counts the k = 1 .. 8 with 16 |n| >= (2k - 1) D.
  localparam int unsigned CurveWidth = MetricWidth + 3;
  localparam int unsigned WeightWidth = 5;  // 0 .. 16, the weight m itself at most 8

  typedef logic signed [CurveWidth-1:0] curve_t;
  typedef logic signed [CurveWidth+4:0] scaled_curve_t;
  typedef logic [WeightWidth-1:0] weight_t;
  typedef logic signed [CorrWidth+WeightWidth:0] mix_t;

  curve_t  difference;
  curve_t  magnitude_q;
  curve_t  curvature_q;
  weight_t weight;
  logic    right_side_q;
  logic    zero_q;
  weight_t weight_q;
  corr_t   [Segments-1:0][1:0] mixed_q;

  assign difference = curve_t'({1'b0, right_i}) - curve_t'({1'b0, left_i});

  // The terms are registered first, because the weight takes three carry chains. The
  // multiples (2k - 1) D are formed by shifts and adds, so no multiplier is built.
  scaled_curve_t [8:1] multiple;

  always_comb begin
    weight = '0;
    for (int unsigned k = 1; k <= 8; k++) begin
      multiple[k] = '0;
      for (int unsigned bit_index = 0; bit_index < 4; bit_index++) begin
        if ((((2 * k - 1) >> bit_index) & 1) != 0) begin
          multiple[k] = multiple[k] + (scaled_curve_t'(curvature_q) <<< bit_index);
        end
      end
      if (!zero_q && scaled_curve_t'(magnitude_q) <<< 4 >= multiple[k]) begin
        weight = weight + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i && state_q == EstIdle) begin
      magnitude_q <= difference < 0 ? -difference : difference;
      curvature_q  <= curve_t'({1'b0, metric_i, 1'b0}) - curve_t'({1'b0, left_i}) -
          curve_t'({1'b0, right_i});
      right_side_q <= difference > 0;
      zero_q <= difference == '0;
    end
    if (state_q == EstCurve) begin
      weight_q <= weight;
    end
    if (state_q == EstWeight) begin
      for (int unsigned segment = 0; segment < Segments; segment++) begin
        for (int unsigned rail = 0; rail < 2; rail++) begin
          mix_t  mix;
          mix_t  step;
          corr_t neighbour;
          corr_t own;
          // An element of the packed port is unsigned, so it goes through a signed variable.
          own = corr_i[segment][rail];
          neighbour = right_side_q ? right_corr_i[segment][rail] : left_corr_i[segment][rail];
          // (16 - m) C + m C' as 16 C + m (C' - C), the product by shifts and adds of m's bits
          step = mix_t'(neighbour) - mix_t'(own);
          mix = (mix_t'(own) <<< 4) + mix_t'(8);
          for (int unsigned bit_index = 0; bit_index < WeightWidth - 1; bit_index++) begin
            if (weight_q[bit_index]) mix = mix + (step <<< bit_index);
          end
          mixed_q[segment][rail] <= corr_t'(mix >>> 4);
        end
      end
    end
  end

  // OPERANDS

  // Product pair p takes line segments 2p and 2p + 1 times the conjugates of their successors.
  // A rotation pair takes the same two segments and the table values of their angles. The
  // first rotation pair takes the angle straight from the CORDIC.
  angle_t freq_angle_q;
  angle_t freq_angle;
  corr_t [1:0][1:0] left_d;
  corr_t [1:0][1:0] right_d;
  corr_t [1:0][1:0] left_q;
  corr_t [1:0][1:0] right_q;

  assign freq_angle = state_q == EstFreq ? cordic_angle : freq_angle_q;

  // Line segment j is preamble segment G - 1 - j. The segment index wraps for the zero
  // segments beyond G, whose products are zero.
  for (genvar slot = 0; slot < 2; slot++) begin : g_operand
    logic [2:0] line_segment;
    logic [2:0] segment;

    assign line_segment = 3'({pair_q, 1'(slot)});
    assign segment = 3'(segments_i) - line_segment - 3'd1;
    assign left_d[slot] = mixed_q[line_segment];

    always_comb begin
      if (rotate) begin
        right_d[slot] = turn_back(freq_angle, segment);
      end else if (line_segment != 3'(Segments - 1)) begin
        right_d[slot][0] = mixed_q[line_segment+1][0];
        right_d[slot][1] = -mixed_q[line_segment+1][1];
      end else begin
        right_d[slot] = '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      left_q  <= left_d;
      right_q <= right_d;
    end
  end

  // COMPLEX PRODUCTS

  product_t [1:0][1:0] product_q;
  acc_t [1:0] acc_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      product_q[slot][0] <= product_t'(left_q[slot][0] * right_q[slot][0]) -
          product_t'(left_q[slot][1] * right_q[slot][1]);
      product_q[slot][1] <= product_t'(left_q[slot][0] * right_q[slot][1]) +
          product_t'(left_q[slot][1] * right_q[slot][0]);
    end
    if (operand_valid_q && !product_valid_q) begin
      acc_q <= '0;
    end else if (product_valid_q) begin
      for (int unsigned rail = 0; rail < 2; rail++) begin
        acc_q[rail] <= acc_q[rail] + acc_t'(product_q[0][rail]) + acc_t'(product_q[1][rail]);
      end
    end
  end

  // ANGLES

  logic cordic_start;

  assign cordic_start = products_done_q;

  gr_dmd_cordic #(
    .InWidth (AccWidth),
    .PerCycle(CordicPerCycle)
  ) u_cordic (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .start_i(cordic_start),
    .x_i    (acc_q[0]),
    .y_i    (acc_q[1]),
    .done_o (cordic_done),
    .angle_o(cordic_angle)
  );

  logic signed [FreqWidth-1:0] freq_q;
  logic [PhaseWidth-1:0] phase_q;

  always_ff @(posedge clk_i) begin
    if (begin_rotate) begin
      freq_angle_q <= cordic_angle;
      freq_q       <= freq_from_angle(cordic_angle);
    end
    if (state_q == EstPhase && cordic_done) begin
      phase_q <= phase_from_angles(cordic_angle, freq_angle_q);
    end
  end

  // TIMING FRACTION

  logic signed [FracWidth:0] offset;
  logic [FracWidth-1:0] offset_magnitude;
  logic [IndexWidth+FracWidth-1:0] position_q;

  gr_dmd_acq_frac u_frac (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (start_i && state_q == EstIdle),
    .metric_i   (metric_i),
    .left_i     (left_i),
    .right_i    (right_i),
    .done_o     (frac_done),
    .offset_o   (offset),
    .magnitude_o(offset_magnitude)
  );

  always_ff @(posedge clk_i) begin
    if (frac_done) begin
      position_q <= {base_i, FracWidth'(0)} + (IndexWidth + FracWidth)'(offset);
    end
  end

  // AMPLITUDE AND GAIN

  // The energy at the integer peak is low by the timing offset, so it is scaled by 1 + |d| / 2
  // (d in samples) before the tables. The result stays below 2^32.
  logic                   amp_start_q;
  logic [MetricWidth-1:0] amp_energy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amp_start_q <= 1'b0;
    end else begin
      amp_start_q <= frac_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frac_done) begin
      amp_energy_q <= energy_i + MetricWidth'(
          ((MetricWidth + FracWidth)'(energy_i) * (MetricWidth + FracWidth)'(offset_magnitude)) >>
          (FracWidth + 1));
    end
  end

  gr_dmd_acq_amp u_amp (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (amp_start_q),
    .energy_i   (amp_energy_q),
    .segments_i (segments_i),
    .done_o     (amp_done),
    .amplitude_o(amplitude_o),
    .gain_o     (gain_o)
  );

  assign done_o     = state_q == EstDone && frac_ready_q && amp_ready_q;
  assign position_o = position_q[IndexWidth+FracWidth-1:FracWidth];
  assign fraction_o = position_q[FracWidth-1:0];
  assign freq_o     = freq_q;
  assign phase_o    = phase_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == EstIdle);

  a_weight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == EstWeight |-> weight_q <= weight_t'(8));

  a_more_in_sequence :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      more_q |-> state_q == EstProducts || state_q == EstRotate);

  a_inputs_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != EstIdle |-> $stable(
      {segments_i, base_i, metric_i, left_i, right_i, energy_i, corr_i}
  ));
`endif

endmodule
