// Backward recursion over the sub-windows of a window, one couple a cycle.
module gr_bwd_proc
  import gr_ctc_pkg::*;
#(
  parameter  gr_ctc_cfg_t CFG      = GR_CFG_UNIT,
  localparam int unsigned PosWidth = $clog2(SubWinLen)
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            clear_i,        // abort
  input  logic                            log_map_i,
  // couple from the branch metric unit
  input  logic                            valid_i,
  input  gamma_t      [         3:0][3:0] gamma_i,
  input  logic                            first_i,        // last couple of the sub-window
  input  logic                            last_i,         // first couple of the sub-window
  input  logic                            half_i,
  input  logic        [PosWidth-1:0]      pos_i,
  input  metric_vec_t                     start_i,        // beta after the sub-window
  // difference metrics of the traceback pair
  output logic                            dm_wr_o,
  output logic                            dm_half_o,
  output logic        [PosWidth-1:0]      dm_pos_o,
  output metric_t     [         1:0][2:0] dm_diff_o,
  // recursion step, a cycle after its difference metrics, for the traceback check
  output logic                            step_valid_o,
  output logic                            step_first_o,
  output logic                            step_half_o,
  output logic        [PosWidth-1:0]      step_pos_o,
  output metric_vec_t                     step_start_o,   // starting vector with step_first_o
  output metric_vec_t                     step_beta_o,    // beta at the couple
  // beta at the first couple of each sub-window, one register per buffer half
  output logic                            final_valid_o,
  output logic                            final_half_o,
  output metric_vec_t [         1:0]      final_beta_o
);

  localparam logic [2:0] TbState = code_tb_state(CFG);

  logic                             log_map_q;
  logic                             valid_q;
  logic                             first_q;
  logic                             last_q;
  logic                             half_q;
  logic        [ PosWidth-1:0]      pos_q;
  gamma_t      [          3:0][3:0] gamma_q;
  metric_vec_t                      start_q;  // for the traceback check only
  metric_vec_t                      beta_q;  // beta of the last couple processed
  metric_vec_t                      acs_out;
  metric_t     [NumStates-1:0][2:0] acs_diff;
  logic                             final_valid_q;
  logic                             final_half_q;
  metric_vec_t [          1:0]      final_q;
  logic                             step_valid_q;
  logic                             step_first_q;
  logic                             step_half_q;
  logic        [ PosWidth-1:0]      step_pos_q;
  metric_vec_t                      step_beta_q;

  // INPUT STAGE

  // The algorithm is held for the whole half, so a local copy takes the port delay and the
  // fanout to every correction table out of the recursion.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_map_q <= 1'b0;
      valid_q   <= 1'b0;
    end else begin
      log_map_q <= log_map_i;
      valid_q   <= valid_i && !clear_i;
    end
  end

  // The gamma and metric registers are reset although they carry data, so that the ACS never
  // works on values outside the modulo bound, not even before the first couple.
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
      last_q  <= last_i;
      half_q  <= half_i;
      pos_q   <= pos_i;
      if (first_i) start_q <= start_i;
    end
  end

  // RECURSION

  gr_acs_array #(
    .CFG     (CFG),
    .Backward(1'b1)
  ) u_acs (
    .metric_i (beta_q),
    .gamma_i  (gamma_q),
    .log_map_i(log_map_q),
    .metric_o (acs_out),
    .diff_o   (acs_diff)
  );

  // A new sub-window loads its starting vector straight into the metric register, which
  // keeps the select out of the loop. The result it replaces is already held in final_q.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beta_q <= '0;
    end else if (valid_i && first_i && !clear_i) begin
      beta_q <= start_i;
    end else if (valid_q) begin
      beta_q <= acs_out;
    end
  end

  // DIFFERENCE METRICS

  assign dm_wr_o   = valid_q;
  assign dm_half_o = half_q;
  assign dm_pos_o  = pos_q;
  assign dm_diff_o = {acs_diff[TbState], acs_diff[0]};

  // TRACEBACK CHECK

  // The step leaves a cycle late from its own registers, so that no port waits for the
  // recursion. The starting vector stays in start_q that long, as sub-windows hold four
  // couples at least.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= valid_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q) begin
      step_first_q <= first_q;
      step_half_q  <= half_q;
      step_pos_q   <= pos_q;
      step_beta_q  <= acs_out;
    end
  end

  assign step_valid_o = step_valid_q;
  assign step_first_o = step_first_q;
  assign step_half_o  = step_half_q;
  assign step_pos_o   = step_pos_q;
  assign step_start_o = start_q;
  assign step_beta_o  = step_beta_q;

  // SUB-WINDOW RESULT

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_valid_q <= 1'b0;
      final_half_q  <= 1'b0;
    end else begin
      final_valid_q <= valid_q && last_q && !clear_i;
      if (valid_q && last_q) final_half_q <= half_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_q <= '0;
    end else if (valid_q && last_q) begin
      final_q[half_q] <= acs_out;
    end
  end

  assign final_valid_o = final_valid_q;
  assign final_half_o  = final_half_q;
  assign final_beta_o  = final_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_bwd_log_map_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q |-> log_map_q == log_map_i)
  else $error("algorithm changed inside a half");

  // Sub-windows hold at least four couples, so a starting vector is never needed twice in a
  // row and a result never meets the next start.
  a_bwd_first_not_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !(first_i && last_i))
  else $error("sub-window of one couple");

  a_bwd_pos_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> (!last_i || pos_i == '0) && (!first_i || pos_i >= PosWidth'(3)))
  else $error("sub-window end flags disagree with position %0d", pos_i);

  // Inside a sub-window the couples arrive in descending positions of one half.
  logic                in_sub_q;
  logic                prev_half_q;
  logic [PosWidth-1:0] prev_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_sub_q <= 1'b0;
    end else if (clear_i) begin
      in_sub_q <= 1'b0;
    end else if (valid_i) begin
      in_sub_q <= !last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      prev_half_q <= half_i;
      prev_pos_q  <= pos_i;
    end
  end

  a_bwd_sequence :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && !clear_i |-> (in_sub_q ? !first_i && half_i == prev_half_q
                                          && pos_i == prev_pos_q - 1'b1 : first_i))
  else $error("backward couple out of order at position %0d", pos_i);
`endif

endmodule
