// Gardner timing error detector and proportional-integral timing loop.
module gr_dmd_track_timing #(
  localparam int unsigned PointWidth = 16,
  localparam int unsigned MuWidth    = 24,
  localparam int unsigned IntWidth   = 16
) (
  input  logic                                         clk_i,
  // first stage: points of this and the previous symbol
  input  logic signed [                PointWidth-1:0] symbol_i_i,
  input  logic signed [                PointWidth-1:0] symbol_q_i,
  input  logic signed [                PointWidth-1:0] mid_i_i,
  input  logic signed [                PointWidth-1:0] mid_q_i,
  input  logic signed [                PointWidth-1:0] previous_i_i,
  input  logic signed [                PointWidth-1:0] previous_q_i,
  // second stage: loop shifts, no error on the first symbol
  input  logic                                         first_i,
  input  logic        [gr_dmd_pkg::LoopShiftWidth-1:0] kp_i,
  input  logic        [gr_dmd_pkg::LoopShiftWidth-1:0] ki_i,
  // third stage: loop state
  input  logic        [                   MuWidth-1:0] mu_i,
  input  logic signed [                  IntWidth-1:0] integrator_i,
  output logic        [                   MuWidth-1:0] mu_o,
  output logic signed [                  IntWidth-1:0] integrator_o,
  output logic signed [                           1:0] carry_o
);

  import gr_dmd_pkg::*;

  localparam int unsigned DiffWidth = PointWidth + 1;
  localparam int unsigned ProductWidth = PointWidth + DiffWidth;
  localparam int unsigned ErrorWidth = ProductWidth + 1;
  localparam int unsigned StepWidth = MuWidth;

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [ErrorWidth-1:0] error_t;
  typedef logic signed [StepWidth-1:0] step_t;
  typedef logic signed [IntWidth-1:0] integrator_t;

  // round(value / 2^shift), halves up, and the value itself for a shift of zero
  function automatic error_t round_shift(error_t value, logic [LoopShiftWidth-1:0] shift);
    logic signed [ErrorWidth:0] wide = {value[ErrorWidth-1], value};
    if (shift == '0) return value;
    return error_t'((wide + ((ErrorWidth + 1)'(1) <<< (shift - 1'b1))) >>> shift);
  endfunction

  // GARDNER PRODUCTS

  typedef logic signed [DiffWidth-1:0] diff_t;

  diff_t    diff_i;
  diff_t    diff_q;
  product_t product_i_q;
  product_t product_q_q;

  assign diff_i = diff_t'(previous_i_i) - diff_t'(symbol_i_i);
  assign diff_q = diff_t'(previous_q_i) - diff_t'(symbol_q_i);

  always_ff @(posedge clk_i) begin
    product_i_q <= mid_i_i * diff_i;
    product_q_q <= mid_q_i * diff_q;
  end

  // SCALED ERROR

  // The terms are clipped to a few bits beyond the sums they enter, which saturate anyway
  // whenever a term is that large, so the loop adders stay narrow.
  localparam int unsigned IntegralWidth = IntWidth + 2;
  localparam int unsigned ProportionalWidth = StepWidth + 2;

  typedef logic signed [IntegralWidth-1:0] integral_t;
  typedef logic signed [ProportionalWidth-1:0] proportional_t;

  error_t        error;
  error_t        proportional_full;
  error_t        integral_full;
  proportional_t proportional_q;
  integral_t     integral_q;

  assign error = first_i ? '0 : error_t'(product_i_q) + error_t'(product_q_q);
  assign proportional_full = round_shift(error, kp_i);
  assign integral_full = round_shift(error, ki_i);

  function automatic logic fits(error_t value, int unsigned width);
    error_t high = value >>> (width - 1);
    return high == '0 || high == '1;
  endfunction

  always_ff @(posedge clk_i) begin
    proportional_q <= fits(
        proportional_full, ProportionalWidth
    ) ? proportional_t'(proportional_full) : proportional_full[ErrorWidth-1] ? proportional_t
        '(-(2 ** (ProportionalWidth - 1))) : proportional_t'(2 ** (ProportionalWidth - 1) - 1);
    integral_q <= fits(
        integral_full, IntegralWidth
    ) ? integral_t'(integral_full) : integral_full[ErrorWidth-1] ?
        integral_t'(-(2 ** (IntegralWidth - 1))) : integral_t'(2 ** (IntegralWidth - 1) - 1);
  end

  // LOOP UPDATE

  typedef logic signed [IntegralWidth:0] integrator_sum_t;
  typedef logic signed [ProportionalWidth:0] step_sum_t;

  integrator_sum_t               integrator_sum;
  integrator_t                   integrator_next;
  step_sum_t                     step_sum;
  step_t                         step;
  logic signed     [MuWidth+1:0] position;

  // A sum saturates when its bits above the target width are not all copies of its sign.
  assign integrator_sum = integrator_sum_t'(integrator_i) + integrator_sum_t'(integral_q);
  assign integrator_next =
      (integrator_sum[IntegralWidth:IntWidth-1] == '0 ||
       integrator_sum[IntegralWidth:IntWidth-1] == '1) ? integrator_t'(integrator_sum) :
      integrator_sum[IntegralWidth] ? integrator_t'(-(2 ** (IntWidth - 1))) :
      integrator_t'(2 ** (IntWidth - 1) - 1);

  assign step_sum = step_sum_t'(integrator_next) + step_sum_t'(proportional_q);
  assign step =
      (step_sum[ProportionalWidth:StepWidth-1] == '0 ||
       step_sum[ProportionalWidth:StepWidth-1] == '1) ? step_t'(step_sum) :
      step_sum[ProportionalWidth] ? step_t'(-(2 ** (StepWidth - 1))) :
      step_t'(2 ** (StepWidth - 1) - 1);

  assign position = $signed({2'b00, mu_i}) + (MuWidth + 2)'(step);

  assign mu_o = position[MuWidth-1:0];
  assign integrator_o = integrator_next;
  assign carry_o = position[MuWidth+1:MuWidth];

endmodule
