// Max-log soft values of one symbol a cycle for QPSK, 8PSK and 16QAM, scaled and saturated.
module gr_dmd_demap_llr #(
  parameter type symbol_t = gr_dmd_pkg::symbol_t,
  localparam int unsigned Bits = 4  // coded bits of the largest constellation
) (
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  input  logic                                          in_valid_i,
  input  symbol_t                                       in_sym_i,
  output logic                                          out_valid_o,
  output symbol_t                                       out_sym_o,
  output logic    [Bits-1:0][gr_dmd_pkg::SoftWidth-1:0] out_soft_o
);

  import gr_dmd_pkg::*;

  // Constellation coordinates at the scale of the symbol
  localparam int PskOuter = 334;
  localparam int PskInner = 139;
  localparam int QamInner = 114;
  localparam int QamInnerEnergy = QamInner * QamInner;
  localparam int QamOuterEnergy = 9 * QamInnerEnergy;  // outer level is 3 x 114 = 342
  localparam int QpskShift = 10;  // D = -1024 y

  localparam int unsigned PskWidth = SymbolWidth + 10;
  localparam int unsigned QamWidth = SymbolWidth + 8;
  localparam int unsigned DistanceWidth = 24;
  localparam int unsigned DiffWidth = 26;
  localparam int unsigned ScaledWidth = DiffWidth + ScaleWidth + 1;
  localparam int unsigned RoundShift = 16;
  localparam int unsigned Rails = 2;

  typedef logic signed [SymbolWidth-1:0] rail_t;
  typedef logic signed [PskWidth-1:0] psk_t;
  typedef logic signed [QamWidth-1:0] qam_t;
  typedef logic signed [DistanceWidth-1:0] distance_t;
  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic signed [ScaledWidth-1:0] scaled_t;
  typedef logic signed [SoftWidth-1:0] soft_t;

  function automatic distance_t max2(distance_t a, distance_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic distance_t min2(distance_t a, distance_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic distance_t max4(distance_t a, distance_t b, distance_t c, distance_t d);
    return max2(max2(a, b), max2(c, d));
  endfunction

  // v = sat_8(round(D x a / 2^16))
  function automatic soft_t round_saturate(scaled_t scaled);
    scaled_t rounded;
    rounded = (scaled + scaled_t'(2 ** (RoundShift - 1))) >>> RoundShift;
    if (rounded > scaled_t'(2 ** (SoftWidth - 1) - 1)) return soft_t'(2 ** (SoftWidth - 1) - 1);
    if (rounded < -scaled_t'(2 ** (SoftWidth - 1))) return soft_t'(-(2 ** (SoftWidth - 1)));
    return soft_t'(rounded);
  endfunction

  // INPUT

  logic    valid1_q;
  symbol_t sym1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) sym1_q <= in_sym_i;
  end

  // CONSTANT PRODUCTS

  logic    valid2_q;
  symbol_t sym2_q;
  psk_t    outer2_q [Rails];  // 334 y
  psk_t    inner2_q [Rails];  // 139 y
  qam_t    qam2_q   [Rails];  // 114 y
  rail_t   rail1    [Rails];

  assign rail1[0] = sym1_q.symbol.i;
  assign rail1[1] = sym1_q.symbol.q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      sym2_q <= sym1_q;
      for (int unsigned rail = 0; rail < Rails; rail++) begin
        outer2_q[rail] <= psk_t'(rail1[rail]) * psk_t'(PskOuter);
        inner2_q[rail] <= psk_t'(rail1[rail]) * psk_t'(PskInner);
        qam2_q[rail]   <= qam_t'(rail1[rail]) * qam_t'(QamInner);
      end
    end
  end

  // METRICS

  // Every point of a constellation has the same energy except in 16QAM, so 8PSK compares
  // correlations and 16QAM compares s^2 - 2 y s along each rail. |y|^2 cancels in D either way.
  logic valid3_q;
  symbol_t sym3_q;
  distance_t psk3_q[4];  // correlations with the points of positions 0 .. 3
  distance_t qam3_q[Rails][4];  // +114, +342, -114, -342

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      sym3_q <= sym2_q;
      psk3_q[0] <= distance_t'(outer2_q[0]) + distance_t'(inner2_q[1]);
      psk3_q[1] <= distance_t'(inner2_q[0]) + distance_t'(outer2_q[1]);
      psk3_q[2] <= distance_t'(outer2_q[1]) - distance_t'(inner2_q[0]);
      psk3_q[3] <= distance_t'(inner2_q[1]) - distance_t'(outer2_q[0]);
      for (int unsigned rail = 0; rail < Rails; rail++) begin
        distance_t twice;
        twice = distance_t'(qam2_q[rail]) <<< 1;
        qam3_q[rail][0] <= distance_t'(QamInnerEnergy) - twice;
        qam3_q[rail][1] <= distance_t'(QamOuterEnergy) - distance_t'(3) * twice;
        qam3_q[rail][2] <= distance_t'(QamInnerEnergy) + twice;
        qam3_q[rail][3] <= distance_t'(QamOuterEnergy) + distance_t'(3) * twice;
      end
    end
  end

  // NEAREST POINTS

  // D of bit b is first_b - second_b. For 8PSK the points of positions 4 .. 7 are the negated
  // points of positions 0 .. 3, and the labels follow k XOR (k >> 1).
  logic      valid4_q;
  symbol_t   sym4_q;
  distance_t first4_q [Bits];
  distance_t second4_q[Bits];
  distance_t psk_one  [   3];
  distance_t psk_zero [   3];
  distance_t qam_zero [Bits];
  distance_t qam_one  [Bits];

  always_comb begin
    psk_zero[0] = max4(psk3_q[0], psk3_q[1], psk3_q[2], psk3_q[3]);
    psk_one[0]  = max4(-psk3_q[0], -psk3_q[1], -psk3_q[2], -psk3_q[3]);
    psk_zero[1] = max4(psk3_q[0], psk3_q[1], -psk3_q[2], -psk3_q[3]);
    psk_one[1]  = max4(psk3_q[2], psk3_q[3], -psk3_q[0], -psk3_q[1]);
    psk_zero[2] = max4(psk3_q[0], psk3_q[3], -psk3_q[0], -psk3_q[3]);
    psk_one[2]  = max4(psk3_q[1], psk3_q[2], -psk3_q[1], -psk3_q[2]);
    for (int unsigned rail = 0; rail < Rails; rail++) begin
      // sign bit b0 (I) or b1 (Q), then outer bit b2 (I) or b3 (Q)
      qam_zero[rail]   = min2(qam3_q[rail][0], qam3_q[rail][1]);
      qam_one[rail]    = min2(qam3_q[rail][2], qam3_q[rail][3]);
      qam_zero[rail+2] = min2(qam3_q[rail][0], qam3_q[rail][2]);
      qam_one[rail+2]  = min2(qam3_q[rail][1], qam3_q[rail][3]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid4_q <= 1'b0;
    end else begin
      valid4_q <= valid3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid3_q) begin
      sym4_q <= sym3_q;
      unique case (sym3_q.modulation)
        Mod8psk: begin
          for (int unsigned bit_index = 0; bit_index < 3; bit_index++) begin
            first4_q[bit_index]  <= psk_one[bit_index] <<< 1;
            second4_q[bit_index] <= psk_zero[bit_index] <<< 1;
          end
          first4_q[3]  <= '0;
          second4_q[3] <= '0;
        end
        Mod16qam: begin
          for (int unsigned bit_index = 0; bit_index < Bits; bit_index++) begin
            first4_q[bit_index]  <= qam_zero[bit_index];
            second4_q[bit_index] <= qam_one[bit_index];
          end
        end
        default: begin
          first4_q[0] <= -(distance_t'(sym3_q.symbol.i) <<< QpskShift);
          first4_q[1] <= -(distance_t'(sym3_q.symbol.q) <<< QpskShift);
          first4_q[2] <= '0;
          first4_q[3] <= '0;
          for (int unsigned bit_index = 0; bit_index < Bits; bit_index++) begin
            second4_q[bit_index] <= '0;
          end
        end
      endcase
    end
  end

  // SCALE

  logic    valid5_q;
  symbol_t sym5_q;
  scaled_t scaled5_q  [Bits];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid5_q <= 1'b0;
    end else begin
      valid5_q <= valid4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid4_q) begin
      sym5_q <= sym4_q;
      for (int unsigned bit_index = 0; bit_index < Bits; bit_index++) begin
        diff_t difference;
        difference = diff_t'(first4_q[bit_index]) - diff_t'(second4_q[bit_index]);
        scaled5_q[bit_index] <= scaled_t'(difference) * scaled_t'($signed(
            {1'b0, sym4_q.llr_scale}
        ));
      end
    end
  end

  // ROUND AND SATURATE

  logic                              valid6_q;
  symbol_t                           sym6_q;
  logic    [Bits-1:0][SoftWidth-1:0] soft6_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid6_q <= 1'b0;
    end else begin
      valid6_q <= valid5_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid5_q) begin
      sym6_q <= sym5_q;
      for (int unsigned bit_index = 0; bit_index < Bits; bit_index++) begin
        soft6_q[bit_index] <= round_saturate(scaled5_q[bit_index]);
      end
    end
  end

  assign out_valid_o = valid6_q;
  assign out_sym_o   = sym6_q;
  assign out_soft_o  = soft6_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##6 out_valid_o);

  a_modulation_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid3_q && sym3_q.kind != SymEnd |-> sym3_q.modulation inside {ModQpsk, Mod8psk, Mod16qam});
`endif

endmodule
