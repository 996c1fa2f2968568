// Traceback unit rebuilding the four successor metrics of one state.
module gr_tb_unit
  import gr_ctc_pkg::*;
(
  input  metric_t       metric_i,   // beta[k](s)
  input  metric_t [2:0] diff_i,     // {d2, d1, d0} stored for state s
  input  metric_t [3:0] gamma_i,    // gamma[k](s, z) by z, sign-extended
  input  logic          log_map_i,
  output metric_t [3:0] metric_o,   // beta[k+1](next(s, z)) by z
  output metric_t [3:0] sum_o       // m(z) = gamma + beta
);

  localparam int unsigned CorrWidth = 3;

  typedef logic [CorrWidth-1:0] corr_t;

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

  metric_t       diff0;
  metric_t       diff1;
  metric_t       diff2;
  logic          pick0;
  logic          pick2;
  logic          pick_upper;
  metric_t       upper_offset;  // a - beta[k](s)
  metric_t       lower_offset;  // b - beta[k](s)
  metric_t [3:0] sum_offset;  // m(z) - beta[k](s)

  assign diff0 = diff_i[0];
  assign diff1 = diff_i[1];
  assign diff2 = diff_i[2];
  assign pick0 = ~diff0[MetricWidth-1];
  assign pick2 = ~diff1[MetricWidth-1];
  assign pick_upper = ~diff2[MetricWidth-1];

  // OFFSETS FROM THE STATE METRIC

  // The stored differences and branch metrics fold into one offset per output, so the
  // metric itself passes a single adder and the traceback loop stays short.
  always_comb begin
    upper_offset = -metric_t'(correction(diff2, log_map_i));
    lower_offset = upper_offset;
    if (pick_upper) lower_offset = upper_offset - diff2;
    else upper_offset = lower_offset + diff2;

    sum_offset[0] = upper_offset - metric_t'(correction(diff0, log_map_i));
    sum_offset[1] = sum_offset[0];
    if (pick0) sum_offset[1] = sum_offset[0] - diff0;
    else sum_offset[0] = sum_offset[1] + diff0;

    sum_offset[2] = lower_offset - metric_t'(correction(diff1, log_map_i));
    sum_offset[3] = sum_offset[2];
    if (pick2) sum_offset[3] = sum_offset[2] - diff1;
    else sum_offset[2] = sum_offset[3] + diff1;
  end

  // REBUILT METRICS

  always_comb begin
    for (int z = 0; z < 4; z++) begin
      sum_o[z] = metric_i + sum_offset[z];
      metric_o[z] = metric_i + (sum_offset[z] - gamma_i[z]);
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
  end
`endif

endmodule
