// Restoring divider that finds one quotient bit a cycle, most significant first.
module gr_seq_divider #(
  parameter  int unsigned DIVIDEND_WIDTH = 13,
  parameter  int unsigned DIVISOR_WIDTH  = 13,
  parameter  int unsigned QUOTIENT_WIDTH = 4,
  localparam int unsigned CountWidth     = $clog2(QUOTIENT_WIDTH + 1)
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      clear_i,
  input  logic                      start_i,
  input  logic [DIVIDEND_WIDTH-1:0] dividend_i,
  input  logic [ DIVISOR_WIDTH-1:0] divisor_i,
  output logic                      done_o,
  output logic [QUOTIENT_WIDTH-1:0] quotient_o,
  output logic [DIVIDEND_WIDTH-1:0] remainder_o
);

  // The shifted divisor must hold divisor << (QUOTIENT_WIDTH - 1).
  localparam int unsigned ShiftWidth = DIVISOR_WIDTH + QUOTIENT_WIDTH - 1;
  localparam int unsigned WorkWidth = (ShiftWidth > DIVIDEND_WIDTH) ? ShiftWidth : DIVIDEND_WIDTH;

  typedef logic [WorkWidth-1:0] work_t;
  typedef logic [CountWidth-1:0] count_t;

  logic                        busy_q;
  logic                        done_q;
  count_t                      count_q;
  work_t                       remainder_q;
  work_t                       divisor_q;
  logic   [QUOTIENT_WIDTH-1:0] quotient_q;
  logic                        fits;

  assign fits = remainder_q >= divisor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      count_q <= '0;
    end else if (clear_i) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      count_q <= '0;
    end else if (start_i) begin
      busy_q  <= 1'b1;
      done_q  <= 1'b0;
      count_q <= count_t'(QUOTIENT_WIDTH);
    end else begin
      done_q <= busy_q && count_q == count_t'(1);
      if (busy_q) begin
        busy_q  <= count_q != count_t'(1);
        count_q <= count_q - 1'b1;
      end
    end
  end

  // DATAPATH

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      remainder_q <= work_t'(dividend_i);
      divisor_q   <= work_t'(divisor_i) << (QUOTIENT_WIDTH - 1);
      quotient_q  <= '0;
    end else if (busy_q) begin
      if (fits) remainder_q <= remainder_q - divisor_q;
      if (count_q != count_t'(1)) divisor_q <= divisor_q >> 1;
      quotient_q <= {quotient_q[QUOTIENT_WIDTH-2:0], fits};
    end
  end
  assign done_o = done_q;
  assign quotient_o = quotient_q;
  assign remainder_o = remainder_q[DIVIDEND_WIDTH-1:0];

  // ASSERTIONS

`ifndef SYNTHESIS
  a_divisor_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> divisor_i != '0);

  a_quotient_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> (WorkWidth + 1)'(dividend_i) < ((WorkWidth + 1)'(divisor_i) << QUOTIENT_WIDTH));

  a_done_after_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> !busy_q);

  a_remainder_below_divisor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> remainder_q < divisor_q);
`endif

endmodule
