// Timing harness closing one ACS array on its own metric register.
module gr_acs_loop_top
  import gr_ctc_pkg::*;
#(
  parameter gr_ctc_cfg_t CFG      = GR_CFG_PAYLOAD,
  parameter bit          Backward = 1'b1
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   load_i,
  input  metric_vec_t            metric_i,
  input  gamma_t      [3:0][3:0] gamma_i,
  input  logic                   log_map_i,
  output metric_vec_t            metric_o,
  output metric_t     [1:0][2:0] diff_o
);

  localparam logic [2:0] TbState = code_tb_state(CFG);

  logic                             load_q;
  metric_vec_t                      init_q;
  gamma_t      [          3:0][3:0] gamma_q;
  logic                             log_map_q;
  metric_vec_t                      metric_q;
  metric_t     [          1:0][2:0] diff_q;
  metric_vec_t                      acs_metric;
  metric_t     [NumStates-1:0][2:0] acs_diff;

  // INPUT REGISTERS

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= 1'b0;
      init_q <= '0;
      gamma_q <= '0;
      log_map_q <= 1'b0;
    end else begin
      load_q <= load_i;
      init_q <= metric_i;
      gamma_q <= gamma_i;
      log_map_q <= log_map_i;
    end
  end

  // RECURSION

  gr_acs_array #(
    .CFG     (CFG),
    .Backward(Backward)
  ) u_array (
    .metric_i (metric_q),
    .gamma_i  (gamma_q),
    .log_map_i(log_map_q),
    .metric_o (acs_metric),
    .diff_o   (acs_diff)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      metric_q <= '0;
      diff_q   <= '0;
    end else begin
      metric_q <= load_q ? init_q : acs_metric;
      diff_q   <= {acs_diff[TbState], acs_diff[0]};
    end
  end

  assign metric_o = metric_q;
  assign diff_o   = diff_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_metric_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(metric_q));
`endif

endmodule
