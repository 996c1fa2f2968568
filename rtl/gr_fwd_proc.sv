// Forward recursion over the window beside the traceback of the sub-window betas.
module gr_fwd_proc
  import gr_ctc_pkg::*;
#(
  parameter  gr_ctc_cfg_t CFG      = GR_CFG_PAYLOAD,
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

  logic                             valid_q;
  gamma_t      [          3:0][3:0] gamma_q;
  side_t                            side_q;
  metric_vec_t                      alpha_q;
  metric_vec_t                      alpha_next;
  metric_t     [          1:0]      tb_q;  // beta[k] of states 0 and t
  metric_t     [          1:0][2:0] tb_diff;
  metric_vec_t                      tb_out;
  metric_t     [NumStates-1:0][2:0] unused_diff;

  // INPUT STAGE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i && !clear_i;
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
    if (valid_i) side_q <= side_i;
  end

  assign dm_rd_o   = valid_i;
  assign dm_half_o = half_i;
  assign dm_pos_o  = pos_i;

  // FORWARD RECURSION

  gr_acs_array #(
    .CFG     (CFG),
    .Backward(1'b0)
  ) u_acs (
    .metric_i (alpha_q),
    .gamma_i  (gamma_q),
    .log_map_i(log_map_i),
    .metric_o (alpha_next),
    .diff_o   (unused_diff)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alpha_q <= '0;
    end else if (alpha_load_i) begin
      alpha_q <= alpha_init_i;
    end else if (valid_q) begin
      alpha_q <= alpha_next;
    end
  end

  // TRACEBACK

  // The difference metrics are forced to zero between couples, because the memory output
  // holds whatever it read last, or nothing defined after reset.
  assign tb_diff = valid_q ? dm_diff_i : '0;

  gr_tb_pair #(
    .CFG(CFG)
  ) u_tb (
    .metric_i (tb_q),
    .diff_i   (tb_diff),
    .gamma_i  (gamma_q),
    .log_map_i(log_map_i),
    .metric_o (tb_out),
    .sum_o    (sum_o)
  );

  // A sub-window loads its starting beta when its first couple enters, so the traceback loop
  // has no select at its input.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb_q <= '0;
    end else if (valid_i && first_i && !clear_i) begin
      tb_q <= start_beta_i[half_i];
    end else if (valid_q) begin
      tb_q <= {tb_out[TbState], tb_out[0]};
    end
  end

  assign valid_o = valid_q;
  assign alpha_o = alpha_q;
  assign beta_o  = tb_out;
  assign gamma_o = gamma_q;
  assign side_o  = side_q;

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
  assert property (@(posedge clk_i) disable iff (!rst_ni) alpha_load_i |-> !valid_q)
  else $error("alpha loaded during a recursion step");
`endif

endmodule
