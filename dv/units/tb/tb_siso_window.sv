// Testbench top of one SISO window with flat ports and observation points.
module tb_siso_window
  import gr_ctc_pkg::*;
#(
  parameter int unsigned WINDOWS = 8
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic                           start_i,
  input  logic [   $bits(win_cmd_t)-1:0] cmd_i,
  input  logic                           abort_i,
  output logic                           done_o,
  output logic [   $bits(win_rsp_t)-1:0] rsp_o,
  output logic [   $bits(bnd_vec_t)-1:0] alpha_end_o,
  output logic [   $bits(bnd_vec_t)-1:0] beta_start_o,
  input  logic                           bnd_load_i,
  input  logic                           bnd_dec_i,
  input  logic [   $bits(bnd_vec_t)-1:0] alpha_in_i,
  input  logic [   $bits(bnd_vec_t)-1:0] beta_in_i,
  input  logic                           addr_valid_i,
  output logic                           addr_ready_o,
  input  logic [   $bits(bo_addr_t)-1:0] addr_i,
  output logic                           in_rd_valid_o,
  output logic [ $bits(in_rd_req_t)-1:0] in_rd_req_o,
  input  logic [ $bits(in_rd_rsp_t)-1:0] in_rd_rsp_i,
  output logic                           ext_rd_valid_o,
  input  logic                           ext_rd_ready_i,
  output logic [$bits(ext_rd_req_t)-1:0] ext_rd_req_o,
  input  logic                           ext_rd_rsp_valid_i,
  input  logic [$bits(ext_rd_rsp_t)-1:0] ext_rd_rsp_i,
  output logic                           ext_wr_valid_o,
  input  logic                           ext_wr_ready_i,
  output logic [$bits(ext_wr_req_t)-1:0] ext_wr_req_o,
  // observation points
  output logic                           obs_bwd_valid_o,
  output logic [$bits(metric_vec_t)-1:0] obs_bwd_beta_o,
  output logic [      6*MetricWidth-1:0] obs_bwd_diff_o,
  output logic                           obs_fwd_valid_o,
  output logic [$bits(metric_vec_t)-1:0] obs_alpha_o,
  output logic [$bits(metric_vec_t)-1:0] obs_tb_beta_o
);

  localparam gr_ctc_cfg_t Cfg = '{
      windows: WINDOWS,
      n_max: NMax,
      code_fb: GR_CFG_PAYLOAD.code_fb,
      code_b: GR_CFG_PAYLOAD.code_b,
      code_y: GR_CFG_PAYLOAD.code_y,
      code_w: GR_CFG_PAYLOAD.code_w,
      has_encoder: GR_CFG_PAYLOAD.has_encoder,
      has_dma: GR_CFG_PAYLOAD.has_dma,
      ctx_depth: GR_CFG_PAYLOAD.ctx_depth,
      status_depth: GR_CFG_PAYLOAD.status_depth
  };

  win_rsp_t    rsp;
  bnd_vec_t    alpha_end;
  bnd_vec_t    beta_start;
  in_rd_req_t  in_rd_req;
  ext_rd_req_t ext_rd_req;
  ext_wr_req_t ext_wr_req;

  gr_siso_window #(
    .CFG(Cfg)
  ) u_dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .start_i           (start_i),
    .cmd_i             (win_cmd_t'(cmd_i)),
    .abort_i           (abort_i),
    .done_o            (done_o),
    .rsp_o             (rsp),
    .alpha_end_o       (alpha_end),
    .beta_start_o      (beta_start),
    .bnd_load_i        (bnd_load_i),
    .bnd_dec_i         (bnd_dec_i),
    .alpha_in_i        (bnd_vec_t'(alpha_in_i)),
    .beta_in_i         (bnd_vec_t'(beta_in_i)),
    .addr_valid_i      (addr_valid_i),
    .addr_ready_o      (addr_ready_o),
    .addr_i            (bo_addr_t'(addr_i)),
    .in_rd_valid_o     (in_rd_valid_o),
    .in_rd_req_o       (in_rd_req),
    .in_rd_rsp_i       (in_rd_rsp_t'(in_rd_rsp_i)),
    .ext_rd_valid_o    (ext_rd_valid_o),
    .ext_rd_ready_i    (ext_rd_ready_i),
    .ext_rd_req_o      (ext_rd_req),
    .ext_rd_rsp_valid_i(ext_rd_rsp_valid_i),
    .ext_rd_rsp_i      (ext_rd_rsp_t'(ext_rd_rsp_i)),
    .ext_wr_valid_o    (ext_wr_valid_o),
    .ext_wr_ready_i    (ext_wr_ready_i),
    .ext_wr_req_o      (ext_wr_req)
  );

  assign rsp_o = rsp;
  assign alpha_end_o = alpha_end;
  assign beta_start_o = beta_start;
  assign in_rd_req_o = in_rd_req;
  assign ext_rd_req_o = ext_rd_req;
  assign ext_wr_req_o = ext_wr_req;

  // The backward step leaves the recursion a cycle after its difference metrics.
  logic [6*MetricWidth-1:0] bwd_diff_q;

  always_ff @(posedge clk_i) begin
    bwd_diff_q <= u_dut.dm_wr_diff;
  end

  assign obs_bwd_valid_o = u_dut.step_valid;
  assign obs_bwd_beta_o = u_dut.step_beta;
  assign obs_bwd_diff_o = bwd_diff_q;
  assign obs_fwd_valid_o = u_dut.f3_valid;
  assign obs_alpha_o = u_dut.alpha;
  assign obs_tb_beta_o = u_dut.f3_beta;

endmodule
