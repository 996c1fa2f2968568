// Job setup: legality checks and the derived constants of the job record.
module gr_job_setup
  import gr_ctc_pkg::*;
#(
  parameter gr_ctc_cfg_t CFG = GR_CFG_PAYLOAD
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic abort_i,
  input  logic ctx_valid_i,
  output logic ctx_ready_o,
  input  ctx_t ctx_i,
  input  seq_t seq_i,
  input  logic ctx_aborted_i,     // dropped by an abort while queued
  output logic job_valid_o,
  input  logic job_ready_i,
  output job_t job_o,
  output logic tag_release_o,     // one cycle
  output tag_t tag_release_tag_o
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
  localparam int unsigned LenBoundWidth = $clog2(BankDepth + 1);
  localparam int unsigned ResidueCount = 4;
  localparam int unsigned MultCountWidth = $clog2(MaskLenWidth + 1);
  localparam int unsigned SetupCycleLimit = 64;
  localparam logic [IterWidth-1:0] MaxIterations = 16;
  localparam logic [ScaleWidth-1:0] MaxScale = 16;

  if (CodePeriod == 0) begin : g_bad_code
    $error("code taps give a singular state map");
  end

  typedef enum logic [2:0] {
    StIdle,
    StCheck,
    StRun,
    StChain,
    StWait,
    StOut
  } state_e;

  // Const converter items
  typedef enum logic [2:0] {
    ItemStepDown,
    ItemStepSub,
    ItemQ1,
    ItemQ2,
    ItemQ3,
    ConstItems
  } const_item_e;

  // Chain converter items
  typedef enum logic [1:0] {
    ItemFirst,
    ItemLast,
    ItemWindowStep,
    ChainItems
  } chain_item_e;

  typedef logic [SoftCountWidth-1:0] soft_count_t;
  typedef logic [SubWinWidth-1:0] sub_len_t;

  function automatic sub_len_t first_sub_of(len_t length);
    return sub_len_t'((length - 1'b1) & len_t'(SubWinLen - 1)) + 1'b1;
  endfunction

  function automatic job_t empty_record(ctx_t ctx, seq_t seq, job_flags_t flags);
    job_t record;
    record       = '0;
    record.ctx   = ctx;
    record.seq   = seq;
    record.flags = flags;
    record.empty = 1'b1;
    return record;
  endfunction

  // Pairwise adder tree, so the count does not ripple through every bit
  function automatic logic [MaskLenWidth-1:0] popcount(logic [MaskWidth-1:0] bits);
    logic [MaskLenWidth-1:0] sums[MaskWidth];
    for (int unsigned i = 0; i < MaskWidth; i++) sums[i] = MaskLenWidth'(bits[i]);
    for (int unsigned stride = 1; stride < MaskWidth; stride *= 2) begin
      for (int unsigned i = 0; i + stride < MaskWidth; i += 2 * stride) begin
        sums[i] = sums[i] + sums[i+stride];
      end
    end
    return sums[0];
  endfunction

  function automatic logic [MaskWidth-1:0] low_bits(logic [SoftCountWidth-1:0] count);
    logic [MaskWidth-1:0] bits;
    for (int unsigned i = 0; i < MaskWidth; i++) bits[i] = SoftCountWidth'(i) < count;
    return bits;
  endfunction

  state_e     state_q;
  job_t       job_q;
  logic       arrive;
  logic       clear;
  logic       begin_engines;
  logic       release_q;
  job_flags_t aborted_flags;
  job_flags_t error_flags;

  logic       basic_ok;
  logic       len_ok_q;
  logic       period_ok_q;
  logic       coprime_q;
  logic       legal;

  logic       have_len_q;
  logic       have_shape_q;
  logic       have_step_sub_q;
  logic       have_first_q;
  logic       have_last_q;
  logic       have_window_step_q;
  logic       have_soft_q;
  logic       have_period_q;
  logic       have_gcd_q;
  logic       have_crc_full_q;
  logic       have_crc_last_q;
  logic       all_done;
  len_t       n;
  couple_t    p0;
  couple_t    p1;
  couple_t    p2;
  couple_t    p3;

  assign n = job_q.ctx.n;
  assign p0 = job_q.ctx.p0;
  assign p1 = job_q.ctx.p1;
  assign p2 = job_q.ctx.p2;
  assign p3 = job_q.ctx.p3;
  assign ctx_ready_o = state_q == StIdle;
  assign arrive = ctx_valid_i && ctx_ready_o;
  assign clear = abort_i || state_q == StIdle;
  assign begin_engines = state_q == StCheck && basic_ok && !abort_i;

  always_comb begin
    aborted_flags = '0;
    aborted_flags.aborted = 1'b1;
    error_flags = '0;
    error_flags.config_error = 1'b1;
  end

  // FIELD CHECKS

  logic [1:0] residue         [ResidueCount];
  logic       residues_differ;
  logic [1:0] half_n;
  logic       n_ok;
  logic       p_ok;
  logic       fields_ok;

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
  assign fields_ok = job_q.ctx.iterations != '0 && job_q.ctx.iterations <= MaxIterations
                   && job_q.ctx.scale != '0 && job_q.ctx.scale <= MaxScale
                   && job_q.ctx.mask_len != '0 && job_q.ctx.mask_len <= MaskLenWidth'(MaskWidth)
                   && job_q.ctx.windows != '0 && job_q.ctx.windows <= win_count_t'(CFG.windows)
                   && job_q.ctx.crc_mode != 2'd3 && !(job_q.ctx.reencode && !CFG.has_encoder);
  assign basic_ok = n_ok && p_ok && fields_ok;

  // WINDOW LENGTH

  logic                   len_done;
  // The remainder of the window-length division is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CoupleWidth-1:0] len_remainder;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CoupleWidth-1:0] len_dividend;
  logic [CoupleWidth-2:0] len_quotient;
  len_t                   win_len;

  assign len_dividend = CoupleWidth'(n[LenWidth-1:2]) + CoupleWidth'(job_q.ctx.windows)
                      - CoupleWidth'(1);
  assign win_len = {len_quotient, 2'b00};

  gr_seq_divider #(
    .DIVIDEND_WIDTH(CoupleWidth),
    .DIVISOR_WIDTH (WinCountWidth),
    .QUOTIENT_WIDTH(CoupleWidth - 1)
  ) u_len_divider (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (clear),
    .start_i    (begin_engines),
    .dividend_i (len_dividend),
    .divisor_i  (job_q.ctx.windows),
    .done_o     (len_done),
    .quotient_o (len_quotient),
    .remainder_o(len_remainder)
  );

  // WINDOW COUNT AND LAST WINDOW

  logic               shape_done;
  logic [BankWidth:0] shape_quotient;
  len_t               shape_remainder;
  len_t               last_len;

  assign last_len = (shape_remainder != '0) ? shape_remainder : job_q.win_len;

  gr_seq_divider #(
    .DIVIDEND_WIDTH(LenWidth),
    .DIVISOR_WIDTH (LenWidth),
    .QUOTIENT_WIDTH(BankWidth + 1)
  ) u_shape_divider (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (clear),
    .start_i    (len_done),
    .dividend_i (n),
    .divisor_i  (win_len),
    .done_o     (shape_done),
    .quotient_o (shape_quotient),
    .remainder_o(shape_remainder)
  );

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
    .clear_i    (clear),
    .start_i    (begin_engines),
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
    .clear_i  (clear),
    .start_i  (begin_engines),
    .odd_i    (p0),
    .other_i  (n),
    .done_o   (gcd_done),
    .coprime_o(coprime)
  );

  // SOFT VALUE COUNT

  // K = floor(6N / M) popcount(mask) + popcount of the mask below 6N mod M. The product
  // is formed by shift and add over the popcount bits.
  logic                             soft_div_done;
  soft_count_t                      soft_dividend;
  soft_count_t                      soft_quotient;
  soft_count_t                      soft_remainder;
  logic        [     MaskWidth-1:0] mask_used;
  logic        [  MaskLenWidth-1:0] mask_count;
  logic        [  MaskLenWidth-1:0] partial_count;
  soft_count_t                      soft_product_q;
  logic        [  MaskLenWidth-1:0] soft_bits_q;
  logic        [MultCountWidth-1:0] soft_steps_q;
  logic                             soft_busy_q;
  soft_count_t                      soft_product;
  logic                             soft_last;

  assign soft_dividend = (soft_count_t'(n) << 2) + (soft_count_t'(n) << 1);
  assign mask_used = job_q.ctx.mask & low_bits(soft_count_t'(job_q.ctx.mask_len));

  assign mask_count = popcount(mask_used);
  assign partial_count = popcount(mask_used & low_bits(soft_remainder));

  gr_seq_divider #(
    .DIVIDEND_WIDTH(SoftCountWidth),
    .DIVISOR_WIDTH (MaskLenWidth),
    .QUOTIENT_WIDTH(SoftCountWidth)
  ) u_soft_divider (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (clear),
    .start_i    (begin_engines),
    .dividend_i (soft_dividend),
    .divisor_i  (job_q.ctx.mask_len),
    .done_o     (soft_div_done),
    .quotient_o (soft_quotient),
    .remainder_o(soft_remainder)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      soft_busy_q  <= 1'b0;
      soft_steps_q <= '0;
    end else if (clear) begin
      soft_busy_q  <= 1'b0;
      soft_steps_q <= '0;
    end else if (soft_div_done) begin
      soft_busy_q  <= 1'b1;
      soft_steps_q <= MultCountWidth'(MaskLenWidth);
    end else if (soft_busy_q) begin
      soft_busy_q  <= soft_steps_q != MultCountWidth'(1);
      soft_steps_q <= soft_steps_q - 1'b1;
    end
  end

  assign soft_product = (soft_product_q << 1)
                      + (soft_bits_q[MaskLenWidth-1] ? soft_quotient : soft_count_t'(0));
  assign soft_last = soft_busy_q && soft_steps_q == MultCountWidth'(1);

  always_ff @(posedge clk_i) begin
    if (soft_div_done) begin
      soft_product_q <= '0;
      soft_bits_q    <= mask_count;
    end else if (soft_busy_q) begin
      soft_product_q <= soft_product;
      soft_bits_q    <= soft_bits_q << 1;
    end
  end

  // MODULAR PRODUCTS OF P0

  localparam int unsigned SubOffsetWidth = SubWinWidth - 1;  // f - 1 <= 31

  logic step_sub_done;
  len_t step_sub;
  logic first_done;
  len_t first_product;
  logic last_done;
  len_t last_product;
  logic window_step_done;
  len_t window_step;

  gr_seq_mulmod #(
    .VALUE_WIDTH     (LenWidth),
    .MULTIPLIER_WIDTH(SubWinWidth)
  ) u_step_sub (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (clear),
    .start_i       (begin_engines),
    .multiplicand_i(len_t'(p0)),
    .multiplier_i  (SubWinWidth'(SubWinLen)),
    .modulus_i     (n),
    .done_o        (step_sub_done),
    .product_o     (step_sub)
  );

  gr_seq_mulmod #(
    .VALUE_WIDTH     (LenWidth),
    .MULTIPLIER_WIDTH(SubOffsetWidth)
  ) u_first (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (clear),
    .start_i       (len_done),
    .multiplicand_i(len_t'(p0)),
    .multiplier_i  (SubOffsetWidth'(first_sub_of(win_len) - 1'b1)),
    .modulus_i     (n),
    .done_o        (first_done),
    .product_o     (first_product)
  );

  gr_seq_mulmod #(
    .VALUE_WIDTH     (LenWidth),
    .MULTIPLIER_WIDTH(SubOffsetWidth)
  ) u_last (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (clear),
    .start_i       (shape_done),
    .multiplicand_i(len_t'(p0)),
    .multiplier_i  (SubOffsetWidth'(first_sub_of(last_len) - 1'b1)),
    .modulus_i     (n),
    .done_o        (last_done),
    .product_o     (last_product)
  );

  // A legal L fits the bank depth, so the multiplier takes only that many bits.
  gr_seq_mulmod #(
    .VALUE_WIDTH     (LenWidth),
    .MULTIPLIER_WIDTH(LenBoundWidth)
  ) u_window_step (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (clear),
    .start_i       (len_done),
    .multiplicand_i(len_t'(p0)),
    .multiplier_i  (LenBoundWidth'(win_len)),
    .modulus_i     (n),
    .done_o        (window_step_done),
    .product_o     (window_step)
  );

  // CRC FACTORS

  logic                crc_full_done;
  logic [CrcWidth-1:0] crc_full;
  logic                crc_last_done;
  logic [CrcWidth-1:0] crc_last;

  gr_crc_power #(
    .EXPONENT_WIDTH(LenBoundWidth + 1)
  ) u_crc_full (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .clear_i   (clear),
    .start_i   (len_done),
    .exponent_i({LenBoundWidth'(win_len), 1'b0}),
    .crc_mode_i(job_q.ctx.crc_mode),
    .done_o    (crc_full_done),
    .power_o   (crc_full)
  );

  gr_crc_power #(
    .EXPONENT_WIDTH(LenBoundWidth + 1)
  ) u_crc_last (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .clear_i   (clear),
    .start_i   (shape_done),
    .exponent_i({LenBoundWidth'(last_len), 1'b0}),
    .crc_mode_i(job_q.ctx.crc_mode),
    .done_o    (crc_last_done),
    .power_o   (crc_last)
  );

  // CONSTANTS IN (BANK, OFFSET) FORM

  localparam int unsigned ConstIndexWidth = $clog2(ConstItems + 1);
  localparam int unsigned ChainIndexWidth = $clog2(ChainItems + 1);

  logic     [         LenWidth:0] q1_sum;
  logic     [         LenWidth:0] q3_sum;
  len_t                           q2_sum;
  len_t     [     ConstItems-1:0] const_items;
  logic     [     ConstItems-1:0] const_ready;
  logic                           const_valid;
  logic     [ConstIndexWidth-1:0] const_index;
  bo_addr_t                       const_result;
  logic                           const_done;
  len_t     [     ChainItems-1:0] chain_items;
  logic     [     ChainItems-1:0] chain_ready;
  logic                           chain_valid;
  logic     [ChainIndexWidth-1:0] chain_index;
  bo_addr_t                       chain_result;
  logic                           chain_conv_done;

  // (Q(r) + 1) mod N with Q(1) = N/2 + P1, Q(2) = P2 and Q(3) = N/2 + P3
  assign q1_sum = (LenWidth + 1)'(n >> 1) + (LenWidth + 1)'(p1) + 1'b1;
  assign q2_sum = len_t'(p2) + 1'b1;
  assign q3_sum = (LenWidth + 1)'(n >> 1) + (LenWidth + 1)'(p3) + 1'b1;

  always_comb begin
    const_items[ItemStepDown] = n - len_t'(p0);
    const_items[ItemStepSub] = step_sub;
    const_items[ItemQ1] = len_t'((q1_sum >= (LenWidth + 1)'(n)) ? q1_sum - n : q1_sum);
    const_items[ItemQ2] = (q2_sum == n) ? '0 : q2_sum;
    const_items[ItemQ3] = len_t'((q3_sum >= (LenWidth + 1)'(n)) ? q3_sum - n : q3_sum);
    const_ready = '1;
    const_ready[ItemStepSub] = have_step_sub_q;
  end

  gr_bo_convert #(
    .ITEMS(int'(ConstItems))
  ) u_const_convert (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (clear),
    .enable_i      (have_len_q),
    .win_len_i     (job_q.win_len),
    .item_ready_i  (const_ready),
    .item_i        (const_items),
    .result_valid_o(const_valid),
    .result_index_o(const_index),
    .result_o      (const_result),
    .done_o        (const_done)
  );

  always_comb begin
    chain_items[ItemFirst] = first_product;
    chain_items[ItemLast] = last_product;
    chain_items[ItemWindowStep] = window_step;
    chain_ready[ItemFirst] = have_first_q;
    chain_ready[ItemLast] = have_last_q;
    chain_ready[ItemWindowStep] = have_window_step_q;
  end

  gr_bo_convert #(
    .ITEMS(int'(ChainItems))
  ) u_chain_convert (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (clear),
    .enable_i      (have_len_q),
    .win_len_i     (job_q.win_len),
    .item_ready_i  (chain_ready),
    .item_i        (chain_items),
    .result_valid_o(chain_valid),
    .result_index_o(chain_index),
    .result_o      (chain_result),
    .done_o        (chain_conv_done)
  );

  // WINDOW STARTS

  // Window w starts its interleaved half at j = wL + f_w - 1, so its start is the running
  // sum of P0 L mod N plus P0 (f_w - 1) mod N.
  bo_addr_t first_bo_q;
  bo_addr_t last_bo_q;
  bo_addr_t window_step_bo_q;
  bo_addr_t chain_base_q;
  bank_t    chain_window_q;
  logic     chain_last;
  bo_addr_t chain_next_base;
  bo_addr_t chain_start;

  assign chain_last = win_count_t'(chain_window_q) == job_q.win_eff - 1'b1;

  gr_bo_add u_chain_base_add (
    .a_i       (chain_base_q),
    .b_i       (window_step_bo_q),
    .win_len_i (job_q.win_len),
    .last_len_i(job_q.last_len),
    .win_eff_i (job_q.win_eff),
    .sum_o     (chain_next_base)
  );

  gr_bo_add u_chain_start_add (
    .a_i       (chain_base_q),
    .b_i       (chain_last ? last_bo_q : first_bo_q),
    .win_len_i (job_q.win_len),
    .last_len_i(job_q.last_len),
    .win_eff_i (job_q.win_eff),
    .sum_o     (chain_start)
  );

  always_ff @(posedge clk_i) begin
    if (chain_valid) begin
      case (chain_item_e'(chain_index))
        ItemFirst: first_bo_q <= chain_result;
        ItemLast:  last_bo_q <= chain_result;
        default:   window_step_bo_q <= chain_result;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_window_q <= '0;
      chain_base_q   <= '0;
    end else if (state_q != StChain) begin
      chain_window_q <= '0;
      chain_base_q   <= '0;
    end else begin
      chain_window_q <= chain_window_q + 1'b1;
      chain_base_q   <= chain_next_base;
    end
  end

  // PROGRESS FLAGS

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_len_q         <= 1'b0;
      have_shape_q       <= 1'b0;
      have_step_sub_q    <= 1'b0;
      have_first_q       <= 1'b0;
      have_last_q        <= 1'b0;
      have_window_step_q <= 1'b0;
      have_soft_q        <= 1'b0;
      have_period_q      <= 1'b0;
      have_gcd_q         <= 1'b0;
      have_crc_full_q    <= 1'b0;
      have_crc_last_q    <= 1'b0;
      len_ok_q           <= 1'b0;
      period_ok_q        <= 1'b0;
      coprime_q          <= 1'b0;
    end else if (clear) begin
      have_len_q         <= 1'b0;
      have_shape_q       <= 1'b0;
      have_step_sub_q    <= 1'b0;
      have_first_q       <= 1'b0;
      have_last_q        <= 1'b0;
      have_window_step_q <= 1'b0;
      have_soft_q        <= 1'b0;
      have_period_q      <= 1'b0;
      have_gcd_q         <= 1'b0;
      have_crc_full_q    <= 1'b0;
      have_crc_last_q    <= 1'b0;
      len_ok_q           <= 1'b0;
      period_ok_q        <= 1'b0;
      coprime_q          <= 1'b0;
    end else begin
      if (len_done) begin
        have_len_q <= 1'b1;
        len_ok_q   <= win_len <= len_t'(BankDepth);
      end
      if (shape_done) have_shape_q <= 1'b1;
      if (step_sub_done) have_step_sub_q <= 1'b1;
      if (first_done) have_first_q <= 1'b1;
      if (last_done) have_last_q <= 1'b1;
      if (window_step_done) have_window_step_q <= 1'b1;
      if (soft_last) have_soft_q <= 1'b1;
      if (period_done) begin
        have_period_q <= 1'b1;
        period_ok_q   <= period_remainder != '0;
      end
      if (gcd_done) begin
        have_gcd_q <= 1'b1;
        coprime_q  <= coprime;
      end
      if (crc_full_done) have_crc_full_q <= 1'b1;
      if (crc_last_done) have_crc_last_q <= 1'b1;
    end
  end

  assign all_done = have_soft_q && have_period_q && have_gcd_q && have_crc_full_q
                  && have_crc_last_q && const_done;
  assign legal = len_ok_q && period_ok_q && coprime_q;

  // SEQUENCE AND RECORD

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= StIdle;
      release_q <= 1'b0;
    end else begin
      release_q <= 1'b0;
      unique case (state_q)
        StIdle: begin
          if (arrive) state_q <= (ctx_aborted_i || abort_i) ? StOut : StCheck;
        end
        StCheck: begin
          if (abort_i || !basic_ok) begin
            state_q   <= StOut;
            release_q <= 1'b1;
          end else begin
            state_q <= StRun;
          end
        end
        StRun: begin
          if (abort_i) begin
            state_q   <= StOut;
            release_q <= 1'b1;
          end else if (chain_conv_done) begin
            state_q <= StChain;
          end
        end
        StChain: begin
          if (abort_i) begin
            state_q   <= StOut;
            release_q <= 1'b1;
          end else if (chain_last) begin
            state_q <= StWait;
          end
        end
        StWait: begin
          if (abort_i || all_done) begin
            state_q   <= StOut;
            release_q <= abort_i || !legal;
          end
        end
        // A record handed over in the cycle of an abort is the loader's to drop.
        StOut: begin
          if (job_ready_i) begin
            state_q <= StIdle;
          end else if (abort_i && !job_q.empty) begin
            release_q <= 1'b1;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // The record is built in place and is the output register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (arrive && (ctx_aborted_i || abort_i)) begin
            job_q <= empty_record(ctx_i, seq_i, aborted_flags);
          end else if (arrive) begin
            job_q     <= '0;
            job_q.ctx <= ctx_i;
            job_q.seq <= seq_i;
          end
        end
        StOut: begin
          if (abort_i && !job_ready_i && !job_q.empty) begin
            job_q <= empty_record(job_q.ctx, job_q.seq, aborted_flags);
          end
        end
        default: begin
          if (abort_i) begin
            job_q <= empty_record(job_q.ctx, job_q.seq, aborted_flags);
          end else if (state_q == StCheck && !basic_ok) begin
            job_q <= empty_record(job_q.ctx, job_q.seq, error_flags);
          end else if (state_q == StWait && all_done && !legal) begin
            job_q <= empty_record(job_q.ctx, job_q.seq, error_flags);
          end else begin
            if (begin_engines) job_q.ilv.q_offset[0] <= '{bank: '0, offset: couple_t'(1)};
            if (len_done) begin
              job_q.win_len   <= win_len;
              job_q.first_sub <= first_sub_of(win_len);
            end
            if (shape_done) begin
              job_q.win_eff <= win_count_t'(shape_quotient) + win_count_t'(shape_remainder != '0);
              job_q.last_len <= last_len;
              job_q.first_last <= first_sub_of(last_len);
            end
            if (soft_last) job_q.soft_count <= soft_product + soft_count_t'(partial_count);
            if (crc_full_done) job_q.crc.factor_full <= crc_full;
            if (crc_last_done) job_q.crc.factor_last <= crc_last;
            if (const_valid) begin
              case (const_item_e'(const_index))
                ItemStepDown: job_q.ilv.step_down <= const_result;
                ItemStepSub: job_q.ilv.step_sub <= const_result;
                ItemQ1: job_q.ilv.q_offset[1] <= const_result;
                ItemQ2: job_q.ilv.q_offset[2] <= const_result;
                default: job_q.ilv.q_offset[3] <= const_result;
              endcase
            end
            if (state_q == StChain) job_q.ilv.win_start[chain_window_q] <= chain_start;
          end
        end
      endcase
    end
  end

  assign job_valid_o = state_q == StOut;
  assign job_o = job_q;
  assign tag_release_o = release_q;
  assign tag_release_tag_o = job_q.ctx.tag;

  // ASSERTIONS

`ifndef SYNTHESIS
  logic        held;
  int unsigned setup_cycles_q;

  assign held = job_valid_o && !job_ready_i && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) setup_cycles_q <= 0;
    else if (arrive) setup_cycles_q <= 1;
    else if (state_q != StIdle && state_q != StOut) setup_cycles_q <= setup_cycles_q + 1;
  end

  a_setup_within_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q != StIdle && state_q != StOut |-> setup_cycles_q < SetupCycleLimit);

  a_record_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held |=> job_valid_o && $stable(job_o));

  a_empty_has_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_o |-> job_o.empty == (job_o.flags.config_error || job_o.flags.aborted));

  a_legal_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_o && !job_o.empty |->
      job_o.win_len <= len_t'(BankDepth) && job_o.win_eff >= win_count_t'(1)
      && job_o.win_eff <= job_o.ctx.windows && job_o.last_len >= len_t'(4)
      && job_o.last_len <= job_o.win_len && job_o.win_len[1:0] == 2'b00);

  a_release_for_dropped_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_release_o |-> job_o.empty);

  a_chain_after_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StChain |-> have_shape_q && have_len_q);
`endif

endmodule
