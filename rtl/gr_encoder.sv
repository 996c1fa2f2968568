// Re-encoder of decoded jobs: ping-pong data buffer, per-job setup and the codeword engine.
module gr_encoder #(
  parameter gr_ctc_pkg::gr_ctc_cfg_t CFG   = gr_ctc_pkg::GR_CFG_UNIT,
  parameter type                     job_t = gr_ctc_pkg::job_t
) (
  input  logic                                               clk_i,
  input  logic                                               rst_ni,
  // job with re-encoding set
  input  logic                                               job_valid_i,
  output logic                                               job_ready_o,
  input  job_t                                               job_i,
  // decoded bits of that job
  input  logic                                               bits_valid_i,
  output logic                                               bits_ready_o,
  input  logic             [  gr_ctc_pkg::AxisDataWidth-1:0] bits_data_i,
  input  logic             [gr_ctc_pkg::AxisDataWidth/8-1:0] bits_keep_i,
  input  logic                                               bits_last_i,
  // codeword stream
  output logic                                               m_axis_enc_tvalid_o,
  input  logic                                               m_axis_enc_tready_i,
  output logic             [  gr_ctc_pkg::AxisDataWidth-1:0] m_axis_enc_tdata_o,
  output logic             [gr_ctc_pkg::AxisDataWidth/8-1:0] m_axis_enc_tkeep_o,
  output gr_ctc_pkg::tag_t                                   m_axis_enc_tuser_o,
  output logic                                               m_axis_enc_tlast_o,
  output logic                                               busy_o
);

  import gr_ctc_pkg::*;

  localparam int unsigned BeatBits = AxisDataWidth;
  localparam int unsigned BeatBytes = AxisDataWidth / 8;
  localparam int unsigned CouplesPerWord = BeatBits / 2;
  localparam int unsigned WordsPerHalf = 2 * CFG.n_max / BeatBits;
  localparam int unsigned WordWidth = $clog2(WordsPerHalf);
  localparam int unsigned BufDepth = 2 * WordsPerHalf;
  localparam int unsigned BufAddrWidth = WordWidth + 1;
  localparam int unsigned CoupleBits = 6;
  localparam int unsigned PatternWidth = MaskWidth + CoupleBits - 1;
  localparam int unsigned PatternLenWidth = $clog2(PatternWidth) + 2;
  localparam int unsigned StepWidth = 3;
  localparam int unsigned ResidueWidth = 3;
  localparam int unsigned SetupCycles = LenWidth;
  localparam int unsigned SetupCountWidth = $clog2(SetupCycles + 1);

  typedef logic [WordWidth-1:0] word_t;
  typedef logic [BufAddrWidth-1:0] buf_addr_t;
  typedef logic [ResidueWidth-1:0] residue_t;
  typedef logic [PatternWidth-1:0] pattern_t;
  typedef logic signed [LenWidth+1:0] delta_t;

  // CODE PERIOD

  function automatic logic [2:0] zero_input_step(gr_ctc_cfg_t cfg, logic [2:0] state);
    return code_next(cfg, state, 2'b00);
  endfunction

  // Smallest P with M^P = I, checked on every state
  function automatic int unsigned code_period(gr_ctc_cfg_t cfg);
    int unsigned period;
    logic [2:0] state[NumStates];
    logic back;
    period = 0;
    for (int s = 0; s < NumStates; s++) state[s] = 3'(s);
    for (int step = 1; step <= NumStates; step++) begin
      back = 1'b1;
      for (int s = 0; s < NumStates; s++) begin
        state[s] = zero_input_step(cfg, state[s]);
        if (state[s] != 3'(s)) back = 1'b0;
      end
      if (back && period == 0) period = step;
    end
    return period;
  endfunction

  localparam int unsigned CodePeriod = code_period(CFG);

  if (CodePeriod < 2 || CodePeriod >= 2 ** ResidueWidth) begin : g_bad_period
    $error("code period %0d of the configured taps is out of range", CodePeriod);
  end

  // Puncture phase advance of one couple, 6 mod M
  function automatic logic [StepWidth-1:0] couple_step(logic [MaskLenWidth-1:0] mask_len);
    case (mask_len)
      6'd1, 6'd2, 6'd3, 6'd6: return 3'd0;
      6'd4: return 3'd2;
      6'd5: return 3'd1;
      default: return 3'(CoupleBits);
    endcase
  endfunction

  function automatic len_t wrap_add(delta_t value, len_t n);
    if (value < 0) return len_t'(value + delta_t'(n));
    if (value >= delta_t'(n)) return len_t'(value - delta_t'(n));
    return len_t'(value);
  endfunction

  // BUFFER OWNERSHIP

  typedef enum logic [1:0] {
    FillIdle,
    FillBits,
    FillHand
  } fill_state_e;

  fill_state_e       fill_state_q;
  logic              fill_half_q;
  logic        [1:0] owned_q;
  logic              job_take;
  logic              beat_take;
  logic              hand_take;
  logic              release_valid;
  logic              release_half;

  assign job_ready_o  = fill_state_q == FillIdle && !owned_q[fill_half_q];
  assign job_take     = job_valid_i && job_ready_o;
  assign bits_ready_o = fill_state_q == FillBits;
  assign beat_take    = bits_valid_i && bits_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else begin
      if (release_valid) owned_q[release_half] <= 1'b0;
      if (job_take) owned_q[fill_half_q] <= 1'b1;
    end
  end

  // JOB INTAKE AND FILL

  len_t                       n_q;
  couple_t                    p_q         [4];
  logic    [MaskLenWidth-1:0] mask_len_q;
  tag_t                       tag_q;
  word_t                      beat_q;
  word_t                      last_beat_q;
  logic                       setup_done;
  logic                       unused_job;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_state_q <= FillIdle;
      fill_half_q  <= 1'b0;
      beat_q       <= '0;
    end else begin
      unique case (fill_state_q)
        FillIdle: begin
          if (job_take) begin
            fill_state_q <= FillBits;
            beat_q       <= '0;
          end
        end
        FillBits: begin
          if (beat_take) begin
            beat_q <= beat_q + 1'b1;
            if (beat_q == last_beat_q) fill_state_q <= FillHand;
          end
        end
        FillHand: begin
          if (hand_take) begin
            fill_state_q <= FillIdle;
            fill_half_q  <= !fill_half_q;
          end
        end
        default: fill_state_q <= FillIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      n_q         <= '0;
      p_q         <= '{default: '0};
      mask_len_q  <= '0;
      tag_q       <= '0;
      last_beat_q <= '0;
    end else if (job_take) begin
      n_q         <= job_i.ctx.n;
      p_q[0]      <= job_i.ctx.p0;
      p_q[1]      <= job_i.ctx.p1;
      p_q[2]      <= job_i.ctx.p2;
      p_q[3]      <= job_i.ctx.p3;
      mask_len_q  <= job_i.ctx.mask_len;
      tag_q       <= job_i.ctx.tag;
      last_beat_q <= word_t'((job_i.ctx.n - 1'b1) >> $clog2(CouplesPerWord));
    end
  end

  assign unused_job = ^job_i;

  // SETUP ENGINES

  logic     [SetupCountWidth-1:0] setup_count_q;
  logic     [       LenWidth-1:0] mod_bits_q;
  residue_t                       residue_q;
  logic     [     ResidueWidth:0] residue_twice;
  len_t                           base_q;
  couple_t                        inc_q         [4];
  delta_t                         delta         [4];
  pattern_t                       pattern_q;
  logic     [PatternLenWidth-1:0] pattern_len_q;
  logic     [        MaskWidth:0] mask_low;

  assign setup_done = setup_count_q == SetupCountWidth'(SetupCycles);
  assign mask_low = {1'b0, job_i.ctx.mask} & (((MaskWidth + 1)'(1) << job_i.ctx.mask_len) - 1'b1);

  // N mod P, one bit of N a cycle from the top
  assign residue_twice = {residue_q, mod_bits_q[LenWidth-1]};

  // ARP increments pi(j+1) - pi(j) for j mod 4 = 0..3, each (P0 + N/2 + delta) mod N
  always_comb begin
    delta[0] = delta_t'(p_q[1]);
    delta[1] = delta_t'(p_q[2]) - delta_t'(p_q[1]);
    delta[2] = delta_t'(p_q[3]) - delta_t'(p_q[2]);
    delta[3] = -delta_t'(p_q[3]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_count_q <= '0;
      mod_bits_q    <= '0;
      residue_q     <= '0;
      base_q        <= '0;
      inc_q         <= '{default: '0};
      pattern_q     <= '0;
      pattern_len_q <= '0;
    end else if (job_take) begin
      setup_count_q <= '0;
      mod_bits_q    <= job_i.ctx.n;
      residue_q     <= '0;
      pattern_q     <= pattern_t'(mask_low);
      pattern_len_q <= PatternLenWidth'(job_i.ctx.mask_len);
    end else if (!setup_done) begin
      setup_count_q <= setup_count_q + 1'b1;
      mod_bits_q <= mod_bits_q << 1;
      residue_q     <= residue_t'((residue_twice >= (ResidueWidth + 1)'(CodePeriod)) ?
          residue_twice - (ResidueWidth + 1)'(CodePeriod) : residue_twice);
      base_q <= wrap_add(delta_t'(p_q[0]) + (delta_t'(n_q) >>> 1), n_q);
      for (int r = 0; r < 4; r++) inc_q[r] <= couple_t'(wrap_add(delta_t'(base_q) + delta[r], n_q));
      // Each step doubles the repeated mask, so six steps cover the pattern for M = 1.
      if (pattern_len_q < PatternLenWidth'(PatternWidth)) begin
        pattern_q     <= pattern_q | (pattern_q << pattern_len_q);
        pattern_len_q <= pattern_len_q << 1;
      end
    end
  end

  // DATA BUFFER

  buf_addr_t                write_addr;
  logic      [BeatBits-1:0] write_mask;
  logic                     nat_re;
  buf_addr_t                nat_raddr;
  logic      [BeatBits-1:0] nat_rdata;
  logic                     perm_re;
  buf_addr_t                perm_raddr;
  logic      [BeatBits-1:0] perm_rdata;

  assign write_addr = {fill_half_q, beat_q};
  always_comb begin
    for (int b = 0; b < BeatBytes; b++) write_mask[8*b+:8] = {8{bits_keep_i[b]}};
  end

  // Two copies of the data, so the natural and the interleaved reads each have a port.
  gr_ram_2p #(
    .DEPTH(BufDepth),
    .WIDTH(BeatBits)
  ) u_nat_buf (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (beat_take),
    .waddr_i(write_addr),
    .wdata_i(bits_data_i),
    .wmask_i(write_mask),
    .re_i   (nat_re),
    .raddr_i(nat_raddr),
    .rdata_o(nat_rdata)
  );

  gr_ram_2p #(
    .DEPTH(BufDepth),
    .WIDTH(BeatBits)
  ) u_perm_buf (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (beat_take),
    .waddr_i(write_addr),
    .wdata_i(bits_data_i),
    .wmask_i(write_mask),
    .re_i   (perm_re),
    .raddr_i(perm_raddr),
    .rdata_o(perm_rdata)
  );

  // CODEWORD ENGINE

  logic hand_valid;
  logic hand_ready;
  logic skip;
  logic core_active;
  logic core_half;

  assign hand_valid = fill_state_q == FillHand && setup_done;
  assign hand_take  = hand_valid && hand_ready;
  assign skip       = pattern_q[MaskWidth-1:0] == '0;

  gr_enc_core #(
    .CFG(CFG)
  ) u_core (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .job_valid_i    (hand_valid),
    .job_ready_o    (hand_ready),
    .n_i            (n_q),
    .half_i         (fill_half_q),
    .inc_i          (inc_q),
    .residue_i      (residue_q),
    .pattern_i      (pattern_q),
    .step_i         (couple_step(mask_len_q)),
    .mask_len_i     (mask_len_q),
    .tag_i          (tag_q),
    .skip_i         (skip),
    .nat_re_o       (nat_re),
    .nat_raddr_o    (nat_raddr),
    .nat_rdata_i    (nat_rdata),
    .perm_re_o      (perm_re),
    .perm_raddr_o   (perm_raddr),
    .perm_rdata_i   (perm_rdata),
    .release_o      (release_valid),
    .release_half_o (release_half),
    .active_o       (core_active),
    .active_half_o  (core_half),
    .m_axis_tvalid_o(m_axis_enc_tvalid_o),
    .m_axis_tready_i(m_axis_enc_tready_i),
    .m_axis_tdata_o (m_axis_enc_tdata_o),
    .m_axis_tkeep_o (m_axis_enc_tkeep_o),
    .m_axis_tuser_o (m_axis_enc_tuser_o),
    .m_axis_tlast_o (m_axis_enc_tlast_o)
  );

  assign busy_o = fill_state_q != FillIdle || owned_q != '0;

  // ASSERTIONS

`ifndef SYNTHESIS
  logic [BeatBytes-1:0] last_keep;

  logic [$clog2(CouplesPerWord)-1:0] last_couples;

  assign last_couples = n_q[$clog2(CouplesPerWord)-1:0];
  assign last_keep = (last_couples == '0) ? '1 : BeatBytes'((1 << (int'(last_couples) >> 2)) - 1);

  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i && !job_ready_o |=> job_valid_i && $stable(
      job_i
  ));

  a_bits_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bits_valid_i && !bits_ready_o |=> bits_valid_i && $stable(
      {bits_data_i, bits_keep_i, bits_last_i}
  ));

  a_job_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_take |-> job_i.ctx.reencode && !job_i.empty && job_i.ctx.n >= len_t'(NMin)
      && job_i.ctx.n <= len_t'(CFG.n_max) && job_i.ctx.n[1:0] == '0
      && job_i.ctx.mask_len != '0 && job_i.ctx.mask_len <= MaskLenWidth'(MaskWidth));

  a_bits_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_take |-> bits_last_i == (beat_q == last_beat_q));

  a_bits_keep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_take |-> bits_keep_i == ((beat_q == last_beat_q) ? last_keep : '1));

  a_residue_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hand_valid |-> residue_q != '0);

  a_claim_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_take |-> !owned_q[fill_half_q]);

  a_release_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid |-> owned_q[release_half] && !(job_take && fill_half_q == release_half));

  a_fill_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_take |-> owned_q[fill_half_q]);

  a_fill_not_encoding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_take |-> !(core_active && core_half == fill_half_q));

  a_read_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (nat_re || perm_re) |-> core_active && owned_q[core_half]
      && (!nat_re || nat_raddr[BufAddrWidth-1] == core_half)
      && (!perm_re || perm_raddr[BufAddrWidth-1] == core_half));
`endif

endmodule
