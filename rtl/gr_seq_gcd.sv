// Binary GCD engine that tells whether an odd value and a second value are coprime.
module gr_seq_gcd #(
  parameter  int unsigned ODD_WIDTH   = 12,
  parameter  int unsigned OTHER_WIDTH = 13,
  // Every step drops at least one bit from the pair, and one more cycle sees b = 0.
  localparam int unsigned MaxCycles   = ODD_WIDTH + OTHER_WIDTH + 1
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   clear_i,
  input  logic                   start_i,
  input  logic [  ODD_WIDTH-1:0] odd_i,
  input  logic [OTHER_WIDTH-1:0] other_i,
  output logic                   done_o,
  output logic                   coprime_o
);

  localparam int unsigned Width = (ODD_WIDTH > OTHER_WIDTH) ? ODD_WIDTH : OTHER_WIDTH;

  typedef logic [Width-1:0] value_t;

  logic   busy_q;
  logic   done_q;
  value_t odd_q;  // stays odd
  value_t other_q;
  value_t difference;
  logic   odd_larger;

  assign odd_larger = odd_q > other_q;
  assign difference = odd_larger ? odd_q - other_q : other_q - odd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else if (clear_i) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      done_q <= 1'b0;
    end else begin
      done_q <= busy_q && other_q == '0;
      if (other_q == '0) busy_q <= 1'b0;
    end
  end

  // DATAPATH

  // Both odd: the difference is even, so it is halved in the same step.
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      odd_q   <= value_t'(odd_i);
      other_q <= value_t'(other_i);
    end else if (busy_q && other_q != '0) begin
      if (!other_q[0]) begin
        other_q <= other_q >> 1;
      end else begin
        if (odd_larger) odd_q <= other_q;
        other_q <= difference >> 1;
      end
    end
  end
  assign done_o = done_q;
  assign coprime_o = odd_q == value_t'(1);

  // ASSERTIONS

`ifndef SYNTHESIS
  int unsigned cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycles_q <= 0;
    else if (start_i || clear_i) cycles_q <= 0;
    else if (busy_q) cycles_q <= cycles_q + 1;
  end

  a_start_odd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> odd_i[0]);

  a_stays_odd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> odd_q[0]);

  a_cycle_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cycles_q <= MaxCycles);
`endif

endmodule
