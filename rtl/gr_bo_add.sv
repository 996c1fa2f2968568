// Sum modulo N of two couple positions in (bank, offset) form.
module gr_bo_add
  import gr_ctc_pkg::*;
(
  input  bo_addr_t   a_i,
  input  bo_addr_t   b_i,
  input  len_t       win_len_i,   // L
  input  len_t       last_len_i,  // N = (W_eff - 1) L + L_last
  input  win_count_t win_eff_i,
  output bo_addr_t   sum_o
);

  localparam int unsigned WideWidth = CoupleWidth + 3;

  typedef logic signed [WideWidth-1:0] wide_t;
  typedef logic [BankWidth:0] bank_sum_t;

  wide_t     sum;
  wide_t     both_lengths;  // L + L_last
  wide_t     length_gap;  // L_last - L
  wide_t     sum_wrap;  // less L
  wide_t     sum_less_last;  // less L_last
  wide_t     sum_wrap_less_last;  // less L and L_last
  wide_t     sum_borrow;  // plus L less L_last
  wide_t     difference;
  logic      carry;
  logic      borrow;
  logic      reduce;
  bank_sum_t bank_sum;
  bank_sum_t last_bank;

  // Every offset candidate is one subtraction away from the raw sum, so the loop through a
  // generator's base register holds two carry chains. The length terms only change per job.
  assign both_lengths = wide_t'(win_len_i) + wide_t'(last_len_i);
  assign length_gap = wide_t'(last_len_i) - wide_t'(win_len_i);
  assign sum = wide_t'(a_i.offset) + wide_t'(b_i.offset);
  assign sum_wrap = sum - wide_t'(win_len_i);
  assign sum_less_last = sum - wide_t'(last_len_i);
  assign sum_wrap_less_last = sum - both_lengths;
  assign sum_borrow = sum - length_gap;

  assign carry = !sum_wrap[WideWidth-1];
  assign difference = carry ? sum_wrap_less_last : sum_less_last;
  assign borrow = difference[WideWidth-1];

  assign bank_sum = bank_sum_t'(a_i.bank) + bank_sum_t'(b_i.bank) + bank_sum_t'(carry);
  assign last_bank = bank_sum_t'(win_eff_i) - 1'b1;
  assign reduce = bank_sum > last_bank || (bank_sum == last_bank && !borrow);

  always_comb begin
    if (!reduce) begin
      sum_o.bank   = bank_t'(bank_sum);
      sum_o.offset = couple_t'(carry ? sum_wrap : sum);
    end else if (borrow) begin
      sum_o.bank   = bank_t'(bank_sum - last_bank - 1'b1);
      sum_o.offset = couple_t'(carry ? sum_less_last : sum_borrow);
    end else begin
      sum_o.bank   = bank_t'(bank_sum - last_bank);
      sum_o.offset = couple_t'(difference);
    end
  end

endmodule
