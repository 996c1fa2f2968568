// Test top of the job setup feeding one address generator per window.
module tb_agen
  import gr_ctc_pkg::*;
#(
  parameter int unsigned WINDOWS     = 8,
  parameter bit          HAS_ENCODER = 1'b1
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        ctx_valid_i,
  output logic                        ctx_ready_o,
  input  len_t                        n_i,
  input  couple_t                     p0_i,
  input  couple_t                     p1_i,
  input  couple_t                     p2_i,
  input  couple_t                     p3_i,
  input  win_count_t                  windows_i,
  output logic                        job_valid_o,
  input  logic                        job_ready_i,
  output logic                        job_empty_o,    // of the latched record
  output len_t                        win_len_o,
  output len_t                        last_len_o,
  output win_count_t                  win_eff_o,
  input  logic                        start_i,
  input  logic                        abort_i,
  input  logic                        interleaved_i,
  input  logic       [MaxWindows-1:0] ready_i,
  output logic       [MaxWindows-1:0] valid_o,
  output bank_t      [MaxWindows-1:0] bank_o,
  output couple_t    [MaxWindows-1:0] offset_o
);

  localparam gr_ctc_cfg_t CFG = '{
      windows: WINDOWS,
      n_max: GR_CFG_PAYLOAD.n_max,
      code_fb: GR_CFG_PAYLOAD.code_fb,
      code_b: GR_CFG_PAYLOAD.code_b,
      code_y: GR_CFG_PAYLOAD.code_y,
      code_w: GR_CFG_PAYLOAD.code_w,
      has_encoder: HAS_ENCODER,
      has_dma: !HAS_ENCODER,
      ctx_depth: GR_CFG_PAYLOAD.ctx_depth,
      status_depth: GR_CFG_PAYLOAD.status_depth
  };

  ctx_t ctx;
  job_t job;
  job_t job_q;  // the core's copy, latched at handoff
  logic unused_release;
  tag_t unused_release_tag;

  // Everything but the interleaver fields is a fixed legal choice.
  always_comb begin
    ctx            = '0;
    ctx.n          = n_i;
    ctx.p0         = p0_i;
    ctx.p1         = p1_i;
    ctx.p2         = p2_i;
    ctx.p3         = p3_i;
    ctx.mask       = 32'h0000_003F;
    ctx.mask_len   = MaskLenWidth'(6);
    ctx.iterations = IterWidth'(1);
    ctx.scale      = ScaleWidth'(16);
    ctx.windows    = windows_i;
  end

  gr_job_setup #(
    .CFG(CFG)
  ) u_setup (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .abort_i          (1'b0),
    .ctx_valid_i      (ctx_valid_i),
    .ctx_ready_o      (ctx_ready_o),
    .ctx_i            (ctx),
    .seq_i            ('0),
    .ctx_aborted_i    (1'b0),
    .job_valid_o      (job_valid_o),
    .job_ready_i      (job_ready_i),
    .job_o            (job),
    .tag_release_o    (unused_release),
    .tag_release_tag_o(unused_release_tag)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) job_q <= '0;
    else if (job_valid_o && job_ready_i) job_q <= job;
  end

  assign job_empty_o = job_q.empty;
  assign win_len_o   = job_q.win_len;
  assign last_len_o  = job_q.last_len;
  assign win_eff_o   = job_q.win_eff;

  for (genvar w = 0; w < MaxWindows; w++) begin : g_window
    if (w < WINDOWS) begin : g_agen
      bo_addr_t addr;

      gr_ilv_agen u_agen (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .start_i      (start_i),
        .abort_i      (abort_i),
        .interleaved_i(interleaved_i),
        .window_i     (bank_t'(w)),
        .ilv_i        (job_q.ilv),
        .win_len_i    (job_q.win_len),
        .last_len_i   (job_q.last_len),
        .win_eff_i    (job_q.win_eff),
        .first_sub_i  (job_q.first_sub),
        .first_last_i (job_q.first_last),
        .ready_i      (ready_i[w]),
        .valid_o      (valid_o[w]),
        .addr_o       (addr)
      );

      assign bank_o[w]   = addr.bank;
      assign offset_o[w] = addr.offset;
    end else begin : g_none
      assign valid_o[w]  = 1'b0;
      assign bank_o[w]   = '0;
      assign offset_o[w] = '0;
    end
  end

  // NO COUPLE TWICE OVER ALL WINDOWS

`ifndef SYNTHESIS
  logic [NMax-1:0] seen_q;
  logic [MaxWindows-1:0] take;
  couple_t [MaxWindows-1:0] couple;

  always_comb begin
    for (int unsigned w = 0; w < MaxWindows; w++) begin
      take[w]   = valid_o[w] && ready_i[w];
      couple[w] = couple_t'(int'(bank_o[w]) * int'(job_q.win_len) + int'(offset_o[w]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else if (start_i || abort_i) begin
      seen_q <= '0;
    end else begin
      for (int unsigned w = 0; w < MaxWindows; w++) begin
        if (take[w]) seen_q[couple[w]] <= 1'b1;
      end
    end
  end

  for (genvar w = 0; w < MaxWindows; w++) begin : g_check
    a_couple_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) take[w] |-> !seen_q[couple[w]]);

    for (genvar other = w + 1; other < MaxWindows; other++) begin : g_pair
      a_windows_differ :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        take[w] && take[other] |-> couple[w] != couple[other]);
    end
  end
`endif

endmodule
