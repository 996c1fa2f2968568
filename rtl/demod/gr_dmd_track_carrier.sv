// Carrier derotation, symbol decision and second-order phase loop.
module gr_dmd_track_carrier #(
  localparam int unsigned PointWidth = 16,
  localparam int unsigned TrigWidth  = 14,
  localparam int unsigned PhaseBits  = 24,
  localparam int unsigned LimitWidth = 8,
  localparam int unsigned SlopeWidth = 3
) (
  input  logic                                                     clk_i,
  // first stage: symbol point and NCO
  input  logic signed             [                PointWidth-1:0] point_i_i,
  input  logic signed             [                PointWidth-1:0] point_q_i,
  input  logic signed             [                 TrigWidth-1:0] cosine_i,
  input  logic signed             [                 TrigWidth-1:0] sine_i,
  // second stage: slope of the soft QPSK reference
  input  logic                    [                SlopeWidth-1:0] soft_i,
  // third stage: derotated symbol, its reference point, the limit and the loop shifts
  input  logic                    [                          13:0] count_i,
  input  logic                    [gr_dmd_pkg::LoopShiftWidth-1:0] kp_i,
  input  logic                    [gr_dmd_pkg::LoopShiftWidth-1:0] ki_i,
  output gr_dmd_pkg::symbol_iq_t                                   symbol_o,
  input  logic                                                     known_i,
  input  logic                    [                           1:0] known_signs_i,
  input  gr_dmd_pkg::modulation_e                                  modulation_i,
  input  logic                    [                LimitWidth-1:0] limit_i,
  // fourth stage: loop state
  input  logic                    [                 PhaseBits-1:0] phase_i,
  input  logic signed             [                 PhaseBits-1:0] freq_i,
  output logic                    [                 PhaseBits-1:0] phase_o,
  output logic signed             [                 PhaseBits-1:0] freq_o
);

  import gr_dmd_pkg::*;

  localparam int unsigned RotProductWidth = PointWidth + TrigWidth;
  localparam int unsigned RotSumWidth = RotProductWidth + 1;
  localparam int unsigned RotShift = 14;
  localparam int unsigned RefWidth = 10;
  localparam int unsigned RefProductWidth = SymbolWidth + RefWidth;
  localparam int unsigned ErrorWidth = RefProductWidth + 1;
  localparam int unsigned ErrorGain = 8;  // the error enters the loop times 2^8
  localparam int unsigned ScaledWidth = ErrorWidth + ErrorGain + 1;
  localparam int unsigned SlopeProductWidth = SymbolWidth + SlopeWidth + 1;
  localparam int unsigned LimitShift = 8;  // the limit counts in steps of 256

  typedef logic signed [RotProductWidth-1:0] rot_product_t;
  typedef logic signed [RotSumWidth-1:0] rot_sum_t;
  typedef logic signed [SymbolWidth-1:0] rail_t;
  typedef logic signed [RefWidth-1:0] ref_t;
  typedef logic signed [RefProductWidth-1:0] ref_product_t;
  typedef logic signed [ErrorWidth-1:0] error_t;
  typedef logic signed [ScaledWidth-1:0] scaled_t;
  typedef logic signed [PhaseBits-1:0] freq_t;
  typedef logic [SymbolWidth-1:0] magnitude_t;  // unsigned, so that 2,048 fits
  typedef logic signed [SlopeProductWidth-1:0] slope_product_t;
  typedef logic [SlopeWidth-1:0] slope_t;

  localparam ref_t QpskLevel = ref_t'(256);
  localparam ref_t PskNear = ref_t'(334);
  localparam ref_t PskFar = ref_t'(139);
  localparam ref_t QamOuter = ref_t'(342);
  localparam ref_t QamInner = ref_t'(114);
  localparam magnitude_t QamBoundary = magnitude_t'(228);

  function automatic rail_t round_rail(rot_sum_t value);
    rot_sum_t rounded = (value + rot_sum_t'(1 << (RotShift - 1))) >>> RotShift;
    if (rounded > rot_sum_t'(2 ** (SymbolWidth - 1) - 1))
      return rail_t'(2 ** (SymbolWidth - 1) - 1);
    if (rounded < -rot_sum_t'(2 ** (SymbolWidth - 1))) return rail_t'(-(2 ** (SymbolWidth - 1)));
    return rail_t'(rounded);
  endfunction

  function automatic ref_t soft_rail(rail_t value, slope_t slope);
    slope_product_t product = slope_product_t'(value) * slope_product_t'(slope);
    slope_product_t half = (product + slope_product_t'(1)) >>> 1;
    if (half > slope_product_t'(QpskLevel)) return QpskLevel;
    if (half < -slope_product_t'(QpskLevel)) return -QpskLevel;
    return ref_t'(half);
  endfunction


  // DEROTATION

  rot_product_t i_cos_q;
  rot_product_t q_sin_q;
  rot_product_t q_cos_q;
  rot_product_t i_sin_q;

  always_ff @(posedge clk_i) begin
    i_cos_q <= point_i_i * cosine_i;
    q_sin_q <= point_q_i * sine_i;
    q_cos_q <= point_q_i * cosine_i;
    i_sin_q <= point_i_i * sine_i;
  end

  rail_t rail_i;
  rail_t rail_q;

  assign rail_i = round_rail(rot_sum_t'(i_cos_q) + rot_sum_t'(q_sin_q));
  assign rail_q = round_rail(rot_sum_t'(q_cos_q) - rot_sum_t'(i_sin_q));

  always_ff @(posedge clk_i) begin
    symbol_o.i <= rail_i;
    symbol_o.q <= rail_q;
  end

  // SOFT QPSK REFERENCE

  // Taken from the rail before its register, which keeps the multiply out of the stage of
  // the decision and the error products.
  ref_t soft_i_q;
  ref_t soft_q_q;

  always_ff @(posedge clk_i) begin
    soft_i_q <= soft_rail(rail_i, soft_i);
    soft_q_q <= soft_rail(rail_q, soft_i);
  end

  // REFERENCE POINT

  ref_t       ref_i;
  ref_t       ref_q;
  magnitude_t magnitude_i;
  magnitude_t magnitude_q;
  ref_t       level_i;
  ref_t       level_q;

  assign magnitude_i = symbol_o.i[SymbolWidth-1] ? magnitude_t'(-symbol_o.i) : magnitude_t'(symbol_o.i);
  assign magnitude_q = symbol_o.q[SymbolWidth-1] ? magnitude_t'(-symbol_o.q) : magnitude_t'(symbol_o.q);

  always_comb begin
    if (known_i) begin
      level_i = QpskLevel;
      level_q = QpskLevel;
    end else begin
      unique case (modulation_i)
        Mod8psk: begin
          level_i = (magnitude_i >= magnitude_q) ? PskNear : PskFar;
          level_q = (magnitude_i >= magnitude_q) ? PskFar : PskNear;
        end
        Mod16qam: begin
          level_i = (magnitude_i >= QamBoundary) ? QamOuter : QamInner;
          level_q = (magnitude_q >= QamBoundary) ? QamOuter : QamInner;
        end
        default: begin
          level_i = QpskLevel;
          level_q = QpskLevel;
        end
      endcase
    end
  end

  // A known symbol takes its signs from the preamble, a decision from the symbol.
  ref_t decision_i;
  ref_t decision_q;
  logic soft_select;

  assign decision_i = (known_i ? known_signs_i[0] : symbol_o.i[SymbolWidth-1]) ? -level_i : level_i;
  assign decision_q = (known_i ? known_signs_i[1] : symbol_o.q[SymbolWidth-1]) ? -level_q : level_q;
  assign soft_select = !known_i && modulation_i == ModQpsk && soft_i != '0;
  assign ref_i = soft_select ? soft_i_q : decision_i;
  assign ref_q = soft_select ? soft_q_q : decision_q;

  // PHASE ERROR

  ref_product_t q_ref_i_q;
  ref_product_t i_ref_q_q;

  always_ff @(posedge clk_i) begin
    q_ref_i_q <= symbol_o.q * ref_i;
    i_ref_q_q <= symbol_o.i * ref_q;
  end

  // 8PSK ERROR LIMIT

  logic   limit_enable_q;
  error_t limit_q;

  always_ff @(posedge clk_i) begin
    limit_enable_q <= !known_i && modulation_i == Mod8psk && limit_i != '0;
    limit_q <= error_t'(limit_i) <<< LimitShift;
  end

  // LOOP SHIFTS

  // The loop starts wide and narrows as the symbol number k grows, by one step of the
  // proportional shift and two of the integral shift each time k + 1 doubles, down to the
  // register values. A fixed wide loop would slip on 8PSK and 16QAM decisions, and a fixed
  // narrow one would not pull in the acquisition's frequency error over the preamble.
  typedef logic [LoopShiftWidth-1:0] shift_t;

  localparam int unsigned CountWidth = 14;
  localparam int unsigned NextWidth = CountWidth + 1;
  localparam shift_t KpFloor = shift_t'(6);
  localparam shift_t KiFloor = shift_t'(11);

  logic   [NextWidth-1:0] count_next;
  shift_t                 level;
  shift_t                 kp_step;
  shift_t                 ki_step;
  shift_t                 kp_limit;
  shift_t                 ki_limit;
  shift_t                 kp_q;
  shift_t                 ki_q;

  assign count_next = NextWidth'(count_i) + 1'b1;

  always_comb begin
    level = '0;
    for (int unsigned index = 0; index < NextWidth; index++) begin
      if (count_next[index]) level = shift_t'(index);
    end
  end

  assign kp_step  = level + shift_t'(2);
  assign ki_step  = (level << 1) + shift_t'(1);
  assign kp_limit = (kp_step > KpFloor) ? kp_step : KpFloor;
  assign ki_limit = (ki_step > KiFloor) ? ki_step : KiFloor;

  // round(error x 2^8 / 2^shift) is a left shift up to a shift of 8, and otherwise the
  // error plus half the weight it drops, shifted right. The constant joins the error's own
  // subtraction, which keeps one adder off the loop's path.
  localparam int unsigned RoundedWidth = ErrorWidth + 1;

  typedef logic signed [RoundedWidth-1:0] rounded_t;

  function automatic rounded_t round_constant(shift_t shift);
    if (shift <= shift_t'(ErrorGain)) return '0;
    return rounded_t'(1) <<< (shift - shift_t'(ErrorGain + 1));
  endfunction

  shift_t   kp_next;
  shift_t   ki_next;
  rounded_t kp_round_q;
  rounded_t ki_round_q;

  assign kp_next = (kp_i < kp_limit) ? kp_i : kp_limit;
  assign ki_next = (ki_i < ki_limit) ? ki_i : ki_limit;

  always_ff @(posedge clk_i) begin
    kp_q <= kp_next;
    ki_q <= ki_next;
    kp_round_q <= round_constant(kp_next);
    ki_round_q <= round_constant(ki_next);
  end

  // LOOP UPDATE

  typedef logic signed [ScaledWidth:0] freq_sum_t;
  typedef logic [PhaseBits-1:0] phase_t;

  localparam freq_t FreqHigh = freq_t'(2 ** (PhaseBits - 1) - 1);
  localparam freq_t FreqLow = freq_t'(-(2 ** (PhaseBits - 1)));

  function automatic scaled_t loop_term(error_t value, rounded_t rounded, shift_t shift);
    if (shift > shift_t'(ErrorGain)) return scaled_t'(rounded) >>> (shift - shift_t'(ErrorGain));
    return scaled_t'(value) <<< (shift_t'(ErrorGain) - shift);
  endfunction

  error_t    error;
  rounded_t  rounded_p;
  rounded_t  rounded_i;
  rounded_t  above_limit;
  rounded_t  below_limit;
  logic      limit_high;
  logic      limit_low;
  scaled_t   integral;
  scaled_t   proportional;
  freq_sum_t freq_sum;
  freq_sum_t freq_high_bits;
  logic      freq_saturated;
  phase_t    phase_free;
  phase_t    phase_high;
  phase_t    phase_low;

  // The limit is compared against the products directly, in parallel with the error's own
  // subtraction, so it adds only a select ahead of the shifts.
  assign above_limit = rounded_t'(i_ref_q_q) + rounded_t'(limit_q) - rounded_t'(q_ref_i_q);
  assign below_limit = rounded_t'(q_ref_i_q) + rounded_t'(limit_q) - rounded_t'(i_ref_q_q);
  assign limit_high  = limit_enable_q && above_limit[RoundedWidth-1];
  assign limit_low   = limit_enable_q && below_limit[RoundedWidth-1];

  always_comb begin
    if (limit_high) begin
      error = limit_q;
      rounded_p = rounded_t'(limit_q) + kp_round_q;
      rounded_i = rounded_t'(limit_q) + ki_round_q;
    end else if (limit_low) begin
      error = -limit_q;
      rounded_p = kp_round_q - rounded_t'(limit_q);
      rounded_i = ki_round_q - rounded_t'(limit_q);
    end else begin
      error = error_t'(q_ref_i_q) - error_t'(i_ref_q_q);
      rounded_p = rounded_t'(q_ref_i_q) - rounded_t'(i_ref_q_q) + kp_round_q;
      rounded_i = rounded_t'(q_ref_i_q) - rounded_t'(i_ref_q_q) + ki_round_q;
    end
  end

  assign integral = loop_term(error, rounded_i, ki_q);
  assign proportional = loop_term(error, rounded_p, kp_q);

  // The phase adds the frequency before its saturation and both saturated values in
  // parallel, and the rare saturation only selects, so no adder waits for another.
  assign freq_sum = freq_sum_t'(freq_i) + freq_sum_t'(integral);
  assign freq_high_bits = freq_sum >>> (PhaseBits - 1);
  assign freq_saturated = !(freq_high_bits == '0 || freq_high_bits == '1);
  assign phase_free = phase_i + phase_t'(freq_i) + phase_t'(integral) + phase_t'(proportional);
  assign phase_high = phase_i + phase_t'(FreqHigh) + phase_t'(proportional);
  assign phase_low = phase_i + phase_t'(FreqLow) + phase_t'(proportional);

  logic unused_terms;

  // Only the low bits of the proportional term reach the phase, which wraps.
  assign unused_terms = ^proportional[ScaledWidth-1:PhaseBits];

  always_comb begin
    if (!freq_saturated) begin
      freq_o  = freq_t'(freq_sum);
      phase_o = phase_free;
    end else if (freq_sum[ScaledWidth]) begin
      freq_o  = FreqLow;
      phase_o = phase_low;
    end else begin
      freq_o  = FreqHigh;
      phase_o = phase_high;
    end
  end

endmodule
