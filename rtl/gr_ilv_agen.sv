// Exchange address generator of one window, in the read order of the backward pass.
module gr_ilv_agen
  import gr_ctc_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         start_i,        // begin a half
  input  logic                         abort_i,
  input  logic                         interleaved_i,  // taken with start_i
  input  bank_t                        window_i,
  input  ilv_const_t                   ilv_i,          // job constants, held for the job
  input  len_t                         win_len_i,
  input  len_t                         last_len_i,
  input  win_count_t                   win_eff_i,
  input  logic       [SubWinWidth-1:0] first_sub_i,
  input  logic       [SubWinWidth-1:0] first_last_i,
  input  logic                         ready_i,
  output logic                         valid_o,
  output bo_addr_t                     addr_o
);

  localparam couple_t SubStep = couple_t'(SubWinLen);

  logic                       valid_q;
  logic                       more_q;  // next_q holds a pending address
  logic                       interleaved_q;
  bo_addr_t                   addr_q;
  couple_t                    next_q;  // local index of the next address
  couple_t                    bottom_q;  // first couple of its sub-window
  couple_t                    top_q;  // last couple of its sub-window
  bo_addr_t                   base_q;  // P0 j mod N for the next address
  bo_addr_t                   up_q;  // P0 j mod N for the top of the following sub-window

  logic                       last_window;
  logic                       active;
  logic     [SubWinWidth-1:0] first_len;
  len_t                       window_len;
  couple_t                    window_top;
  logic                       take;
  logic                       sub_end;
  logic                       interleaved;
  bo_addr_t                   base_in;
  bo_addr_t                   up_in;
  bo_addr_t                   offset_sum;
  bo_addr_t                   step_sum;
  bo_addr_t                   up_sum;
  bo_addr_t                   natural_addr;
  logic     [            1:0] residue;  // j mod 4 of the next address

  // WINDOW SHAPE

  assign last_window = win_count_t'(window_i) == win_eff_i - 1'b1;
  assign active = win_count_t'(window_i) < win_eff_i;
  assign first_len = last_window ? first_last_i : first_sub_i;
  assign window_len = last_window ? last_len_i : win_len_i;
  assign window_top = couple_t'(window_len - 1'b1);

  assign take = valid_q && ready_i;
  assign sub_end = next_q == bottom_q;
  assign interleaved = start_i ? interleaved_i : interleaved_q;

  // INCREMENTS

  // Window starts are multiples of 4 and every sub-window ends on j = 3 mod 4, so the
  // low bits of the local index select the offset Q(j mod 4) + 1.
  assign base_in = start_i ? ilv_i.win_start[window_i] : base_q;
  assign up_in = start_i ? ilv_i.win_start[window_i] : up_q;
  assign residue = start_i ? 2'd3 : next_q[1:0];

  gr_bo_add u_offset_add (
    .a_i       (base_in),
    .b_i       (ilv_i.q_offset[residue]),
    .win_len_i (win_len_i),
    .last_len_i(last_len_i),
    .win_eff_i (win_eff_i),
    .sum_o     (offset_sum)
  );

  gr_bo_add u_step_add (
    .a_i       (base_in),
    .b_i       (ilv_i.step_down),
    .win_len_i (win_len_i),
    .last_len_i(last_len_i),
    .win_eff_i (win_eff_i),
    .sum_o     (step_sum)
  );

  gr_bo_add u_up_add (
    .a_i       (up_in),
    .b_i       (ilv_i.step_sub),
    .win_len_i (win_len_i),
    .last_len_i(last_len_i),
    .win_eff_i (win_eff_i),
    .sum_o     (up_sum)
  );

  assign natural_addr = '{
          bank: window_i,
          offset: start_i ? couple_t'(first_len) - couple_t'(1) : next_q
      };

  // SEQUENCE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= 1'b0;
      more_q        <= 1'b0;
      interleaved_q <= 1'b0;
      addr_q        <= '0;
      next_q        <= '0;
      bottom_q      <= '0;
      top_q         <= '0;
      base_q        <= '0;
      up_q          <= '0;
    end else if (abort_i) begin
      valid_q <= 1'b0;
      more_q  <= 1'b0;
    end else if (start_i) begin
      valid_q       <= active;
      more_q        <= active;
      interleaved_q <= interleaved_i;
      addr_q        <= interleaved_i ? offset_sum : natural_addr;
      next_q        <= couple_t'(first_len) - couple_t'(2);
      bottom_q      <= '0;
      top_q         <= couple_t'(first_len) - couple_t'(1);
      base_q        <= step_sum;
      up_q          <= up_sum;
    end else if (take) begin
      valid_q <= more_q;
      if (more_q) begin
        addr_q <= interleaved ? offset_sum : natural_addr;
        if (!sub_end) begin
          next_q <= next_q - 1'b1;
          base_q <= step_sum;
        end else if (top_q == window_top) begin
          more_q <= 1'b0;
        end else begin
          next_q   <= top_q + SubStep;
          bottom_q <= top_q + 1'b1;
          top_q    <= top_q + SubStep;
          base_q   <= up_q;
          up_q     <= up_sum;
        end
      end
    end
  end

  assign valid_o = valid_q;
  assign addr_o  = addr_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  int unsigned issued_q;
  logic [NMax-1:0] seen_q;
  couple_t couple;
  logic [3*CoupleWidth+2*$bits(bo_addr_t)+1:0] held;
  logic stalled;
  logic idle_cycle;
  logic last_bank;

  assign couple = couple_t'(int'(addr_o.bank) * int'(win_len_i) + int'(addr_o.offset));
  assign held = {more_q, interleaved_q, next_q, bottom_q, top_q, base_q, up_q};
  assign stalled = valid_o && !ready_i && !start_i && !abort_i;
  assign idle_cycle = !start_i && !abort_i && !take;
  assign last_bank = win_count_t'(addr_o.bank) == win_eff_i - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= 0;
      seen_q   <= '0;
    end else if (start_i || abort_i) begin
      issued_q <= 0;
      seen_q   <= '0;
    end else if (take) begin
      issued_q       <= issued_q + 1;
      seen_q[couple] <= 1'b1;
    end
  end

  a_valid_after_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i && !abort_i && active |=> valid_o);

  a_no_bubble :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take && more_q && !abort_i |=> valid_o);

  a_hold_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stalled |=> valid_o && $stable(addr_o));

  a_state_holds_without_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_cycle |=> $stable(held));

  a_offset_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> len_t'(addr_o.offset) < win_len_i);

  a_bank_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> win_count_t'(addr_o.bank) < win_eff_i);

  a_couple_in_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o && last_bank |-> len_t'(addr_o.offset) < last_len_i);

  a_natural_own_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o && !interleaved_q |-> addr_o.bank == window_i);

  a_no_valid_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take && !more_q && !start_i |=> !valid_o);

  a_idle_until_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_o && !start_i |=> !valid_o);

  a_window_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take && !more_q |-> issued_q + 1 == int'(window_len));

  a_no_repeat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> !seen_q[couple]);
`endif

endmodule
