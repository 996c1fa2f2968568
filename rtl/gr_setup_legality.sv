// Legality checks of a job context for the job setup.
module gr_setup_legality
  import gr_ctc_pkg::*;
#(
  parameter gr_ctc_cfg_t CFG = GR_CFG_UNIT
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic clear_i,
  input  logic start_i,
  // The checks read every field but the mask, the tag and the decoder options.
  /* verilator lint_off UNUSEDSIGNAL */
  input  ctx_t ctx_i,        // held from start to done
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic len_done_i,
  input  len_t win_len_i,    // L, valid with len_done_i
  output logic fields_ok_o,
  output logic done_o,       // engines finished, level
  output logic legal_o       // valid with done_o and a known L
);

  // Period of the state map with both inputs zero
  function automatic int unsigned code_period(gr_ctc_cfg_t cfg);
    logic [2:0] state[NumStates];
    logic identity;
    for (int unsigned s = 0; s < NumStates; s++) state[s] = 3'(s);
    for (int unsigned period = 1; period <= NumStates; period++) begin
      identity = 1'b1;
      for (int unsigned s = 0; s < NumStates; s++) begin
        state[s] = code_next(cfg, state[s], 2'b00);
        if (state[s] != 3'(s)) identity = 1'b0;
      end
      if (identity) return period;
    end
    return 0;
  endfunction

  localparam int unsigned CodePeriod = code_period(CFG);
  localparam int unsigned PeriodWidth = $clog2(CodePeriod + 1);
  localparam int unsigned BankDepth = CFG.n_max / CFG.windows;
  localparam int unsigned ResidueCount = 4;
  localparam logic [IterWidth-1:0] MaxIterations = 16;
  localparam logic [ScaleWidth-1:0] MaxScale = 16;

  if (CodePeriod == 0) begin : g_bad_code
    $error("code taps give a singular state map");
  end

  len_t    n;
  couple_t p0;
  couple_t p1;
  couple_t p2;
  couple_t p3;
  logic    len_ok_q;
  logic    have_period_q;
  logic    period_ok_q;
  logic    have_gcd_q;
  logic    coprime_q;

  assign n  = ctx_i.n;
  assign p0 = ctx_i.p0;
  assign p1 = ctx_i.p1;
  assign p2 = ctx_i.p2;
  assign p3 = ctx_i.p3;

  // FIELD CHECKS

  logic [1:0] residue         [ResidueCount];
  logic       residues_differ;
  logic [1:0] half_n;
  logic       n_ok;
  logic       p_ok;
  logic       options_ok;

  assign half_n = n[2:1];

  always_comb begin
    residue[0] = 2'd1;
    residue[1] = p0[1:0] + half_n + p1[1:0] + 2'd1;
    residue[2] = {p0[0], 1'b0} + p2[1:0] + 2'd1;
    residue[3] = {p0[0], 1'b0} + p0[1:0] + half_n + p3[1:0] + 2'd1;
    residues_differ = 1'b1;
    for (int unsigned r = 0; r < ResidueCount; r++) begin
      for (int unsigned s = r + 1; s < ResidueCount; s++) begin
        if (residue[r] == residue[s]) residues_differ = 1'b0;
      end
    end
  end

  // An even P0 shares the factor 2 with N, so only odd values go to the GCD engine.
  assign n_ok = n >= len_t'(NMin) && n <= len_t'(NMax) && n[1:0] == 2'b00;
  assign p_ok = p0 != '0 && p0[0] && len_t'(p0) < n && len_t'(p1) < n && len_t'(p2) < n
              && len_t'(p3) < n && residues_differ;
  assign options_ok = ctx_i.iterations != '0 && ctx_i.iterations <= MaxIterations
                    && ctx_i.scale != '0 && ctx_i.scale <= MaxScale
                    && ctx_i.mask_len != '0 && ctx_i.mask_len <= MaskLenWidth'(MaskWidth)
                    && ctx_i.windows != '0 && ctx_i.windows <= win_count_t'(CFG.windows)
                    && ctx_i.crc_mode != 2'd3 && !(ctx_i.reencode && !CFG.has_encoder);
  assign fields_ok_o = n_ok && p_ok && options_ok;

  // BLOCK LENGTH AGAINST THE CODE PERIOD

  logic period_done;
  len_t period_remainder;
  // Only the remainder of the period division is needed.
  /* verilator lint_off UNUSEDSIGNAL */
  len_t period_quotient;
  /* verilator lint_on UNUSEDSIGNAL */

  gr_seq_divider #(
    .DIVIDEND_WIDTH(LenWidth),
    .DIVISOR_WIDTH (PeriodWidth),
    .QUOTIENT_WIDTH(LenWidth)
  ) u_period_divider (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (clear_i),
    .start_i    (start_i),
    .dividend_i (n),
    .divisor_i  (PeriodWidth'(CodePeriod)),
    .done_o     (period_done),
    .quotient_o (period_quotient),
    .remainder_o(period_remainder)
  );

  // P0 COPRIME WITH N

  logic gcd_done;
  logic coprime;

  gr_seq_gcd #(
    .ODD_WIDTH  (CoupleWidth),
    .OTHER_WIDTH(LenWidth)
  ) u_gcd (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .clear_i  (clear_i),
    .start_i  (start_i),
    .odd_i    (p0),
    .other_i  (n),
    .done_o   (gcd_done),
    .coprime_o(coprime)
  );

  // RESULTS

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_ok_q      <= 1'b0;
      have_period_q <= 1'b0;
      period_ok_q   <= 1'b0;
      have_gcd_q    <= 1'b0;
      coprime_q     <= 1'b0;
    end else if (clear_i) begin
      len_ok_q      <= 1'b0;
      have_period_q <= 1'b0;
      period_ok_q   <= 1'b0;
      have_gcd_q    <= 1'b0;
      coprime_q     <= 1'b0;
    end else begin
      if (len_done_i) len_ok_q <= win_len_i <= len_t'(BankDepth);
      if (period_done) begin
        have_period_q <= 1'b1;
        period_ok_q   <= period_remainder != '0;
      end
      if (gcd_done) begin
        have_gcd_q <= 1'b1;
        coprime_q  <= coprime;
      end
    end
  end

  assign done_o  = have_period_q && have_gcd_q;
  assign legal_o = len_ok_q && period_ok_q && coprime_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_legal_after_engines :
  assert property (@(posedge clk_i) disable iff (!rst_ni) legal_o |-> done_o);

  a_engines_on_legal_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> fields_ok_o);
`endif

endmodule
