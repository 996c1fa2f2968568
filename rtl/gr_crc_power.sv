// Power of x modulo the CRC generator by square and multiply, one exponent bit a cycle.
module gr_crc_power
  import gr_ctc_pkg::*;
#(
  parameter  int unsigned EXPONENT_WIDTH = 14,
  localparam int unsigned CountWidth     = $clog2(EXPONENT_WIDTH + 1)
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      clear_i,
  input  logic                      start_i,
  input  logic [EXPONENT_WIDTH-1:0] exponent_i,
  input  logic [               1:0] crc_mode_i,  // held while busy
  output logic                      done_o,
  output logic [      CrcWidth-1:0] power_o      // zero without a CRC
);

  typedef logic [CrcWidth-1:0] poly_t;
  typedef poly_t [CrcWidth-1:0] rows_t;
  typedef logic [CountWidth-1:0] count_t;

  localparam poly_t Generator16 = 32'h0000_1021;
  localparam poly_t Generator32 = 32'h04C1_1DB7;

  // Multiplication by x modulo a generator of the given degree
  function automatic poly_t times_x(poly_t value, poly_t generator, int unsigned degree);
    poly_t mask;
    poly_t shifted;
    mask = (degree >= CrcWidth) ? '1 : (poly_t'(1) << degree) - poly_t'(1);
    shifted = (value << 1) & mask;
    return value[degree-1] ? shifted ^ generator : shifted;
  endfunction

  // Row k of the squaring map: bit i is set when x^(2i) mod G has term x^k
  function automatic rows_t square_rows(poly_t generator, int unsigned degree);
    rows_t rows;
    poly_t power;
    rows  = '0;
    power = poly_t'(1);
    for (int unsigned i = 0; i < degree; i++) begin
      for (int unsigned k = 0; k < degree; k++) rows[k][i] = power[k];
      power = times_x(times_x(power, generator, degree), generator, degree);
    end
    return rows;
  endfunction

  localparam rows_t SquareRows16 = square_rows(Generator16, 16);
  localparam rows_t SquareRows32 = square_rows(Generator32, 32);

  logic                        busy_q;
  logic                        done_q;
  count_t                      count_q;
  logic   [EXPONENT_WIDTH-1:0] exponent_q;
  poly_t                       power_q;
  poly_t                       squared;
  poly_t                       stepped;
  logic                        wide;

  // SQUARE AND MULTIPLY

  assign wide = crc_mode_i == CRC_32;

  always_comb begin
    for (int unsigned k = 0; k < CrcWidth; k++) begin
      squared[k] = wide ? ^(power_q & SquareRows32[k]) : ^(power_q & SquareRows16[k]);
    end
  end

  always_comb begin
    if (!exponent_q[EXPONENT_WIDTH-1]) stepped = squared;
    else if (wide) stepped = times_x(squared, Generator32, 32);
    else stepped = times_x(squared, Generator16, 16);
  end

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
      count_q <= count_t'(EXPONENT_WIDTH);
    end else begin
      done_q <= busy_q && count_q == count_t'(1);
      if (busy_q) begin
        busy_q  <= count_q != count_t'(1);
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      exponent_q <= exponent_i;
      power_q    <= poly_t'(1);
    end else if (busy_q) begin
      exponent_q <= exponent_q << 1;
      power_q    <= stepped;
    end
  end
  assign done_o  = done_q;
  assign power_o = (crc_mode_i == CRC_16 || crc_mode_i == CRC_32) ? power_q : '0;

  // ASSERTIONS

`ifndef SYNTHESIS
  logic running;

  assign running = busy_q && !clear_i;

  a_mode_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running |-> $stable(crc_mode_i));

  a_narrow_power :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o && crc_mode_i == CRC_16 |-> power_q[CrcWidth-1:16] == '0);
`endif

endmodule
