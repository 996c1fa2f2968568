// Shared converter of couple positions below N into (bank, offset) form, one value at a time.
module gr_bo_convert
  import gr_ctc_pkg::*;
#(
  parameter  int unsigned ITEMS      = 4,
  localparam int unsigned IndexWidth = $clog2(ITEMS + 1)
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      clear_i,
  input  logic                      enable_i,        // L is known
  input  len_t                      win_len_i,
  input  logic     [     ITEMS-1:0] item_ready_i,    // value i is known, level
  input  len_t     [     ITEMS-1:0] item_i,          // held from ready to done
  output logic                      result_valid_o,  // one cycle a value
  output logic     [IndexWidth-1:0] result_index_o,
  output bo_addr_t                  result_o,
  output logic                      done_o           // every value converted, level
);

  // A position below N <= 16 L has a quotient below 16.
  localparam int unsigned QuotientWidth = BankWidth;

  typedef logic [IndexWidth-1:0] index_t;

  index_t                     index_q;
  logic                       running_q;
  logic                       start;
  logic                       divider_done;
  logic   [QuotientWidth-1:0] quotient;
  len_t                       remainder;
  len_t                       item;

  assign done_o = index_q == index_t'(ITEMS);
  assign item   = item_i[index_q];
  assign start  = enable_i && !done_o && !running_q && item_ready_i[index_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q   <= '0;
      running_q <= 1'b0;
    end else if (clear_i) begin
      index_q   <= '0;
      running_q <= 1'b0;
    end else if (start) begin
      running_q <= 1'b1;
    end else if (divider_done) begin
      running_q <= 1'b0;
      index_q   <= index_q + 1'b1;
    end
  end

  gr_seq_divider #(
    .DIVIDEND_WIDTH(LenWidth),
    .DIVISOR_WIDTH (LenWidth),
    .QUOTIENT_WIDTH(QuotientWidth)
  ) u_divider (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (clear_i),
    .start_i    (start),
    .dividend_i (item),
    .divisor_i  (win_len_i),
    .done_o     (divider_done),
    .quotient_o (quotient),
    .remainder_o(remainder)
  );

  assign result_valid_o = divider_done;
  assign result_index_o = index_q;
  assign result_o = '{bank: bank_t'(quotient), offset: couple_t'(remainder)};

  // ASSERTIONS

`ifndef SYNTHESIS
  logic converting;

  assign converting = running_q && !clear_i;

  a_done_while_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) divider_done |-> running_q);

  a_item_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) converting |-> $stable(item));

  a_length_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) converting |-> $stable(win_len_i));

  a_remainder_is_offset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid_o |-> remainder[LenWidth-1:CoupleWidth] == '0);

  a_offset_below_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid_o |-> len_t'(result_o.offset) < win_len_i);
`endif

endmodule
