// Segmented preamble correlator over a word line, two sample offsets a cycle.
module gr_dmd_acq_corr #(
  parameter type ring_word_t = gr_dmd_pkg::ring_word_t,
  parameter int unsigned CorrWidth = 17,
  parameter int unsigned TauWidth = 8,
  localparam int unsigned Lanes = 2
) (
  input logic clk_i,
  input logic rst_ni,
  // words of the region, oldest first
  input logic in_valid_i,
  input ring_word_t in_word_i,
  input logic in_window_i,
  input logic signed [TauWidth-1:0] in_tau_i,
  input logic in_last_i,
  // coefficients by line position, newest word at position 0
  input logic [gr_dmd_pkg::PreambleMax-1:0][1:0] coef_i,
  input logic [gr_dmd_pkg::SegmentsWidth-1:0] segments_i,
  // metrics, energies E / 4 and segment correlations of offsets tau (even lane) and tau + 1
  // (odd lane)
  output logic out_valid_o,
  output logic signed [TauWidth-1:0] out_tau_o,
  output logic out_last_o,
  output logic [Lanes-1:0][gr_dmd_pkg::MetricWidth-1:0] out_metric_o,
  output logic [Lanes-1:0][gr_dmd_pkg::MetricWidth-1:0] out_energy_o,
  output logic signed [Lanes-1:0][gr_dmd_pkg::SegmentsMax-1:0][1:0][CorrWidth-1:0] out_corr_o
);

  import gr_dmd_pkg::*;

  localparam int unsigned Segments = SegmentsMax;
  localparam int unsigned Neighbours = Segments - 1;
  localparam int unsigned Stages = 4;
  localparam int unsigned CorrShift = 5;  // bits the metric drops from each rail of C_g
  localparam int unsigned RoundWidth = CorrWidth - CorrShift;
  localparam int unsigned SquareWidth = 2 * RoundWidth - 3;  // below 2^21
  localparam int unsigned ProductWidth = 2 * RoundWidth - 2;  // within +-2^21
  localparam int unsigned EnergyWidth = SquareWidth + 3;  // below 2^24
  localparam int unsigned NeighbourWidth = ProductWidth + 2;  // within +-7 x 2^21
  localparam int unsigned MagnitudeWidth = NeighbourWidth - 1;
  localparam int unsigned TotalWidth = EnergyWidth + 2;  // E + 2Y before scaling, below 2^25
  localparam int unsigned MetricShift = 2 * CorrShift - 3;  // back to the full width, then / 8

  typedef logic signed [CorrWidth-1:0] corr_t;
  typedef logic signed [RoundWidth-1:0] round_t;
  typedef logic signed [RoundWidth:0] rail_sum_t;
  typedef logic [SquareWidth-1:0] square_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic [EnergyWidth-1:0] energy_t;
  typedef logic signed [NeighbourWidth-1:0] neighbour_t;
  typedef logic [MagnitudeWidth-1:0] magnitude_t;
  typedef logic [TotalWidth-1:0] total_t;
  typedef corr_t [Lanes-1:0][Segments-1:0][1:0] corr_set_t;  // lane, segment, rail (0 I, 1 Q)
  typedef logic signed [SampleWidth:0] pair_t;

  // A sample as xI + xQ and xI - xQ: every rail of x conj(a) is one of them, or its negative.
  typedef struct packed {
    pair_t sum;
    pair_t difference;
  } pair_sample_t;

  typedef pair_sample_t [Lanes-1:0] pair_word_t;

  function automatic pair_sample_t pair_sample(iq_t sample);
    pair_sample_t result;
    result.sum        = pair_t'(sample.i) + pair_t'(sample.q);
    result.difference = pair_t'(sample.i) - pair_t'(sample.q);
    return result;
  endfunction

  // WORD LINE

  pair_word_t                 line_q       [PreambleMax];
  logic                       line_valid_q;
  logic signed [TauWidth-1:0] line_tau_q;
  logic                       line_last_q;

  // The words of a search arrive in consecutive cycles, so the line shifts in every cycle and
  // needs no enable on its 3,000 flops. What enters between searches is never part of a window.
  always_ff @(posedge clk_i) begin
    line_q[0] <= {pair_sample(in_word_i.odd), pair_sample(in_word_i.even)};
    for (int unsigned position = 1; position < PreambleMax; position++) begin
      line_q[position] <= line_q[position-1];
    end
    line_tau_q  <= in_tau_i;
    line_last_q <= in_last_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= 1'b0;
    end else begin
      line_valid_q <= in_valid_i && in_window_i;
    end
  end

  // SEGMENT CORRELATIONS

  // For a symbol of sign s = aI, with u = xI + xQ and v = xI - xQ, x conj(a) is (s u, -s v)
  // when aI = aQ and (s v, s u) otherwise. Each negation is taken as ~x + 1: the terms are
  // inverted here, and the ones of a segment are added as one constant that the preamble fixes
  // for the whole search.
  function automatic pair_t flip(pair_t value, logic invert);
    return value ^ {(SampleWidth + 1) {invert}};
  endfunction

  // The coefficients hold for a whole search, so the counts settle before the first window.
  logic [Segments-1:0][1:0][3:0] ones_q;  // 0 .. 8 a segment and rail

  always_ff @(posedge clk_i) begin
    for (int unsigned segment = 0; segment < Segments; segment++) begin
      logic [3:0] count_i;
      logic [3:0] count_q;
      count_i = '0;
      count_q = '0;
      for (int unsigned symbol = 0; symbol < SegmentLen; symbol++) begin
        logic [1:0] sign_bits;
        sign_bits = coef_i[segment*SegmentLen+symbol];
        count_i   = count_i + 4'(sign_bits[0]);
        count_q   = count_q + 4'(sign_bits[0] ^ (sign_bits[0] == sign_bits[1]));
      end
      ones_q[segment][0] <= count_i;
      ones_q[segment][1] <= count_q;
    end
  end

  corr_set_t corr;

  always_comb begin
    for (int unsigned segment = 0; segment < Segments; segment++) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        corr_t sum_i;
        corr_t sum_q;
        sum_i = corr_t'(ones_q[segment][0]);
        sum_q = corr_t'(ones_q[segment][1]);
        for (int unsigned symbol = 0; symbol < SegmentLen; symbol++) begin
          int unsigned position;
          pair_sample_t sample;
          logic negative;
          logic same;
          pair_t term_i;
          pair_t term_q;
          position = segment * SegmentLen + symbol;
          sample = line_q[position][lane];
          negative = coef_i[position][0];
          same = coef_i[position][0] == coef_i[position][1];
          term_i = flip(same ? sample.sum : sample.difference, negative);
          term_q = same ? flip(sample.difference, !negative) : flip(sample.sum, negative);
          sum_i = sum_i + corr_t'(term_i);
          sum_q = sum_q + corr_t'(term_q);
        end
        if (segment >= int'(segments_i)) begin
          sum_i = '0;
          sum_q = '0;
        end
        corr[lane][segment][0] = sum_i;
        corr[lane][segment][1] = sum_q;
      end
    end
  end

  // PIPELINE

  logic        [Stages-1:0]                       valid_q;
  logic signed [Stages-1:0][   TauWidth-1:0]      tau_q;
  logic        [Stages-1:0]                       last_q;
  corr_set_t   [Stages-1:0]                       corr_q;
  square_t     [ Lanes-1:0][   Segments-1:0]      square_q;
  product_t    [ Lanes-1:0][ Neighbours-1:0][1:0] product_q;
  energy_t     [ Lanes-1:0]                       energy_q;
  neighbour_t  [ Lanes-1:0][            1:0]      neighbour_q;
  logic        [ Lanes-1:0][MetricWidth-1:0]      metric_q;
  logic        [ Lanes-1:0][MetricWidth-1:0]      energy_quarter_q;
  total_t      [ Lanes-1:0]                       total;

  // ROUNDED CORRELATIONS

  round_t      [ Lanes-1:0][   Segments-1:0][1:0] rounded;
  rail_sum_t   [ Lanes-1:0][   Segments-1:0]      rail_sum;  // BI + BQ
  rail_sum_t   [ Lanes-1:0][   Segments-1:0]      rail_difference;  // BI - BQ

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      for (int unsigned segment = 0; segment < Segments; segment++) begin
        for (int unsigned rail = 0; rail < 2; rail++) begin
          rounded[lane][segment][rail] = round_t'((corr_q[0][lane][segment][rail] +
              corr_t'(1 << (CorrShift - 1))) >>> CorrShift);
        end
        rail_sum[lane][segment] = rail_sum_t'(rounded[lane][segment][0]) +
            rail_sum_t'(rounded[lane][segment][1]);
        rail_difference[lane][segment] = rail_sum_t'(rounded[lane][segment][0]) -
            rail_sum_t'(rounded[lane][segment][1]);
      end
    end
  end

  // MAGNITUDE

  // Y = max(U, U - (U >> 3) + (W >> 1)) takes the second form exactly when (W >> 1) > (U >> 3).
  // E + 2Y is formed for both orders of |ZI| and |ZQ| beside the three compares, and they only
  // select, so that no carry chain of the stage waits for another.
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      magnitude_t rail_i;
      magnitude_t rail_q;
      magnitude_t eighth_i;
      magnitude_t eighth_q;
      magnitude_t half_i;
      magnitude_t half_q;
      total_t     plain_i;
      total_t     plain_q;
      total_t     boosted_i;
      total_t     boosted_q;
      logic       larger_i;
      logic       boost_i;
      logic       boost_q;
      rail_i = magnitude_t'(neighbour_q[lane][0] < 0 ? -neighbour_q[lane][0] :
                            neighbour_q[lane][0]);
      rail_q = magnitude_t'(neighbour_q[lane][1] < 0 ? -neighbour_q[lane][1] :
                            neighbour_q[lane][1]);
      eighth_i = rail_i >> 3;
      eighth_q = rail_q >> 3;
      half_i = rail_i >> 1;
      half_q = rail_q >> 1;

      plain_i = total_t'(energy_q[lane]) + (total_t'(rail_i) << 1);
      plain_q = total_t'(energy_q[lane]) + (total_t'(rail_q) << 1);
      boosted_i = total_t'(energy_q[lane]) + (total_t'(rail_i) << 1) - (total_t'(eighth_i) << 1) +
          (total_t'(half_q) << 1);
      boosted_q = total_t'(energy_q[lane]) + (total_t'(rail_q) << 1) - (total_t'(eighth_q) << 1) +
          (total_t'(half_i) << 1);

      larger_i = rail_i >= rail_q;
      boost_i = half_q > eighth_i;
      boost_q = half_i > eighth_q;
      if (larger_i) begin
        total[lane] = boost_i ? boosted_i : plain_i;
      end else begin
        total[lane] = boost_q ? boosted_q : plain_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], line_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    tau_q[0]  <= line_tau_q;
    last_q[0] <= line_last_q;
    corr_q[0] <= corr;
    for (int unsigned stage = 1; stage < Stages; stage++) begin
      tau_q[stage]  <= tau_q[stage-1];
      last_q[stage] <= last_q[stage-1];
      corr_q[stage] <= corr_q[stage-1];
    end

    // Squares and neighbour products
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      for (int unsigned segment = 0; segment < Segments; segment++) begin
        square_q[lane][segment] <= square_t'(rounded[lane][segment][0] *
            rounded[lane][segment][0]) + square_t'(rounded[lane][segment][1] *
            rounded[lane][segment][1]);
      end
      // Line segment j is preamble segment G - 1 - j, so B_(g+1) conj(B_g) is line segment j
      // times the conjugate of line segment j + 1. With L the later and E the earlier segment,
      // it takes three multipliers: S = EI (LI + LQ), ZI = S - LQ (EI - EQ) and
      // ZQ = S - LI (EI + EQ).
      for (int unsigned pair = 0; pair < Neighbours; pair++) begin
        product_t shared;
        shared = product_t'(rounded[lane][pair+1][0] * rail_sum[lane][pair]);
        product_q[lane][pair][0] <= shared - product_t'(rounded[lane][pair][1] *
            rail_difference[lane][pair+1]);
        product_q[lane][pair][1] <= shared - product_t'(rounded[lane][pair][0] *
            rail_sum[lane][pair+1]);
      end
    end

    // Energies and neighbour sums
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      energy_t    energy;
      neighbour_t sum_i;
      neighbour_t sum_q;
      energy = '0;
      sum_i  = '0;
      sum_q  = '0;
      for (int unsigned segment = 0; segment < Segments; segment++) begin
        energy = energy + energy_t'(square_q[lane][segment]);
      end
      for (int unsigned pair = 0; pair < Neighbours; pair++) begin
        sum_i = sum_i + neighbour_t'(product_q[lane][pair][0]);
        sum_q = sum_q + neighbour_t'(product_q[lane][pair][1]);
      end
      energy_q[lane]       <= energy;
      neighbour_q[lane][0] <= sum_i;
      neighbour_q[lane][1] <= sum_q;
    end

    // Metrics
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      metric_q[lane]         <= MetricWidth'(total[lane]) << MetricShift;
      energy_quarter_q[lane] <= MetricWidth'(energy_q[lane]) << (MetricShift + 1);
    end
  end

  assign out_valid_o  = valid_q[Stages-1];
  assign out_tau_o    = tau_q[Stages-1];
  assign out_last_o   = last_q[Stages-1];
  assign out_metric_o = metric_q;
  assign out_energy_o = energy_quarter_q;
  assign out_corr_o   = corr_q[Stages-1];

  // ASSERTIONS

`ifndef SYNTHESIS
  a_segments_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_valid_q |-> segments_i >= SegmentsWidth'(SegmentsMin) &&
      segments_i <= SegmentsWidth'(SegmentsMax));

  // A window needs its P words in consecutive cycles, because the line shifts in every cycle.
  logic [6:0] run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
    end else if (!in_valid_i) begin
      run_q <= '0;
    end else if (run_q != 7'(PreambleMax)) begin
      run_q <= run_q + 1'b1;
    end
  end

  a_window_consecutive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_window_i |-> run_q >= 7'({segments_i, 3'b000}) - 7'd1);

  // C_g is within 2^15, so abs(B_g)^2 stays below 2^20 + 2^11, which bounds E, Z and the metric.
  localparam int unsigned SquareLimit = (1 << (2 * (CorrWidth - 2 - CorrShift))) +
      (1 << (CorrWidth - 1 - CorrShift));

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_range
    a_energy_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[2] |-> energy_q[lane] < energy_t'(8 * SquareLimit));

    a_neighbour_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[2] |-> neighbour_q[lane][0] < neighbour_t'(7 * SquareLimit) &&
        neighbour_q[lane][0] > -neighbour_t'(7 * SquareLimit) &&
        neighbour_q[lane][1] < neighbour_t'(7 * SquareLimit) &&
        neighbour_q[lane][1] > -neighbour_t'(7 * SquareLimit));

    a_metric_width :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[2] |-> total[lane] < total_t'(1) << (MetricWidth - MetricShift));
  end

  if (CorrWidth < 17) begin : g_width_check
    $error("CorrWidth must hold 8 terms of x conj(a)");
  end

  if (CorrShift < 2) begin : g_shift_check
    $error("CorrShift must be at least 2 for the metric's scaling");
  end
`endif

endmodule
