// Codeword engine of the encoder: both constituent encoders, circulation, puncturing and packing.
module gr_enc_core #(
  parameter  gr_ctc_pkg::gr_ctc_cfg_t CFG          = gr_ctc_pkg::GR_CFG_UNIT,
  localparam int unsigned             WordsPerHalf = 2 * CFG.n_max / gr_ctc_pkg::AxisDataWidth,
  localparam int unsigned             BufAddrWidth = $clog2(WordsPerHalf) + 1,
  localparam int unsigned             PatternWidth = gr_ctc_pkg::MaskWidth + 5,
  localparam int unsigned             StepWidth    = 3,
  localparam int unsigned             ResidueWidth = 3
) (
  input  logic                                                  clk_i,
  input  logic                                                  rst_ni,
  // filled job and its constants, held while valid
  input  logic                                                  job_valid_i,
  output logic                                                  job_ready_o,
  input  gr_ctc_pkg::len_t                                      n_i,
  input  logic                                                  half_i,
  input  gr_ctc_pkg::couple_t                                   inc_i          [4],
  input  logic                [               ResidueWidth-1:0] residue_i,
  input  logic                [               PatternWidth-1:0] pattern_i,
  input  logic                [                  StepWidth-1:0] step_i,
  input  logic                [   gr_ctc_pkg::MaskLenWidth-1:0] mask_len_i,
  input  gr_ctc_pkg::tag_t                                      tag_i,
  input  logic                                                  skip_i,
  // data buffer, natural and permuted copies
  output logic                                                  nat_re_o,
  output logic                [               BufAddrWidth-1:0] nat_raddr_o,
  input  logic                [  gr_ctc_pkg::AxisDataWidth-1:0] nat_rdata_i,
  output logic                                                  perm_re_o,
  output logic                [               BufAddrWidth-1:0] perm_raddr_o,
  input  logic                [  gr_ctc_pkg::AxisDataWidth-1:0] perm_rdata_i,
  output logic                                                  release_o,
  output logic                                                  release_half_o,
  output logic                                                  active_o,
  output logic                                                  active_half_o,
  // codeword stream
  output logic                                                  m_axis_tvalid_o,
  input  logic                                                  m_axis_tready_i,
  output logic                [  gr_ctc_pkg::AxisDataWidth-1:0] m_axis_tdata_o,
  output logic                [gr_ctc_pkg::AxisDataWidth/8-1:0] m_axis_tkeep_o,
  output gr_ctc_pkg::tag_t                                      m_axis_tuser_o,
  output logic                                                  m_axis_tlast_o
);

  import gr_ctc_pkg::*;

  localparam int unsigned BeatBits = AxisDataWidth;
  localparam int unsigned BeatBytes = AxisDataWidth / 8;
  localparam int unsigned SelectWidth = $clog2(BeatBits / 2);
  localparam int unsigned WordWidth = BufAddrWidth - 1;
  localparam int unsigned CoupleBits = 6;
  localparam int unsigned AccBits = 2 * BeatBits + CoupleBits;
  localparam int unsigned AccCountWidth = $clog2(AccBits + 1);
  localparam int unsigned GroupCountWidth = $clog2(CoupleBits + 1);
  localparam int unsigned Residues = 2 ** ResidueWidth;
  localparam int unsigned TableBits = Residues * NumStates * 3;

  typedef logic [2:0] state_t;
  typedef logic [AccCountWidth-1:0] acc_count_t;
  typedef logic [GroupCountWidth-1:0] group_count_t;
  typedef logic [SelectWidth-1:0] select_t;

  // CIRCULATION TABLE

  function automatic state_t zero_input_power(gr_ctc_cfg_t cfg, state_t state, int unsigned count);
    state_t result;
    result = state;
    for (int unsigned step = 0; step < count; step++) result = code_next(cfg, result, 2'b00);
    return result;
  endfunction

  // Entry (r, S_N) holds S_c with (I + M^r) S_c = S_N. Residues where I + M^r is singular stay 0.
  function automatic logic [TableBits-1:0] circulation_table(gr_ctc_cfg_t cfg);
    logic [TableBits-1:0] table_bits;
    state_t final_state;
    table_bits = '0;
    for (int unsigned r = 1; r < Residues; r++) begin
      for (int unsigned start = 0; start < NumStates; start++) begin
        final_state = 3'(start) ^ zero_input_power(cfg, 3'(start), r);
        table_bits[(r*NumStates+int'(final_state))*3+:3] = 3'(start);
      end
    end
    return table_bits;
  endfunction

  localparam logic [TableBits-1:0] CircTable = circulation_table(CFG);

  function automatic state_t circulation_state(logic [ResidueWidth-1:0] residue,
                                               state_t final_state);
    return CircTable[({residue, final_state})*3+:3];
  endfunction

  // Kept bits of a couple, in position order from bit 0
  function automatic logic [CoupleBits-1:0] compact(logic [CoupleBits-1:0] group,
                                                    logic [CoupleBits-1:0] keep);
    logic         [CoupleBits-1:0] result;
    group_count_t                  index;
    result = '0;
    index  = '0;
    for (int i = 0; i < CoupleBits; i++) begin
      if (keep[i]) begin
        result[index] = group[i];
        index         = index + 1'b1;
      end
    end
    return result;
  endfunction

  // JOB SEQUENCE

  typedef enum logic [2:0] {
    EncIdle,
    EncFirst,
    EncTurn,
    EncSecond,
    EncFlush
  } enc_state_e;

  enc_state_e                    state_q;
  len_t                          n_q;
  logic                          half_q;
  couple_t                       inc_q       [4];
  logic       [ResidueWidth-1:0] residue_q;
  logic       [PatternWidth-1:0] pattern_q;
  logic       [   StepWidth-1:0] step_q;
  logic       [MaskLenWidth-1:0] mask_len_q;
  tag_t                          tag_q;
  logic                          job_take;
  logic                          first_done;
  logic                          second_done;
  logic                          beat_done;
  logic                          release_q;

  assign job_ready_o = state_q == EncIdle;
  assign job_take    = job_valid_i && job_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= EncIdle;
      release_q <= 1'b0;
    end else begin
      release_q <= 1'b0;
      unique case (state_q)
        EncIdle: begin
          if (job_take) begin
            // A job with K = 0 sends nothing, so its buffer half is handed back at once.
            if (skip_i) release_q <= 1'b1;
            else state_q <= EncFirst;
          end
        end
        EncFirst:  if (first_done) state_q <= EncTurn;
        EncTurn:   state_q <= EncSecond;
        EncSecond: if (second_done) state_q <= EncFlush;
        EncFlush: begin
          if (beat_done) begin
            state_q   <= EncIdle;
            release_q <= 1'b1;
          end
        end
        default:   state_q <= EncIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      n_q        <= '0;
      half_q     <= 1'b0;
      inc_q      <= '{default: '0};
      residue_q  <= '0;
      pattern_q  <= '0;
      step_q     <= '0;
      mask_len_q <= '0;
      tag_q      <= '0;
    end else if (job_take) begin
      n_q        <= n_i;
      half_q     <= half_i;
      inc_q      <= inc_i;
      residue_q  <= residue_i;
      pattern_q  <= pattern_i;
      step_q     <= step_i;
      mask_len_q <= mask_len_i;
      tag_q      <= tag_i;
    end
  end

  assign release_o      = release_q;
  assign release_half_o = half_q;
  assign active_o       = state_q != EncIdle;
  assign active_half_o  = half_q;

  // ADDRESSES

  logic    advance;
  logic    issue_q;
  logic    second_q;
  couple_t natural_q;
  couple_t permuted_q;
  logic    issue;
  logic    issue_last;
  logic [LenWidth:0] permuted_sum;

  assign issue        = issue_q && advance;
  assign issue_last   = len_t'(natural_q) == n_q - 1'b1;
  assign permuted_sum = (LenWidth + 1)'(permuted_q) + (LenWidth + 1)'(inc_q[natural_q[1:0]]);

  // Both passes walk k = j from 0, with pi(0) = 1 because N >= 16.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q    <= 1'b0;
      second_q   <= 1'b0;
      natural_q  <= '0;
      permuted_q <= '0;
    end else if ((state_q == EncIdle && job_take && !skip_i) || state_q == EncTurn) begin
      issue_q    <= 1'b1;
      second_q   <= state_q == EncTurn;
      natural_q  <= '0;
      permuted_q <= couple_t'(1);
    end else if (issue) begin
      natural_q <= natural_q + 1'b1;
      permuted_q <= couple_t'((permuted_sum >= (LenWidth + 1)'(n_q)) ?
          permuted_sum - (LenWidth + 1)'(n_q) : permuted_sum);
      if (issue_last) issue_q <= 1'b0;
    end
  end

  // The natural copy is read once every 32 couples and neither copy is read during a stall, so the
  // pipe relies on the RAM holding its read data until the next read.
  assign nat_re_o     = issue && natural_q[SelectWidth-1:0] == '0;
  assign nat_raddr_o  = {half_q, WordWidth'(natural_q >> SelectWidth)};
  assign perm_re_o    = issue;
  assign perm_raddr_o = {half_q, WordWidth'(permuted_q >> SelectWidth)};

  // COUPLE SELECT

  logic    read_valid_q;
  select_t read_nat_q;
  select_t read_perm_q;
  logic    read_swap_q;
  logic    read_last_q;
  logic    read_second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q  <= 1'b0;
      read_nat_q    <= '0;
      read_perm_q   <= '0;
      read_swap_q   <= 1'b0;
      read_last_q   <= 1'b0;
      read_second_q <= 1'b0;
    end else if (advance) begin
      read_valid_q  <= issue_q;
      read_nat_q    <= select_t'(natural_q);
      read_perm_q   <= select_t'(permuted_q);
      read_swap_q   <= !natural_q[0];
      read_last_q   <= issue_last;
      read_second_q <= second_q;
    end
  end

  logic       couple_valid_q;
  logic [1:0] couple_nat_q;  // {A, B}
  logic [1:0] couple_perm_q;  // encoder 2 input, swapped at even j
  logic       couple_last_q;
  logic       couple_second_q;
  logic [1:0] perm_pair;

  assign perm_pair = perm_rdata_i[2*read_perm_q+:2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      couple_valid_q  <= 1'b0;
      couple_nat_q    <= '0;
      couple_perm_q   <= '0;
      couple_last_q   <= 1'b0;
      couple_second_q <= 1'b0;
    end else if (advance) begin
      couple_valid_q  <= read_valid_q;
      couple_nat_q    <= {nat_rdata_i[2*read_nat_q], nat_rdata_i[2*read_nat_q+1]};
      couple_perm_q   <= read_swap_q ? perm_pair : {perm_pair[0], perm_pair[1]};
      couple_last_q   <= read_last_q;
      couple_second_q <= read_second_q;
    end
  end

  // CONSTITUENT ENCODERS

  state_t                  state1_q;
  state_t                  state2_q;
  state_t                  circ1_q;
  state_t                  circ2_q;
  logic   [CoupleBits-1:0] group;
  logic   [           1:0] parity1;
  logic   [           1:0] parity2;
  logic                    encode_step;

  assign encode_step = advance && couple_valid_q;
  assign first_done = encode_step && couple_last_q && !couple_second_q;
  assign parity1 = code_parity(CFG, state1_q, couple_nat_q);
  assign parity2 = code_parity(CFG, state2_q, couple_perm_q);
  assign group = {parity2[0], parity2[1], parity1[0], parity1[1], couple_nat_q[0], couple_nat_q[1]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state1_q <= '0;
      state2_q <= '0;
      circ1_q  <= '0;
      circ2_q  <= '0;
    end else if (job_take) begin
      state1_q <= '0;
      state2_q <= '0;
    end else if (state_q == EncTurn) begin
      state1_q <= circulation_state(residue_q, state1_q);
      state2_q <= circulation_state(residue_q, state2_q);
      circ1_q  <= circulation_state(residue_q, state1_q);
      circ2_q  <= circulation_state(residue_q, state2_q);
    end else if (encode_step) begin
      state1_q <= code_next(CFG, state1_q, couple_nat_q);
      state2_q <= code_next(CFG, state2_q, couple_perm_q);
    end
  end

  // PUNCTURING

  logic                    group_valid_q;
  logic [  CoupleBits-1:0] group_q;
  logic                    group_last_q;
  logic [MaskLenWidth-1:0] phase_q;
  logic [  MaskLenWidth:0] phase_sum;
  logic [  CoupleBits-1:0] group_keep;

  assign group_keep = pattern_q[phase_q+:CoupleBits];
  assign phase_sum  = {1'b0, phase_q} + (MaskLenWidth + 1)'(step_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= 1'b0;
      group_q       <= '0;
      group_last_q  <= 1'b0;
    end else if (advance) begin
      group_valid_q <= couple_valid_q && couple_second_q;
      group_q       <= group;
      group_last_q  <= couple_last_q;
    end
  end

  logic                          sent_valid_q;
  logic         [CoupleBits-1:0] sent_bits_q;
  group_count_t                  sent_count_q;
  logic                          sent_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= '0;
      sent_valid_q <= 1'b0;
      sent_bits_q  <= '0;
      sent_count_q <= '0;
      sent_last_q  <= 1'b0;
    end else begin
      if (job_take) phase_q <= '0;
      else if (advance && group_valid_q) begin
        phase_q <= MaskLenWidth'((phase_sum >= (MaskLenWidth + 1)'(mask_len_q)) ?
            phase_sum - (MaskLenWidth + 1)'(mask_len_q) : phase_sum);
      end
      if (advance) begin
        sent_valid_q <= group_valid_q;
        sent_bits_q  <= compact(group_q, group_keep);
        sent_count_q <= group_count_t'($countones(group_keep));
        sent_last_q  <= group_last_q;
      end
    end
  end

  // PACKING

  logic       [AccBits-1:0] acc_q;
  acc_count_t               acc_count_q;
  logic                     acc_last_q;
  logic                     beat_valid_q;
  logic                     insert;
  logic                     move;
  logic                     move_last;
  logic       [AccBits-1:0] acc_kept;
  acc_count_t               count_kept;

  // The pipe stops on two beats of backlog, so no insert can overflow the accumulator.
  assign advance = acc_count_q < acc_count_t'(2 * BeatBits);
  assign insert = advance && sent_valid_q;
  assign second_done = insert && sent_last_q;

  // A full beat leaves only once a later bit or the job end is known, so TLAST is never missed.
  assign move = (!beat_valid_q || m_axis_tready_i)
      && (acc_count_q > acc_count_t'(BeatBits) || (acc_last_q && acc_count_q != '0));
  assign move_last = acc_last_q && acc_count_q <= acc_count_t'(BeatBits);
  assign beat_done = m_axis_tvalid_o && m_axis_tready_i && m_axis_tlast_o;

  always_comb begin
    acc_kept   = acc_q;
    count_kept = acc_count_q;
    if (move) begin
      acc_kept   = acc_q >> BeatBits;
      count_kept = move_last ? '0 : acc_count_q - acc_count_t'(BeatBits);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q       <= '0;
      acc_count_q <= '0;
      acc_last_q  <= 1'b0;
    end else begin
      acc_q       <= acc_kept;
      acc_count_q <= count_kept;
      if (move && move_last) acc_last_q <= 1'b0;
      if (insert) begin
        acc_q       <= acc_kept | (AccBits'(sent_bits_q) << count_kept);
        acc_count_q <= count_kept + acc_count_t'(sent_count_q);
        if (sent_last_q) acc_last_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q   <= 1'b0;
      m_axis_tdata_o <= '0;
      m_axis_tkeep_o <= '0;
      m_axis_tlast_o <= 1'b0;
    end else if (move) begin
      beat_valid_q <= 1'b1;
      m_axis_tdata_o <= acc_q[BeatBits-1:0];
      m_axis_tlast_o <= move_last;
      m_axis_tkeep_o <= (acc_count_q >= acc_count_t'(BeatBits)) ? '1 :
          BeatBytes'((1 << ((acc_count_q + 7) >> 3)) - 1);
    end else if (m_axis_tready_i) begin
      beat_valid_q <= 1'b0;
    end
  end

  assign m_axis_tvalid_o = beat_valid_q;
  assign m_axis_tuser_o  = tag_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  logic circ_check_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) circ_check_q <= 1'b0;
    else circ_check_q <= encode_step && couple_last_q && couple_second_q;
  end

  a_stream_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable(
      {m_axis_tdata_o, m_axis_tkeep_o, m_axis_tuser_o, m_axis_tlast_o}
  ));

  a_keep_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid_o |-> m_axis_tkeep_o != '0 && (m_axis_tkeep_o & (m_axis_tkeep_o + 1'b1)) == '0
      && (m_axis_tlast_o || m_axis_tkeep_o == '1));

  a_beat_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid_o |-> state_q == EncSecond || state_q == EncFlush);

  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i && !job_ready_o |=> job_valid_i);

  a_accumulator_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_count_q <= acc_count_t'(AccBits));

  a_permuted_in_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_q |-> len_t'(permuted_q) < n_q);

  a_idle_between_jobs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == EncIdle |-> !issue_q && !read_valid_q && !couple_valid_q && !group_valid_q
      && !sent_valid_q && acc_count_q == '0 && !acc_last_q && !m_axis_tvalid_o);

  a_turn_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == EncTurn |-> !issue_q && !read_valid_q && !couple_valid_q);

  a_circulation_closes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      circ_check_q |-> state1_q == circ1_q && state2_q == circ2_q);

  a_residue_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_take && !skip_i |-> residue_i != '0);
`endif

endmodule
