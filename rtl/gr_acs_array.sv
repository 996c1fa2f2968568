// Eight radix-2x2 ACS units forming one step of the backward or forward recursion.
module gr_acs_array
  import gr_ctc_pkg::*;
#(
  parameter gr_ctc_cfg_t CFG      = GR_CFG_UNIT,
  parameter bit          Backward = 1'b1
) (
  input  metric_vec_t                      metric_i,   // beta[k+1] or alpha[k]
  input  gamma_t      [          3:0][3:0] gamma_i,    // gamma by [z][{y, w}]
  input  logic                             log_map_i,
  output metric_vec_t                      metric_o,   // beta[k] or alpha[k+1]
  output metric_t     [NumStates-1:0][2:0] diff_o      // {d2, d1, d0} by state
);

  for (genvar s = 0; s < NumStates; s++) begin : g_state
    metric_t [3:0] acs_metric;
    metric_t [3:0] acs_gamma;

    // TRELLIS WIRING

    for (genvar z = 0; z < 4; z++) begin : g_input
      localparam logic [2:0] Successor = code_next(CFG, 3'(s), 2'(z));
      localparam logic [2:0] Predecessor = code_prev(CFG, 3'(s), 2'(z));
      localparam logic [2:0] Neighbour = Backward ? Successor : Predecessor;
      localparam logic [2:0] Source = Backward ? 3'(s) : Neighbour;
      localparam logic [1:0] Parity = code_parity(CFG, Source, 2'(z));

      assign acs_metric[z] = metric_i[Neighbour];
      assign acs_gamma[z]  = metric_t'(gamma_i[z][Parity]);
    end

    gr_acs_r2x2 u_acs (
      .metric_i (acs_metric),
      .gamma_i  (acs_gamma),
      .log_map_i(log_map_i),
      .metric_o (metric_o[s]),
      .diff_o   (diff_o[s])
    );
  end

  // ASSERTIONS

  // The predecessor search returns state 0 when the taps leave a state without one.
  for (genvar s = 0; s < NumStates; s++) begin : g_check_state
    for (genvar z = 0; z < 4; z++) begin : g_check_input
      if (code_next(CFG, code_prev(CFG, 3'(s), 2'(z)), 2'(z)) != 3'(s)) begin : g_no_predecessor
        $error("state %0d has no predecessor under input %0d", s, z);
      end
    end
  end

endmodule
