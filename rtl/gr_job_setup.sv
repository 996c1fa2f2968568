// Job setup sequencing and the job record with its derived constants.
module gr_job_setup
  import gr_ctc_pkg::*;
#(
  parameter gr_ctc_cfg_t CFG = GR_CFG_UNIT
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

  localparam int unsigned BankDepth = CFG.n_max / CFG.windows;
  localparam int unsigned MultCountWidth = $clog2(MaskLenWidth + 1);
  localparam int unsigned SetupCycleLimit = 64;

  typedef enum logic [2:0] {
    StIdle,
    StCheck,
    StRun,
    StChain,
    StWait,
    StOut
  } state_e;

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

  logic       fields_ok;
  logic       checks_done;
  logic       legal;

  logic       have_len_q;
  logic       have_shape_q;
  logic       have_soft_q;
  logic       all_done;
  len_t       n;

  assign n = job_q.ctx.n;
  assign ctx_ready_o = state_q == StIdle;
  assign arrive = ctx_valid_i && ctx_ready_o;
  assign clear = abort_i || state_q == StIdle;
  assign begin_engines = state_q == StCheck && fields_ok && !abort_i;

  always_comb begin
    aborted_flags = '0;
    aborted_flags.aborted = 1'b1;
    error_flags = '0;
    error_flags.config_error = 1'b1;
  end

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

  // LEGALITY

  gr_setup_legality #(
    .CFG(CFG)
  ) u_legality (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (clear),
    .start_i    (begin_engines),
    .ctx_i      (job_q.ctx),
    .len_done_i (len_done),
    .win_len_i  (win_len),
    .fields_ok_o(fields_ok),
    .done_o     (checks_done),
    .legal_o    (legal)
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

  // INTERLEAVER CONSTANTS

  logic     [SubWinWidth-1:0] first_sub;
  logic     [SubWinWidth-1:0] first_last;
  logic                       step_down_valid;
  logic                       step_sub_valid;
  logic                       q1_valid;
  logic                       q2_valid;
  logic                       q3_valid;
  bo_addr_t                   const_value;
  logic                       consts_done;
  logic                       chain_conv_done;
  logic                       chain_run;
  bank_t                      chain_window;
  bo_addr_t                   chain_start;
  logic                       chain_last;

  assign first_sub  = first_sub_of(win_len);
  assign first_last = first_sub_of(last_len);
  assign chain_run  = state_q == StChain;

  gr_setup_ilv #(
    .CFG(CFG)
  ) u_ilv (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .clear_i          (clear),
    .start_i          (begin_engines),
    .n_i              (n),
    .p0_i             (job_q.ctx.p0),
    .p1_i             (job_q.ctx.p1),
    .p2_i             (job_q.ctx.p2),
    .p3_i             (job_q.ctx.p3),
    .len_done_i       (len_done),
    .win_len_i        (win_len),
    .first_sub_i      (first_sub),
    .shape_done_i     (shape_done),
    .first_last_i     (first_last),
    .record_len_i     (have_len_q),
    .record_win_len_i (job_q.win_len),
    .record_last_len_i(job_q.last_len),
    .record_win_eff_i (job_q.win_eff),
    .step_down_valid_o(step_down_valid),
    .step_sub_valid_o (step_sub_valid),
    .q1_valid_o       (q1_valid),
    .q2_valid_o       (q2_valid),
    .q3_valid_o       (q3_valid),
    .const_o          (const_value),
    .consts_done_o    (consts_done),
    .chain_ready_o    (chain_conv_done),
    .chain_run_i      (chain_run),
    .chain_window_o   (chain_window),
    .chain_start_o    (chain_start),
    .chain_last_o     (chain_last)
  );

  // CRC FACTORS

  logic                crc_full_done;
  logic [CrcWidth-1:0] crc_full;
  logic                crc_last_done;
  logic [CrcWidth-1:0] crc_last;
  logic                crc_done;

  gr_setup_crc #(
    .CFG(CFG)
  ) u_crc (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clear_i     (clear),
    .crc_mode_i  (job_q.ctx.crc_mode),
    .len_done_i  (len_done),
    .win_len_i   (win_len),
    .shape_done_i(shape_done),
    .last_len_i  (last_len),
    .full_valid_o(crc_full_done),
    .full_o      (crc_full),
    .last_valid_o(crc_last_done),
    .last_o      (crc_last),
    .done_o      (crc_done)
  );

  // PROGRESS FLAGS

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_len_q   <= 1'b0;
      have_shape_q <= 1'b0;
      have_soft_q  <= 1'b0;
    end else if (clear) begin
      have_len_q   <= 1'b0;
      have_shape_q <= 1'b0;
      have_soft_q  <= 1'b0;
    end else begin
      if (len_done) have_len_q <= 1'b1;
      if (shape_done) have_shape_q <= 1'b1;
      if (soft_last) have_soft_q <= 1'b1;
    end
  end

  assign all_done = have_soft_q && checks_done && crc_done && consts_done;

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
          if (abort_i || !fields_ok) begin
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
          end else if (state_q == StCheck && !fields_ok) begin
            job_q <= empty_record(job_q.ctx, job_q.seq, error_flags);
          end else if (state_q == StWait && all_done && !legal) begin
            job_q <= empty_record(job_q.ctx, job_q.seq, error_flags);
          end else begin
            if (begin_engines) job_q.ilv.q_offset[0] <= '{bank: '0, offset: couple_t'(1)};
            if (len_done) begin
              job_q.win_len   <= win_len;
              job_q.first_sub <= first_sub;
            end
            if (shape_done) begin
              job_q.win_eff <= win_count_t'(shape_quotient) + win_count_t'(shape_remainder != '0);
              job_q.last_len <= last_len;
              job_q.first_last <= first_last;
            end
            if (soft_last) job_q.soft_count <= soft_product + soft_count_t'(partial_count);
            if (crc_full_done) job_q.crc.factor_full <= crc_full;
            if (crc_last_done) job_q.crc.factor_last <= crc_last;
            if (step_down_valid) job_q.ilv.step_down <= const_value;
            if (step_sub_valid) job_q.ilv.step_sub <= const_value;
            if (q1_valid) job_q.ilv.q_offset[1] <= const_value;
            if (q2_valid) job_q.ilv.q_offset[2] <= const_value;
            if (q3_valid) job_q.ilv.q_offset[3] <= const_value;
            if (chain_run) job_q.ilv.win_start[chain_window] <= chain_start;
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
