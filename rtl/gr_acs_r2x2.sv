// Radix-2x2 add-compare-select of one state on modulo metrics.
module gr_acs_r2x2
  import gr_ctc_pkg::*;
(
  input  metric_t [3:0] metric_i,   // successor or predecessor metric by z
  input  metric_t [3:0] gamma_i,    // branch metric by z, sign-extended
  input  logic          log_map_i,
  output metric_t       metric_o,
  output metric_t [2:0] diff_o      // {d2, d1, d0}
);

  localparam int unsigned CorrWidth = 3;
  localparam int unsigned HighWidth = MetricWidth - LutIndexWidth;
  localparam int unsigned ResultLowWidth = CorrWidth;

  typedef logic [CorrWidth-1:0] corr_t;
  typedef logic [HighWidth-1:0] high_t;
  typedef logic signed [LutIndexWidth+1:0] low_sum_t;  // -6 .. 37
  typedef logic [MetricWidth-1:ResultLowWidth] result_high_t;

  // Correction lut(|d|) of a modulo difference, zero once |d| reaches 32
  function automatic corr_t correction(metric_t diff, logic enable);
    logic                     negative;
    logic [LutIndexWidth-1:0] index;
    logic                     in_table;
    negative = diff[MetricWidth-1];
    index = negative ? LutIndexWidth'(-diff[LutIndexWidth-1:0]) : diff[LutIndexWidth-1:0];
    in_table = negative ? (&diff[MetricWidth-1:LutIndexWidth]) && (|diff[LutIndexWidth-1:0])
                        : ~|diff[MetricWidth-1:LutIndexWidth];
    return (enable && in_table) ? max_star_lut(index) : '0;
  endfunction

  metric_t      [              3:0] cand;
  metric_t                          diff01;
  metric_t                          diff23;
  metric_t                          diff02;
  metric_t                          diff03;
  metric_t                          diff12;
  metric_t                          diff13;
  logic                             pick0;  // m(0) wins the first pair
  logic                             pick2;  // m(2) wins the second pair
  logic                             pick_upper;  // a wins the second level
  corr_t                            corr0;
  corr_t                            corr1;
  corr_t                            corr2;
  metric_t                          upper_sel;
  metric_t                          lower_sel;
  metric_t                          upper;  // a
  metric_t                          lower;  // b
  metric_t                          diff_cross;  // d(a, b) before the corrections
  metric_t                          diff_second;
  low_sum_t                         low_sum;
  logic                             carry_up;
  logic                             carry_down;
  high_t                            cross_high;
  high_t                            second_high;
  logic                             second_negative;
  logic                             second_in_table;
  logic         [LutIndexWidth-1:0] second_index;
  metric_t                          winner;
  result_high_t                     upper_high_inc;
  result_high_t                     lower_high_inc;
  logic         [ ResultLowWidth:0] result_low;

  // CANDIDATES

  always_comb begin
    for (int z = 0; z < 4; z++) begin
      cand[z] = metric_i[z] + gamma_i[z];
    end
  end

  // PAIRWISE DIFFERENCES

  // Every difference is taken from the raw operands, so the compares do not wait for the
  // candidate sums and the cross differences are ready when the first level decides.
  assign diff01 = (metric_i[0] - metric_i[1]) + (gamma_i[0] - gamma_i[1]);
  assign diff23 = (metric_i[2] - metric_i[3]) + (gamma_i[2] - gamma_i[3]);
  assign diff02 = (metric_i[0] - metric_i[2]) + (gamma_i[0] - gamma_i[2]);
  assign diff03 = (metric_i[0] - metric_i[3]) + (gamma_i[0] - gamma_i[3]);
  assign diff12 = (metric_i[1] - metric_i[2]) + (gamma_i[1] - gamma_i[2]);
  assign diff13 = (metric_i[1] - metric_i[3]) + (gamma_i[1] - gamma_i[3]);

  // FIRST LEVEL

  assign pick0 = ~diff01[MetricWidth-1];
  assign pick2 = ~diff23[MetricWidth-1];
  assign corr0 = correction(diff01, log_map_i);
  assign corr1 = correction(diff23, log_map_i);

  assign upper_sel = pick0 ? cand[0] : cand[1];
  assign lower_sel = pick2 ? cand[2] : cand[3];
  assign upper = upper_sel + metric_t'(corr0);
  assign lower = lower_sel + metric_t'(corr1);

  // SECOND LEVEL

  // d(a, b) is the chosen cross difference plus the two corrections, a short late add.
  assign diff_cross = pick0 ? (pick2 ? diff02 : diff03) : (pick2 ? diff12 : diff13);

  // The corrections only move the low five bits, so the upper bits of d(a, b) come from the
  // cross difference with a carry of -1, 0 or +1. The sign and the table range are decoded
  // from flags of the cross difference and do not wait for that carry to propagate.
  assign low_sum = low_sum_t'({1'b0, diff_cross[LutIndexWidth-1:0]}) + low_sum_t'(corr0)
                 - low_sum_t'(corr1);
  assign carry_up = ~low_sum[LutIndexWidth+1] & low_sum[LutIndexWidth];
  assign carry_down = low_sum[LutIndexWidth+1];
  assign cross_high = diff_cross[MetricWidth-1:LutIndexWidth];

  always_comb begin
    logic high_zero;  // upper bits of d(a, b) all zero
    logic high_ones;  // upper bits of d(a, b) all one
    if (carry_up) begin
      high_zero = &cross_high;
      high_ones = cross_high == {{(HighWidth - 1) {1'b1}}, 1'b0};
      second_negative = cross_high[HighWidth-1] ^ (&cross_high[HighWidth-2:0]);
    end else if (carry_down) begin
      high_zero = cross_high == high_t'(1);
      high_ones = ~|cross_high;
      second_negative = cross_high[HighWidth-1] ^ (~|cross_high[HighWidth-2:0]);
    end else begin
      high_zero = ~|cross_high;
      high_ones = &cross_high;
      second_negative = cross_high[HighWidth-1];
    end
    second_index = second_negative ? LutIndexWidth'(-low_sum[LutIndexWidth-1:0])
                                   : low_sum[LutIndexWidth-1:0];
    second_in_table = second_negative ? high_ones && (|low_sum[LutIndexWidth-1:0]) : high_zero;
  end

  assign pick_upper = ~second_negative;
  assign corr2 = (log_map_i && second_in_table) ? max_star_lut(second_index) : '0;

  // d(a, b) itself only goes to the difference memory
  always_comb begin
    if (carry_up) second_high = cross_high + high_t'(1);
    else if (carry_down) second_high = cross_high - high_t'(1);
    else second_high = cross_high;
  end

  assign diff_second = {second_high, low_sum[LutIndexWidth-1:0]};

  // RESULT

  // Carry select on the last add, the incremented upper parts are ready before the correction.
  assign upper_high_inc = upper[MetricWidth-1:ResultLowWidth] + result_high_t'(1);
  assign lower_high_inc = lower[MetricWidth-1:ResultLowWidth] + result_high_t'(1);
  assign winner = pick_upper ? upper : lower;
  assign result_low = {1'b0, winner[ResultLowWidth-1:0]} + (ResultLowWidth + 1)'(corr2);

  always_comb begin
    metric_o[ResultLowWidth-1:0] = result_low[ResultLowWidth-1:0];
    if (!result_low[ResultLowWidth])
      metric_o[MetricWidth-1:ResultLowWidth] = winner[MetricWidth-1:ResultLowWidth];
    else if (pick_upper) metric_o[MetricWidth-1:ResultLowWidth] = upper_high_inc;
    else metric_o[MetricWidth-1:ResultLowWidth] = lower_high_inc;
  end

  assign diff_o = {diff_second, diff23, diff01};

  // ASSERTIONS

`ifndef SYNTHESIS
  // When the candidates lie on an arc shorter than the modulo bound, the result lies between
  // the best candidate and two corrections above it. Outside the bound only bit-exactness is
  // defined.
  typedef logic signed [MetricWidth-1:0] lead_t;

  localparam lead_t MaxLead = lead_t'(12);  // two corrections of 6
  localparam lead_t SpanBound = lead_t'(8191) - MaxLead;

  logic bounded;
  logic not_behind;
  logic near_best;

  always_comb begin
    lead_t lead;
    logic  on_arc;
    bounded = 1'b0;
    not_behind = 1'b1;
    near_best = 1'b0;
    for (int i = 0; i < 4; i++) begin
      on_arc = 1'b1;
      for (int j = 0; j < 4; j++) begin
        lead = cand[j] - cand[i];
        if (lead < 0 || lead > SpanBound) on_arc = 1'b0;
      end
      bounded = bounded | on_arc;
      lead = metric_o - cand[i];
      if (lead < 0) not_behind = 1'b0;
      if (lead >= 0 && lead <= MaxLead) near_best = 1'b1;
    end
  end

  always_comb begin
    a_acs_within_bound :
    assert final (!bounded || (not_behind && near_best))
    else $error("ACS result outside the candidate range");

    a_acs_max_log_selects :
    assert final (log_map_i || metric_o == cand[0] || metric_o == cand[1]
                  || metric_o == cand[2] || metric_o == cand[3])
    else $error("max-log ACS result is not a candidate");
  end
`endif

endmodule
