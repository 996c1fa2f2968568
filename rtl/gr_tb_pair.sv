// Traceback pair rebuilding all eight successor metrics from states 0 and t.
module gr_tb_pair
  import gr_ctc_pkg::*;
#(
  parameter gr_ctc_cfg_t CFG = GR_CFG_UNIT
) (
  input  metric_t     [1:0]      metric_i,   // beta[k] of state 0 and state t
  input  metric_t     [1:0][2:0] diff_i,     // {d2, d1, d0} of state 0 and state t
  input  lut_value_t  [1:0][2:0] corr_i,     // lut(|d|) of those differences
  input  gamma_t      [3:0][3:0] gamma_i,    // gamma by [z][{y, w}]
  input  logic                   log_map_i,
  output metric_vec_t            metric_o,   // beta[k+1] by state
  output metric_t     [1:0][3:0] sum_o       // m(z) of state 0 and state t
);

  localparam logic [2:0] TbState = code_tb_state(CFG);

  metric_t [1:0][3:0] unit_metric;

  // TRACEBACK UNITS

  for (genvar unit = 0; unit < 2; unit++) begin : g_unit
    localparam logic [2:0] State = (unit == 0) ? 3'd0 : TbState;

    metric_t [3:0] unit_gamma;

    for (genvar z = 0; z < 4; z++) begin : g_input
      localparam logic [1:0] Parity = code_parity(CFG, State, 2'(z));

      assign unit_gamma[z] = metric_t'(gamma_i[z][Parity]);
    end

    gr_tb_unit u_tb (
      .metric_i (metric_i[unit]),
      .diff_i   (diff_i[unit]),
      .corr_i   (corr_i[unit]),
      .gamma_i  (unit_gamma),
      .log_map_i(log_map_i),
      .metric_o (unit_metric[unit]),
      .sum_o    (sum_o[unit])
    );
  end

  // SUCCESSOR ORDER

  for (genvar unit = 0; unit < 2; unit++) begin : g_scatter
    localparam logic [2:0] State = (unit == 0) ? 3'd0 : TbState;

    for (genvar z = 0; z < 4; z++) begin : g_input
      localparam logic [2:0] Next = code_next(CFG, State, 2'(z));

      assign metric_o[Next] = unit_metric[unit][z];
    end
  end

  // ASSERTIONS

  // Every state of the pair needs four different successors, or some rebuilt metric is
  // left undriven.
  for (genvar unit = 0; unit < 2; unit++) begin : g_check_unit
    localparam logic [2:0] State = (unit == 0) ? 3'd0 : TbState;

    for (genvar z = 0; z < 4; z++) begin : g_check_input
      for (genvar other = z + 1; other < 4; other++) begin : g_check_other
        if (code_next(CFG, State, 2'(z)) == code_next(CFG, State, 2'(other))) begin : g_merged
          $error("state %0d reaches one successor under inputs %0d and %0d", State, z, other);
        end
      end
    end
  end

endmodule
