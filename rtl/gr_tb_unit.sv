// Traceback unit rebuilding the four successor metrics of one state.
module gr_tb_unit
  import gr_ctc_pkg::*;
(
  input  metric_t          metric_i,   // beta[k](s)
  input  metric_t    [2:0] diff_i,     // {d2, d1, d0} stored for state s
  input  lut_value_t [2:0] corr_i,     // lut(|d|) of each stored difference
  input  metric_t    [3:0] gamma_i,    // gamma[k](s, z) by z, sign-extended
  input  logic             log_map_i,
  output metric_t    [3:0] metric_o,   // beta[k+1](next(s, z)) by z
  output metric_t    [3:0] sum_o       // m(z) = gamma + beta
);

  localparam int unsigned NegatedTerms[4] = '{0, 1, 1, 2};  // terms taken negated, by z

  typedef struct packed {
    metric_t sum;
    metric_t carry;
  } carry_save_t;

  // Three operands to two without carry propagation
  function automatic carry_save_t compress(metric_t a, metric_t b, metric_t c);
    carry_save_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  metric_t       diff0;
  metric_t       diff1;
  metric_t       diff2;
  logic          pick0;
  logic          pick2;
  logic          pick_upper;
  metric_t       corr_upper;  // lut(|d2|) + lut(|d0|)
  metric_t       corr_lower;  // lut(|d2|) + lut(|d1|)
  metric_t [3:0] branch_term;  // a or b less beta[k](s), before the corrections
  metric_t [3:0] pair_term;  // m(z) less a or b, before the corrections

  assign diff0 = diff_i[0];
  assign diff1 = diff_i[1];
  assign diff2 = diff_i[2];
  assign pick0 = ~diff0[MetricWidth-1];
  assign pick2 = ~diff1[MetricWidth-1];
  assign pick_upper = ~diff2[MetricWidth-1];

  // TERMS OF THE STORED DIFFERENCES

  // Every rebuilt value is beta[k](s) plus terms that need only the signs of the stored
  // differences, plus a bias of corrections. A negated term enters as its complement and its
  // +1 goes into the bias.
  assign corr_upper = metric_t'(corr_i[2]) + metric_t'(corr_i[0]);
  assign corr_lower = metric_t'(corr_i[2]) + metric_t'(corr_i[1]);

  assign branch_term[0] = pick_upper ? '0 : diff2;
  assign branch_term[1] = pick_upper ? '0 : diff2;
  assign branch_term[2] = pick_upper ? ~diff2 : '1;
  assign branch_term[3] = pick_upper ? ~diff2 : '1;

  assign pair_term[0] = pick0 ? '0 : diff0;
  assign pair_term[1] = pick0 ? ~diff0 : '1;
  assign pair_term[2] = pick2 ? '0 : diff1;
  assign pair_term[3] = pick2 ? ~diff1 : '1;

  // REBUILT METRICS

  // Carry-save sums, so that the path from the difference memory passes one carry chain
  always_comb begin
    carry_save_t first;
    carry_save_t with_gamma;
    carry_save_t sum_total;
    carry_save_t metric_total;
    metric_t     corr;
    for (int z = 0; z < 4; z++) begin
      corr = (z < 2) ? corr_upper : corr_lower;
      first = compress(metric_i, branch_term[z], pair_term[z]);
      sum_total = compress(first.sum, first.carry, metric_t'(NegatedTerms[z]) - corr);
      with_gamma = compress(first.sum, first.carry, ~gamma_i[z]);
      metric_total =
          compress(with_gamma.sum, with_gamma.carry, metric_t'(NegatedTerms[z] + 1) - corr);
      sum_o[z] = sum_total.sum + sum_total.carry;
      metric_o[z] = metric_total.sum + metric_total.carry;
    end
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  // An ACS step on the rebuilt metrics must return the state metric and the stored
  // differences, for any input and across the modulo wrap.
  metric_t       check_metric;
  metric_t [2:0] check_diff;

  gr_acs_r2x2 u_check_acs (
    .metric_i (metric_o),
    .gamma_i  (gamma_i),
    .log_map_i(log_map_i),
    .metric_o (check_metric),
    .diff_o   (check_diff)
  );

  always_comb begin
    a_tb_inverts_acs :
    assert final (check_metric == metric_i && check_diff == diff_i)
    else $error("traceback does not invert the ACS step");

    for (int k = 0; k < 3; k++) begin
      a_tb_corrections :
      assert final (corr_i[k] == max_star_corr(diff_i[k], log_map_i))
      else $error("correction %0d does not match its stored difference", k);
    end
  end
`endif

endmodule
