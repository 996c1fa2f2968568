// Timing harness closing the traceback pair on its two-state register.
module gr_tb_loop_top
  import gr_ctc_pkg::*;
#(
  parameter gr_ctc_cfg_t CFG = GR_CFG_PAYLOAD
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   load_i,
  input  metric_t     [1:0]      metric_i,
  input  metric_t     [1:0][2:0] diff_i,
  input  gamma_t      [3:0][3:0] gamma_i,
  input  logic                   log_map_i,
  output metric_vec_t            metric_o,
  output metric_t     [1:0][3:0] sum_o
);

  localparam logic [2:0] TbState = code_tb_state(CFG);

  logic                   load_q;
  metric_t     [1:0]      init_q;
  metric_t     [1:0][2:0] diff_q;
  lut_value_t  [1:0][2:0] corr_q;
  gamma_t      [3:0][3:0] gamma_q;
  logic                   log_map_q;
  metric_t     [1:0]      state_q;  // beta[k] of state 0 and state t
  metric_vec_t            rebuilt_q;
  metric_t     [1:0][3:0] sum_q;
  metric_vec_t            tb_metric;
  metric_t     [1:0][3:0] tb_sum;

  // INPUT REGISTERS

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= 1'b0;
      init_q <= '0;
      diff_q <= '0;
      corr_q <= '0;
      gamma_q <= '0;
      log_map_q <= 1'b0;
    end else begin
      load_q <= load_i;
      init_q <= metric_i;
      diff_q <= diff_i;
      for (int unit = 0; unit < 2; unit++) begin
        for (int k = 0; k < 3; k++) begin
          corr_q[unit][k] <= max_star_corr(diff_i[unit][k], log_map_i);
        end
      end
      gamma_q   <= gamma_i;
      log_map_q <= log_map_i;
    end
  end

  // TRACEBACK

  gr_tb_pair #(
    .CFG(CFG)
  ) u_pair (
    .metric_i (state_q),
    .diff_i   (diff_q),
    .corr_i   (corr_q),
    .gamma_i  (gamma_q),
    .log_map_i(log_map_q),
    .metric_o (tb_metric),
    .sum_o    (tb_sum)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      rebuilt_q <= '0;
      sum_q <= '0;
    end else begin
      state_q <= load_q ? init_q : {tb_metric[TbState], tb_metric[0]};
      rebuilt_q <= tb_metric;
      sum_q <= tb_sum;
    end
  end

  assign metric_o = rebuilt_q;
  assign sum_o = sum_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_state_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(state_q));
`endif

endmodule
