// Sub-window sequencer and read front end of one SISO window.
module gr_siso_seq
  import gr_ctc_pkg::*;
#(
  parameter gr_ctc_cfg_t CFG = GR_CFG_UNIT,
  parameter type in_rd_req_t = gr_ctc_pkg::in_rd_req_t,
  parameter type in_rd_rsp_t = gr_ctc_pkg::in_rd_rsp_t,
  parameter type ext_rd_req_t = gr_ctc_pkg::ext_rd_req_t,
  parameter type ext_rd_rsp_t = gr_ctc_pkg::ext_rd_rsp_t,
  parameter int unsigned OutDepth = 16,  // writes reserved from issue to acceptance
  localparam int unsigned PosWidth = $clog2(SubWinLen),
  localparam int unsigned MaxSubWindows = (CFG.n_max / CFG.windows + SubWinLen - 1) / SubWinLen,
  localparam int unsigned SubWidth = (MaxSubWindows > 1) ? $clog2(MaxSubWindows) : 1
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          start_i,
  input  logic                          abort_i,
  input  len_t                          win_len_i,
  input  logic        [SubWinWidth-1:0] first_sub_i,
  input  logic                          first_half_i,
  output logic                          half_start_o,        // start taken
  output logic                          clear_o,             // abort taken
  output logic                          done_o,
  // address stream
  input  logic                          addr_valid_i,
  output logic                          addr_ready_o,
  input  bo_addr_t                      addr_i,
  // input memory, own bank
  output logic                          in_rd_valid_o,
  output in_rd_req_t                    in_rd_req_o,
  input  in_rd_rsp_t                    in_rd_rsp_i,
  // exchange reads
  output logic                          ext_rd_valid_o,
  input  logic                          ext_rd_ready_i,
  output ext_rd_req_t                   ext_rd_req_o,
  input  logic                          ext_rd_rsp_valid_i,
  input  ext_rd_rsp_t                   ext_rd_rsp_i,
  // couple entering the backward pass
  output logic                          bwd_valid_o,
  output bo_addr_t                      bwd_addr_o,
  output ext_word_t                     bwd_word_o,
  output couple_in_t                    bwd_couple_o,
  output logic                          bwd_first_o,         // last couple of its sub-window
  output logic                          bwd_last_o,          // first couple of its sub-window
  output logic                          bwd_half_o,
  output logic        [   PosWidth-1:0] bwd_pos_o,
  output logic                          start_rd_o,          // starting vector of the sub-window
  output logic        [   SubWidth-1:0] start_sub_o,
  output logic                          start_edge_o,
  // couple entering the forward pass
  output logic                          fwd_valid_o,
  output logic                          fwd_first_o,         // first couple of its sub-window
  output logic                          fwd_half_o,
  output logic        [   PosWidth-1:0] fwd_pos_o,
  output logic                          fwd_sub_end_o,       // last couple of its sub-window
  output logic                          fwd_window_last_o,
  // exchange writes
  input  logic                          wr_accept_i
);

  localparam int unsigned Depth = ExtRdCredits;
  localparam int unsigned IndexWidth = $clog2(Depth);
  localparam int unsigned PtrWidth = IndexWidth + 1;
  localparam int unsigned SubCountWidth = $clog2(MaxSubWindows + 1);
  localparam int unsigned ReserveWidth = $clog2(OutDepth + 1);
  localparam logic [PosWidth-1:0] LastPos = PosWidth'(SubWinLen - 1);

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [SubCountWidth-1:0] sub_count_t;

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_RUN,
    SEQ_DONE
  } seq_state_e;

  typedef struct packed {
    logic                first;
    logic                last;
    logic [PosWidth-1:0] pos;
  } slot_flags_t;

  seq_state_e state_q;
  logic       run;
  logic       start;

  assign run = state_q == SEQ_RUN;
  assign start = start_i && !abort_i;
  assign half_start_o = start;
  assign clear_o = abort_i;
  assign done_o = state_q == SEQ_DONE;

  // HALF PARAMETERS

  logic       [PosWidth-1:0] first_last_pos_q;  // f - 1
  sub_count_t                sub_count_q;  // S
  len_t                      win_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_last_pos_q <= '0;
      sub_count_q      <= '0;
      win_len_q        <= '0;
    end else if (start) begin
      first_last_pos_q <= PosWidth'(first_sub_i - 1'b1);
      sub_count_q      <= sub_count_t'(((win_len_i - len_t'(first_sub_i)) >> PosWidth) + 1'b1);
      win_len_q        <= win_len_i;
    end
  end

  // ISSUE: ADDRESS, INPUT READ AND SLOT

  len_t                   iss_left_q;
  couple_t                iss_index_q;
  logic    [PosWidth-1:0] iss_pos_q;
  logic                   iss_first_q;
  logic                   iss_sub0_q;
  ptr_t                   iss_ptr_q;
  ptr_t                   pop_ptr_q;
  ptr_t                   occupancy;
  logic                   issue;

  assign occupancy = iss_ptr_q - pop_ptr_q;
  assign addr_ready_o = run && iss_left_q != '0 && occupancy < ptr_t'(Depth);
  assign issue = addr_valid_i && addr_ready_o;

  assign in_rd_valid_o = issue;
  assign in_rd_req_o = '{offset: iss_index_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_left_q  <= '0;
      iss_index_q <= '0;
      iss_pos_q   <= '0;
      iss_first_q <= 1'b0;
      iss_sub0_q  <= 1'b0;
    end else if (abort_i) begin
      iss_left_q <= '0;
    end else if (start) begin
      iss_left_q  <= win_len_i;
      iss_index_q <= couple_t'(first_sub_i) - 1'b1;
      iss_pos_q   <= PosWidth'(first_sub_i - 1'b1);
      iss_first_q <= 1'b1;
      iss_sub0_q  <= 1'b1;
    end else if (issue) begin
      iss_left_q  <= iss_left_q - 1'b1;
      iss_first_q <= iss_pos_q == '0;
      if (iss_pos_q == '0) begin
        // From the first couple of a sub-window to the last couple of the next one
        iss_index_q <= iss_index_q + (iss_sub0_q ? couple_t'(first_sub_i) + couple_t'(SubWinLen - 1)
                                                 : couple_t'(2 * SubWinLen - 1));
        iss_pos_q <= LastPos;
        iss_sub0_q <= 1'b0;
      end else begin
        iss_index_q <= iss_index_q - 1'b1;
        iss_pos_q   <= iss_pos_q - 1'b1;
      end
    end
  end

  // SLOTS

  // A slot is taken at issue and filled by the input read after a fixed latency and by
  // the exchange read whenever it returns. Both arrive in slot order.
  bo_addr_t                         slot_addr_q  [Depth];
  ext_word_t                        slot_word_q  [Depth];
  couple_in_t                       slot_couple_q[Depth];
  slot_flags_t                      slot_flags_q [Depth];

  ptr_t                             req_ptr_q;
  ptr_t                             rsp_ptr_q;
  ptr_t                             in_ptr_q;
  logic        [InMemRdLatency-1:0] in_pipe_q;
  logic                             in_arrive;
  logic                             ext_request;
  logic                             ext_response;

  assign in_arrive = in_pipe_q[InMemRdLatency-1];
  assign ext_rd_valid_o = run && !first_half_i && req_ptr_q != iss_ptr_q;
  assign ext_rd_req_o = '{addr: slot_addr_q[req_ptr_q[IndexWidth-1:0]]};
  assign ext_request = ext_rd_valid_o && ext_rd_ready_i;
  assign ext_response = ext_rd_rsp_valid_i && run && !first_half_i;

  always_ff @(posedge clk_i) begin
    if (issue) begin
      slot_addr_q[iss_ptr_q[IndexWidth-1:0]] <= addr_i;
      slot_flags_q[iss_ptr_q[IndexWidth-1:0]] <= '{
          first: iss_first_q,
          last: iss_pos_q == '0,
          pos: iss_pos_q
      };
    end
    if (in_arrive) slot_couple_q[in_ptr_q[IndexWidth-1:0]] <= in_rd_rsp_i.couple;
    if (ext_response) slot_word_q[rsp_ptr_q[IndexWidth-1:0]] <= ext_rd_rsp_i.word;
  end

  // POP INTO THE BACKWARD PASS

  sub_count_t  pop_sub_q;  // sub-windows fully popped
  sub_count_t  fwd_sub_q;  // sub-windows fully issued to the forward pass
  slot_flags_t head;
  logic        head_filled;
  logic        interlock;
  logic        pop;

  assign head = slot_flags_q[pop_ptr_q[IndexWidth-1:0]];
  assign head_filled = in_ptr_q != pop_ptr_q && (first_half_i || rsp_ptr_q != pop_ptr_q);

  // Sub-window s reuses the buffer halves of sub-window s - 2, and its backward pass writes
  // the top entry first, which the forward pass of s - 2 reads last.
  assign interlock = pop_sub_q <= fwd_sub_q + 1'b1;
  assign pop = run && head_filled && interlock;

  assign bwd_valid_o = pop;
  assign bwd_addr_o = slot_addr_q[pop_ptr_q[IndexWidth-1:0]];
  assign bwd_word_o = slot_word_q[pop_ptr_q[IndexWidth-1:0]];
  assign bwd_couple_o = slot_couple_q[pop_ptr_q[IndexWidth-1:0]];
  assign bwd_first_o = head.first;
  assign bwd_last_o = head.last;
  assign bwd_half_o = pop_sub_q[0];
  assign bwd_pos_o = head.pos;

  assign start_rd_o = pop && head.first;
  assign start_sub_o = SubWidth'(pop_sub_q + 1'b1);
  assign start_edge_o = pop_sub_q == sub_count_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_ptr_q <= '0;
      req_ptr_q <= '0;
      rsp_ptr_q <= '0;
      in_ptr_q  <= '0;
      pop_ptr_q <= '0;
      in_pipe_q <= '0;
      pop_sub_q <= '0;
    end else if (abort_i || start) begin
      iss_ptr_q <= '0;
      req_ptr_q <= '0;
      rsp_ptr_q <= '0;
      in_ptr_q  <= '0;
      pop_ptr_q <= '0;
      in_pipe_q <= '0;
      pop_sub_q <= '0;
    end else begin
      if (issue) iss_ptr_q <= iss_ptr_q + 1'b1;
      if (ext_request) req_ptr_q <= req_ptr_q + 1'b1;
      if (ext_response) rsp_ptr_q <= rsp_ptr_q + 1'b1;
      if (in_arrive) in_ptr_q <= in_ptr_q + 1'b1;
      if (pop) pop_ptr_q <= pop_ptr_q + 1'b1;
      if (pop && head.last) pop_sub_q <= pop_sub_q + 1'b1;
      in_pipe_q <= InMemRdLatency'({in_pipe_q, issue});
    end
  end

  // FORWARD ISSUE

  logic [    PosWidth-1:0] fwd_pos_q;
  logic [ReserveWidth-1:0] reserved_q;  // issued to the forward pass, not yet written
  len_t                    written_q;
  logic                    fwd_issue;
  logic                    fwd_sub_end;

  assign fwd_sub_end = fwd_pos_q == (fwd_sub_q == '0 ? first_last_pos_q : LastPos);
  assign fwd_issue = run && fwd_sub_q < sub_count_q && pop_sub_q > fwd_sub_q
      && reserved_q < ReserveWidth'(OutDepth);

  assign fwd_valid_o = fwd_issue;
  assign fwd_first_o = fwd_pos_q == '0;
  assign fwd_half_o = fwd_sub_q[0];
  assign fwd_pos_o = fwd_pos_q;
  assign fwd_sub_end_o = fwd_sub_end;
  assign fwd_window_last_o = fwd_sub_end && fwd_sub_q == sub_count_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_sub_q  <= '0;
      fwd_pos_q  <= '0;
      reserved_q <= '0;
      written_q  <= '0;
    end else if (abort_i || start) begin
      fwd_sub_q  <= '0;
      fwd_pos_q  <= '0;
      reserved_q <= '0;
      written_q  <= '0;
    end else begin
      if (fwd_issue) begin
        fwd_pos_q <= fwd_sub_end ? '0 : fwd_pos_q + 1'b1;
        if (fwd_sub_end) fwd_sub_q <= fwd_sub_q + 1'b1;
      end
      if (fwd_issue != wr_accept_i) begin
        reserved_q <= fwd_issue ? reserved_q + 1'b1 : reserved_q - 1'b1;
      end
      if (wr_accept_i) written_q <= written_q + 1'b1;
    end
  end

  // HALF STATE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SEQ_IDLE;
    end else if (abort_i) begin
      state_q <= SEQ_IDLE;
    end else if (start) begin
      state_q <= SEQ_RUN;
    end else if (run && wr_accept_i && written_q == win_len_q - 1'b1) begin
      state_q <= SEQ_DONE;
    end
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  ptr_t outstanding;

  assign outstanding = req_ptr_q - rsp_ptr_q;

  a_seq_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !run)
  else $error("start while a half is running");

  a_seq_window_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start |-> win_len_i[1:0] == '0 && first_sub_i >= 4 && first_sub_i <= SubWinWidth'(SubWinLen)
      && first_sub_i[1:0] == '0 && win_len_i >= len_t'(first_sub_i)
      && (len_t'(win_len_i - len_t'(first_sub_i)) & len_t'(SubWinLen - 1)) == '0
      && len_t'(win_len_i - len_t'(first_sub_i)) < len_t'(MaxSubWindows * SubWinLen))
  else $error("window of %0d couples with a first sub-window of %0d", win_len_i, first_sub_i);

  a_seq_addr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      addr_valid_i && !addr_ready_o && run && !abort_i |=> addr_valid_i && $stable(
      addr_i
  ))
  else $error("address stream withdrew or changed an address");

  a_seq_ext_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ext_rd_valid_o && !ext_rd_ready_i && !abort_i |=> ext_rd_valid_o && $stable(
      ext_rd_req_o
  ))
  else $error("exchange read withdrawn before it was taken");

  a_seq_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding <= ptr_t'(ExtRdCredits) && occupancy <= ptr_t'(Depth))
  else $error("%0d exchange reads outstanding", outstanding);

  a_seq_no_stray_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ext_rd_rsp_valid_i && run && !first_half_i |-> outstanding != '0)
  else $error("exchange read data with no read outstanding");

  a_seq_slot_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run |-> ptr_t'(in_ptr_q - pop_ptr_q) <= occupancy
      && (first_half_i || ptr_t'(rsp_ptr_q - pop_ptr_q) <= occupancy))
  else $error("read data beyond the issued slots");

  a_seq_reserve_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserved_q <= ReserveWidth'(OutDepth))
  else $error("more than %0d writes reserved", OutDepth);

  a_seq_write_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_accept_i |-> run)
  else $error("write accepted outside a half");

  a_seq_interlock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_sub_q <= fwd_sub_q + sub_count_t'(2))
  else $error("backward pass two sub-windows ahead of the forward pass");

  if (2 ** IndexWidth != Depth) begin : g_depth_check
    $error("ExtRdCredits must be a power of two");
  end
`endif

endmodule
