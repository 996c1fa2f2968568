// Forward recursion over the window beside the traceback of the sub-window betas.
module gr_fwd_proc
  import gr_ctc_pkg::*;
#(
  parameter  gr_ctc_cfg_t CFG      = GR_CFG_UNIT,
  parameter  type         side_t   = logic,
  localparam int unsigned PosWidth = $clog2(SubWinLen)
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            clear_i,       // abort
  input  logic                            log_map_i,
  input  logic                            alpha_load_i,  // start of a half
  input  metric_vec_t                     alpha_init_i,
  // couple from the branch metric unit, ascending
  input  logic                            valid_i,
  input  gamma_t      [         3:0][3:0] gamma_i,
  input  logic                            first_i,       // first couple of a sub-window
  input  logic                            half_i,
  input  logic        [PosWidth-1:0]      pos_i,
  input  side_t                           side_i,
  input  metric_t     [         1:0][1:0] start_beta_i,  // by half, states 0 and t
  // difference metrics, read here and returned one cycle later
  output logic                            dm_rd_o,
  output logic                            dm_half_o,
  output logic        [PosWidth-1:0]      dm_pos_o,
  input  metric_t     [         1:0][2:0] dm_diff_i,
  // metrics of the couple for the LLR unit
  output logic                            valid_o,
  output metric_vec_t                     alpha_o,       // alpha[k]
  output metric_vec_t                     beta_o,        // rebuilt beta[k+1]
  output metric_t     [         1:0][3:0] sum_o,         // m(z) of states 0 and t
  output gamma_t      [         3:0][3:0] gamma_o,
  output side_t                           side_o
);

  localparam logic [2:0] TbState = code_tb_state(CFG);

  logic                             log_map_q;
  logic                             valid_q;
  logic                             first_q;
  logic                             half_q;
  gamma_t      [          3:0][3:0] gamma_q;
  side_t                            side_q;
  logic                             step_valid_q;
  gamma_t      [          3:0][3:0] step_gamma_q;
  side_t                            step_side_q;
  metric_t     [          1:0][2:0] dm_diff;
  lut_value_t  [          1:0][2:0] dm_corr;
  metric_t     [          1:0][2:0] diff_q;
  lut_value_t  [          1:0][2:0] corr_q;
  logic                             corr_log_map_q;  // algorithm of corr_q
  metric_vec_t                      alpha_q;
  metric_vec_t                      alpha_next;
  metric_t     [          1:0]      tb_q;  // beta[k] of states 0 and t
  metric_vec_t                      tb_out;
  metric_t     [NumStates-1:0][2:0] unused_diff;

  // INPUT STAGE

  // The algorithm is held for the whole half, so a local copy takes the port delay and the
  // fanout to every correction table out of both loops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_map_q <= 1'b0;
      valid_q   <= 1'b0;
    end else begin
      log_map_q <= log_map_i;
      valid_q   <= valid_i && !clear_i;
    end
  end

  // Registers feeding the recursions are reset, so that neither loop ever sees values
  // outside the modulo bound.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gamma_q <= '0;
    end else if (valid_i) begin
      gamma_q <= gamma_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      first_q <= first_i;
      half_q  <= half_i;
      side_q  <= side_i;
    end
  end

  assign dm_rd_o   = valid_i;
  assign dm_half_o = half_i;
  assign dm_pos_o  = pos_i;

  // RECURSION STAGE

  // The difference metrics and their corrections are registered before the traceback, so
  // that neither the memory read nor the correction table lies on a path to a port. Between
  // couples they are forced to zero, because the memory output holds whatever it read last,
  // or nothing defined after reset.
  assign dm_diff   = valid_q ? dm_diff_i : '0;

  always_comb begin
    for (int unit = 0; unit < 2; unit++) begin
      for (int k = 0; k < 3; k++) begin
        dm_corr[unit][k] = max_star_corr(dm_diff[unit][k], log_map_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q   <= 1'b0;
      step_gamma_q   <= '0;
      diff_q         <= '0;
      corr_q         <= '0;
      corr_log_map_q <= 1'b0;
    end else begin
      step_valid_q   <= valid_q && !clear_i;
      diff_q         <= dm_diff;
      corr_q         <= dm_corr;
      corr_log_map_q <= log_map_q;
      if (valid_q) step_gamma_q <= gamma_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q) step_side_q <= side_q;
  end

  // FORWARD RECURSION

  gr_acs_array #(
    .CFG     (CFG),
    .Backward(1'b0)
  ) u_acs (
    .metric_i (alpha_q),
    .gamma_i  (step_gamma_q),
    .log_map_i(log_map_q),
    .metric_o (alpha_next),
    .diff_o   (unused_diff)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alpha_q <= '0;
    end else if (alpha_load_i) begin
      alpha_q <= alpha_init_i;
    end else if (step_valid_q) begin
      alpha_q <= alpha_next;
    end
  end

  // TRACEBACK

  gr_tb_pair #(
    .CFG(CFG)
  ) u_tb (
    .metric_i (tb_q),
    .diff_i   (diff_q),
    .corr_i   (corr_q),
    .gamma_i  (step_gamma_q),
    .log_map_i(corr_log_map_q),
    .metric_o (tb_out),
    .sum_o    (sum_o)
  );

  // A sub-window loads its starting beta one stage ahead of its first couple, so the
  // traceback loop has no select at its input.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb_q <= '0;
    end else if (valid_q && first_q && !clear_i) begin
      tb_q <= start_beta_i[half_q];
    end else if (step_valid_q) begin
      tb_q <= {tb_out[TbState], tb_out[0]};
    end
  end

  assign valid_o = step_valid_q;
  assign alpha_o = alpha_q;
  assign beta_o  = tb_out;
  assign gamma_o = step_gamma_q;
  assign side_o  = step_side_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  // Couples of a sub-window arrive in ascending positions of one half.
  logic                in_sub_q;
  logic                prev_half_q;
  logic [PosWidth-1:0] prev_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_sub_q <= 1'b0;
    end else if (clear_i || alpha_load_i) begin
      in_sub_q <= 1'b0;
    end else if (valid_i) begin
      in_sub_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      prev_half_q <= half_i;
      prev_pos_q  <= pos_i;
    end
  end

  a_fwd_sequence :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && !clear_i && in_sub_q && !first_i |-> half_i == prev_half_q
      && pos_i == prev_pos_q + 1'b1)
  else $error("forward couple out of order at position %0d", pos_i);

  a_fwd_first_at_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> first_i == (pos_i == '0))
  else $error("sub-window start flag at position %0d", pos_i);

  a_fwd_no_load_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alpha_load_i |-> !valid_q && !step_valid_q)
  else $error("alpha loaded during a recursion step");

  a_fwd_log_map_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q || step_valid_q |-> log_map_q == log_map_i)
  else $error("algorithm changed inside a half");
`endif

endmodule
