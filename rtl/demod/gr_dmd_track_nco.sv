// Carrier NCO: cosine and sine of the nearest of 1,024 phases from a quarter-wave table.
module gr_dmd_track_nco #(
  localparam int unsigned PhaseBits = 24,
  localparam int unsigned TrigWidth = 14
) (
  input  logic                        clk_i,
  input  logic        [PhaseBits-1:0] phase_i,
  output logic signed [TrigWidth-1:0] cosine_o,
  output logic signed [TrigWidth-1:0] sine_o
);

  localparam int unsigned IndexWidth = 10;
  localparam int unsigned IndexShift = PhaseBits - IndexWidth;
  localparam int unsigned QuarterWidth = 9;  // 0 .. 256
  localparam int unsigned TableWidth = 13;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [QuarterWidth-1:0] quarter_t;
  typedef logic signed [TrigWidth-1:0] trig_t;

  index_t                    sine_index;
  index_t                    cosine_index;
  quarter_t                  sine_fold;
  quarter_t                  cosine_fold;
  logic     [TableWidth-1:0] sine_entry;
  logic     [TableWidth-1:0] cosine_entry;

  // INDEX

  assign sine_index   = index_t'((phase_i + PhaseBits'(1 << (IndexShift - 1))) >> IndexShift);
  assign cosine_index = sine_index + index_t'(256);

  // Odd quadrants read the table backwards.
  function automatic quarter_t fold(logic [IndexWidth-2:0] index);
    return index[8] ? quarter_t'(256) - quarter_t'(index[7:0]) : quarter_t'(index[7:0]);
  endfunction

  assign sine_fold   = fold(sine_index[IndexWidth-2:0]);
  assign cosine_fold = fold(cosine_index[IndexWidth-2:0]);

  // TABLES

  gr_dmd_track_sine u_sine (
    .index_i(sine_fold),
    .sine_o (sine_entry)
  );

  gr_dmd_track_sine u_cosine (
    .index_i(cosine_fold),
    .sine_o (cosine_entry)
  );

  // SIGN

  always_ff @(posedge clk_i) begin
    sine_o   <= sine_index[9] ? -trig_t'(sine_entry) : trig_t'(sine_entry);
    cosine_o <= cosine_index[9] ? -trig_t'(cosine_entry) : trig_t'(cosine_entry);
  end

endmodule
