// Timing fraction from the metrics around the peak, by a sequential shift-subtract divider.
module gr_dmd_acq_frac (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  logic                                      start_i,
  input  logic        [gr_dmd_pkg::MetricWidth-1:0] metric_i,
  input  logic        [gr_dmd_pkg::MetricWidth-1:0] left_i,
  input  logic        [gr_dmd_pkg::MetricWidth-1:0] right_i,
  output logic                                      done_o,
  output logic signed [    gr_dmd_pkg::FracWidth:0] offset_o,    // 2^-16 sample, -2^15 .. 2^15
  output logic        [  gr_dmd_pkg::FracWidth-1:0] magnitude_o  // |offset|
);

  import gr_dmd_pkg::*;

  localparam int unsigned QuotientBits = FracWidth - 1;  // below 2^15 when the divide runs
  localparam int unsigned DenWidth = MetricWidth + 3;
  localparam int unsigned RemWidth = DenWidth + 1;
  localparam int unsigned CountWidth = $clog2(QuotientBits + 1);

  typedef logic signed [DenWidth-1:0] den_t;
  typedef logic [RemWidth-1:0] rem_t;

  // OPERANDS

  den_t difference;
  den_t magnitude;
  den_t curvature;
  logic clamp;

  // Beyond the window's edges a neighbour can be higher than the peak, and the vertex of the
  // parabola then lies half a sample or more away, so the offset is clamped.
  always_comb begin
    difference = den_t'({1'b0, right_i}) - den_t'({1'b0, left_i});
    magnitude  = difference < 0 ? -difference : difference;
    curvature  = den_t'({1'b0, metric_i, 1'b0}) - den_t'({1'b0, left_i}) - den_t'({1'b0, right_i});
    clamp      = curvature <= magnitude;
  end

  // DIVIDER

  logic                    busy_q;
  logic                    done_q;
  logic [  CountWidth-1:0] count_q;
  logic                    negative_q;
  logic                    zero_q;
  logic                    clamp_q;
  den_t                    den_q;
  rem_t                    rem_q;
  logic [QuotientBits-1:0] quotient_q;
  logic                    quotient_bit;
  rem_t                    rem_next;

  // The first step compares 2 |n| with D, because |n| < D whenever the divide is used.
  assign quotient_bit = (rem_q << 1) >= rem_t'(den_q);
  assign rem_next     = quotient_bit ? (rem_q << 1) - rem_t'(den_q) : rem_q << 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      count_q <= '0;
    end else begin
      done_q <= busy_q && count_q == CountWidth'(1);
      if (start_i) begin
        busy_q  <= 1'b1;
        count_q <= CountWidth'(QuotientBits);
      end else if (busy_q) begin
        busy_q  <= count_q != CountWidth'(1);
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      negative_q <= difference < 0;
      zero_q     <= difference == '0;
      clamp_q    <= clamp;
      den_q      <= curvature;
      rem_q      <= rem_t'(magnitude);
    end else if (busy_q) begin
      rem_q      <= rem_next;
      quotient_q <= {quotient_q[QuotientBits-2:0], quotient_bit};
    end
  end

  logic [FracWidth-1:0] offset_magnitude;

  always_comb begin
    if (zero_q) begin
      offset_magnitude = '0;
    end else if (clamp_q) begin
      offset_magnitude = FracWidth'(1) << (FracWidth - 1);
    end else begin
      offset_magnitude = FracWidth'(quotient_q);
    end
  end

  assign done_o = done_q;
  assign magnitude_o = offset_magnitude;
  assign offset_o    = negative_q ? -(FracWidth + 1)'(offset_magnitude) :
      (FracWidth + 1)'(offset_magnitude);

  // ASSERTIONS

`ifndef SYNTHESIS
  a_remainder_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q && !clamp_q && !zero_q |-> rem_q < rem_t'(den_q));

  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q);
`endif

endmodule
