// Test top for the ACS arrays and the traceback pair at the payload configuration.
module tb_acs
  import gr_ctc_pkg::*;
(
  // The clock only reaches the bound assertion gate.
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                             clk_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  metric_vec_t                      metric_i,
  input  gamma_t      [          3:0][3:0] gamma_i,
  input  logic                             log_map_i,
  output metric_vec_t                      bwd_metric_o,
  output metric_t     [NumStates-1:0][2:0] bwd_diff_o,
  output metric_vec_t                      fwd_metric_o,
  output metric_t     [NumStates-1:0][2:0] fwd_diff_o,
  input  metric_t     [          1:0]      tb_metric_i,
  input  metric_t     [          1:0][2:0] tb_diff_i,
  output metric_vec_t                      tb_metric_o,
  output metric_t     [          1:0][3:0] tb_sum_o
);

  gr_acs_array #(
    .CFG     (GR_CFG_PAYLOAD),
    .Backward(1'b1)
  ) u_bwd (
    .metric_i (metric_i),
    .gamma_i  (gamma_i),
    .log_map_i(log_map_i),
    .metric_o (bwd_metric_o),
    .diff_o   (bwd_diff_o)
  );

  gr_acs_array #(
    .CFG     (GR_CFG_PAYLOAD),
    .Backward(1'b0)
  ) u_fwd (
    .metric_i (metric_i),
    .gamma_i  (gamma_i),
    .log_map_i(log_map_i),
    .metric_o (fwd_metric_o),
    .diff_o   (fwd_diff_o)
  );

  // The forward processor feeds the pair with the corrections of the stored differences.
  lut_value_t [1:0][2:0] tb_corr;

  always_comb begin
    for (int unit = 0; unit < 2; unit++) begin
      for (int k = 0; k < 3; k++) begin
        tb_corr[unit][k] = max_star_corr(tb_diff_i[unit][k], log_map_i);
      end
    end
  end

  gr_tb_pair #(
    .CFG(GR_CFG_PAYLOAD)
  ) u_tb (
    .metric_i (tb_metric_i),
    .diff_i   (tb_diff_i),
    .corr_i   (tb_corr),
    .gamma_i  (gamma_i),
    .log_map_i(log_map_i),
    .metric_o (tb_metric_o),
    .sum_o    (tb_sum_o)
  );

endmodule
