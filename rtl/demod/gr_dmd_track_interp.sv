// Cubic Lagrange interpolation of the symbol and mid-symbol points with the gain in the weights.
module gr_dmd_track_interp #(
  localparam int unsigned MuWidth    = 24,
  localparam int unsigned PointWidth = 16,
  localparam int unsigned WindowSize = 5
) (
  input  logic                                        clk_i,
  // first stage: timing fraction
  input  logic            [              MuWidth-1:0] mu_i,
  // second stage: gain
  input  logic            [gr_dmd_pkg::GainWidth-1:0] gain_i,
  // third stage: samples n - 2 .. n + 2
  input  gr_dmd_pkg::iq_t                             window_i  [WindowSize],
  // fifth stage: points
  output logic signed     [           PointWidth-1:0] symbol_i_o,
  output logic signed     [           PointWidth-1:0] symbol_q_o,
  output logic signed     [           PointWidth-1:0] mid_i_o,
  output logic signed     [           PointWidth-1:0] mid_q_o
);

  import gr_dmd_pkg::*;

  localparam int unsigned Taps = 4;
  localparam int unsigned WeightWidth = 16;
  localparam int unsigned ScaledWidth = 20;
  localparam int unsigned ProductWidth = SampleWidth + ScaledWidth;
  localparam int unsigned SumWidth = ProductWidth + 2;
  localparam int unsigned RowWidth = 8;
  localparam int unsigned RowShift = MuWidth - 7;  // 129 rows over one sample
  localparam int unsigned PointShift = 12;

  typedef logic signed [WeightWidth-1:0] weight_t;
  typedef logic signed [ScaledWidth-1:0] scaled_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [PointWidth-1:0] point_t;

  function automatic point_t round_point(sum_t value);
    sum_t rounded = (value + sum_t'(1 << (PointShift - 1))) >>> PointShift;
    if (rounded > sum_t'(2 ** (PointWidth - 1) - 1)) return point_t'(2 ** (PointWidth - 1) - 1);
    if (rounded < -sum_t'(2 ** (PointWidth - 1))) return point_t'(-(2 ** (PointWidth - 1)));
    return point_t'(rounded);
  endfunction

  // WEIGHTS

  logic    [RowWidth-1:0] row;
  weight_t                weight  [Taps];
  weight_t                weight_q[Taps];
  scaled_t                scaled_q[Taps];

  assign row = RowWidth'((25'(mu_i) + 25'(1 << (RowShift - 1))) >> RowShift);

  gr_dmd_track_weights u_weights (
    .row_i   (row),
    .weight_o(weight)
  );

  always_ff @(posedge clk_i) begin
    weight_q <= weight;
  end

  // GAIN SCALING

  typedef logic signed [WeightWidth+GainWidth:0] gain_product_t;

  gain_product_t gain_product[Taps];

  always_comb begin
    for (int unsigned tap = 0; tap < Taps; tap++) begin
      gain_product[tap] = weight_q[tap] * $signed({1'b0, gain_i});
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned tap = 0; tap < Taps; tap++) begin
      scaled_q[tap] <= scaled_t'((gain_product[tap] + gain_product_t'(1 << (GainFrac - 1))) >>>
                                 GainFrac);
    end
  end

  // PRODUCTS

  product_t symbol_i_q[Taps];
  product_t symbol_q_q[Taps];
  product_t mid_i_q   [Taps];
  product_t mid_q_q   [Taps];

  always_ff @(posedge clk_i) begin
    for (int unsigned tap = 0; tap < Taps; tap++) begin
      symbol_i_q[tap] <= window_i[tap+1].i * scaled_q[tap];
      symbol_q_q[tap] <= window_i[tap+1].q * scaled_q[tap];
      mid_i_q[tap]    <= window_i[tap].i * scaled_q[tap];
      mid_q_q[tap]    <= window_i[tap].q * scaled_q[tap];
    end
  end

  // SUMS

  function automatic sum_t tap_sum(product_t products[Taps]);
    sum_t total = '0;
    for (int unsigned tap = 0; tap < Taps; tap++) total += sum_t'(products[tap]);
    return total;
  endfunction

  always_ff @(posedge clk_i) begin
    symbol_i_o <= round_point(tap_sum(symbol_i_q));
    symbol_q_o <= round_point(tap_sum(symbol_q_q));
    mid_i_o    <= round_point(tap_sum(mid_i_q));
    mid_q_o    <= round_point(tap_sum(mid_q_q));
  end

endmodule
