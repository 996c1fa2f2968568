// Amplitude and gain of a detected burst from its peak energy, by normalization and tables.
module gr_dmd_acq_amp (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic                                 start_i,
  input  logic [  gr_dmd_pkg::MetricWidth-1:0] energy_i,     // V
  input  logic [gr_dmd_pkg::SegmentsWidth-1:0] segments_i,
  output logic                                 done_o,
  output logic [     gr_dmd_pkg::AmpWidth-1:0] amplitude_o,
  output logic [    gr_dmd_pkg::GainWidth-1:0] gain_o
);

  import gr_dmd_pkg::*;

  localparam int unsigned IndexLow = 64;
  localparam int unsigned IndexHigh = 256;
  localparam int unsigned Entries = IndexHigh - IndexLow + 1;
  localparam int unsigned SqrWidth = 13;
  localparam int unsigned RsqWidth = 16;
  localparam int unsigned FactorWidth = 16;
  localparam int unsigned LengthWidth = $clog2(MetricWidth + 1);
  localparam int unsigned AmpProductWidth = SqrWidth + FactorWidth;
  localparam int unsigned GainProductWidth = RsqWidth + FactorWidth;
  localparam int AmpShift = 27;  // 2^8 sqrt(i) x 2^16 / sqrt(G) x 2^3 for A = sqrt(V / G) / 8
  localparam int GainShift = 9;  // 2^18 / sqrt(i) x 2^14 sqrt(G) against 2^23

  typedef logic [8:0] index_t;  // 64 .. 256
  typedef logic signed [4:0] half_t;  // e / 2, -3 .. 12
  typedef logic [Entries-1:0][SqrWidth-1:0] sqr_table_t;
  typedef logic [Entries-1:0][RsqWidth-1:0] rsq_table_t;
  typedef logic [FactorWidth-1:0] factor_t;

  // TABLES

  function automatic longint unsigned isqrt(longint unsigned value);
    longint unsigned root;
    longint unsigned trial;
    root = 0;
    for (int bit_index = 31; bit_index >= 0; bit_index--) begin
      trial = root | (64'd1 << bit_index);
      if (trial * trial <= value) root = trial;
    end
    return root;
  endfunction

  // round(256 sqrt(i))
  function automatic sqr_table_t sqr_table();
    sqr_table_t table_value;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      longint unsigned index;
      index = longint'(entry) + longint'(IndexLow);
      table_value[entry] = SqrWidth'((isqrt(index << 18) + 1) >> 1);
    end
    return table_value;
  endfunction

  // round(2^18 / sqrt(i))
  function automatic rsq_table_t rsq_table();
    rsq_table_t table_value;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      longint unsigned index;
      index = longint'(entry) + longint'(IndexLow);
      table_value[entry] = RsqWidth'((isqrt((64'd1 << 38) / index) + 1) >> 1);
    end
    return table_value;
  endfunction

  localparam sqr_table_t SqrTable = sqr_table();
  localparam rsq_table_t RsqTable = rsq_table();

  // round(2^16 / sqrt(G)) and round(2^14 sqrt(G)) for G = 2 .. 8
  function automatic factor_t amp_factor(logic [SegmentsWidth-1:0] segments);
    case (segments)
      4'd2: return 16'd46341;
      4'd3: return 16'd37837;
      4'd4: return 16'd32768;
      4'd5: return 16'd29309;
      4'd6: return 16'd26755;
      4'd7: return 16'd24770;
      default: return 16'd23170;
    endcase
  endfunction

  function automatic factor_t gain_factor(logic [SegmentsWidth-1:0] segments);
    case (segments)
      4'd2: return 16'd23170;
      4'd3: return 16'd28378;
      4'd4: return 16'd32768;
      4'd5: return 16'd36636;
      4'd6: return 16'd40132;
      4'd7: return 16'd43348;
      default: return 16'd46341;
    endcase
  endfunction

  // NORMALIZATION

  // Rounded to 9 bits, or shifted up exactly when the energy is short
  function automatic index_t mantissa(logic [MetricWidth-1:0] energy, logic signed [6:0] exponent);
    // The normalized value is at most 256, so its upper bits are zero.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [MetricWidth:0] wide;
    /* verilator lint_on UNUSEDSIGNAL */
    if (exponent > 0) begin
      wide = ((MetricWidth + 1)'(energy) + ((MetricWidth + 1)'(1) << (exponent - 1))) >> exponent;
    end else begin
      wide = (MetricWidth + 1)'(energy) << (-exponent);
    end
    return index_t'(wide);
  endfunction

  logic [LengthWidth-1:0] length;
  logic signed [6:0] exponent;
  index_t index;

  always_comb begin
    length = '0;
    for (int unsigned bit_index = 0; bit_index < MetricWidth; bit_index++) begin
      if (energy_i[bit_index]) length = LengthWidth'(bit_index + 1);
    end
    exponent = length[0] ? 7'(length) - 7'sd7 : 7'(length) - 7'sd8;
    index = mantissa(energy_i, exponent);
  end

  // PIPELINE

  logic [2:0] stage_q;
  index_t index_q;
  half_t half_q;
  half_t product_half_q;
  logic [SegmentsWidth-1:0] segments_q;
  logic [AmpProductWidth-1:0] amp_product_q;
  logic [GainProductWidth-1:0] gain_product_q;
  logic [AmpWidth-1:0] amplitude_q;
  logic [GainWidth-1:0] gain_q;

  logic [AmpProductWidth:0] amp_rounded;
  logic [GainProductWidth:0] gain_rounded;
  logic [GainProductWidth:0] gain_shifted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[1:0], start_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      index_q    <= index;
      half_q     <= half_t'(exponent >>> 1);
      segments_q <= segments_i;
    end
    if (stage_q[0]) begin
      amp_product_q  <= AmpProductWidth'(SqrTable[index_q-index_t'(IndexLow)]) *
          AmpProductWidth'(amp_factor(
          segments_q
      ));
      gain_product_q <= GainProductWidth'(RsqTable[index_q-index_t'(IndexLow)]) *
          GainProductWidth'(gain_factor(
          segments_q
      ));
      product_half_q <= half_q;
    end
    if (stage_q[1]) begin
      amplitude_q <= AmpWidth'(amp_rounded >> (AmpShift - int'(product_half_q)));
      gain_q      <= (gain_shifted > (GainProductWidth + 1)'(16'hFFFF)) ? 16'hFFFF :
          GainWidth'(gain_shifted);
    end
  end

  always_comb begin
    amp_rounded  = (AmpProductWidth + 1)'(amp_product_q) +
        ((AmpProductWidth + 1)'(1) << (AmpShift - 1 - int'(product_half_q)));
    gain_rounded = (GainProductWidth + 1)'(gain_product_q) +
        ((GainProductWidth + 1)'(1) << (GainShift - 1 + int'(product_half_q)));
    gain_shifted = gain_rounded >> (GainShift + int'(product_half_q));
  end

  assign done_o      = stage_q[2];
  assign amplitude_o = amplitude_q;
  assign gain_o      = gain_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_index_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_q[0] |-> index_q >= index_t'(IndexLow) && index_q <= index_t'(IndexHigh));

  a_energy_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> energy_i != '0);
`endif

endmodule
