// Fold of the per-window CRC remainders into the block remainder, one window a cycle.
module gr_crc_combine
  import gr_ctc_pkg::*;
#(
  parameter  gr_ctc_cfg_t CFG     = GR_CFG_UNIT,
  localparam int unsigned Windows = CFG.windows
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      abort_i,
  input  logic                      start_i,
  input  logic       [         1:0] crc_mode_i,
  input  win_count_t                win_eff_i,
  input  logic       [CrcWidth-1:0] factor_full_i,           // x^(2L) mod G
  input  logic       [CrcWidth-1:0] factor_last_i,           // x^(2 L_last) mod G
  input  logic       [CrcWidth-1:0] crc_i        [Windows],
  output logic                      valid_o,                 // held until the next start
  output logic       [CrcWidth-1:0] remainder_o
);

  localparam int unsigned Crc16Width = 16;
  localparam logic [Crc16Width-1:0] Crc16Poly = 16'h1021;
  localparam logic [CrcWidth-1:0] Crc32Poly = 32'h04C11DB7;
  localparam int unsigned IndexWidth = (Windows > 1) ? $clog2(Windows) : 1;

  typedef logic [CrcWidth-1:0] crc_t;
  typedef logic [IndexWidth-1:0] index_t;

  typedef crc_t [CrcWidth-2:0] high_table_t;

  // x^(width + i) mod G for each bit i of a product's high half, so that every remainder bit is
  // a flat XOR of product bits.
  function automatic high_table_t high_table(int unsigned width, crc_t poly);
    high_table_t table_value;
    crc_t value;
    crc_t mask;
    logic top;
    mask = (width == CrcWidth) ? '1 : crc_t'((64'd1 << width) - 1);
    value = crc_t'(1);
    table_value = '0;
    for (int unsigned power = 1; power < 2 * width - 1; power++) begin
      top   = value[width-1];
      value = ((value << 1) & mask) ^ (top ? poly : '0);
      if (power >= width) table_value[power-width] = value;
    end
    return table_value;
  endfunction

  localparam high_table_t Crc16High = high_table(Crc16Width, crc_t'(Crc16Poly));
  localparam high_table_t Crc32High = high_table(CrcWidth, Crc32Poly);

  function automatic logic [Crc16Width-1:0] mul_mod_16(logic [Crc16Width-1:0] a,
                                                       logic [Crc16Width-1:0] b);
    logic [2*Crc16Width-2:0] product;
    logic [  Crc16Width-1:0] result;
    product = '0;
    for (int unsigned i = 0; i < Crc16Width; i++) begin
      if (b[i]) product = product ^ ((2 * Crc16Width - 1)'(a) << i);
    end
    result = product[Crc16Width-1:0];
    for (int unsigned i = 0; i < Crc16Width - 1; i++) begin
      if (product[Crc16Width+i]) result = result ^ Crc16High[i][Crc16Width-1:0];
    end
    return result;
  endfunction

  function automatic crc_t mul_mod_32(crc_t a, crc_t b);
    logic [2*CrcWidth-2:0] product;
    crc_t result;
    product = '0;
    for (int unsigned i = 0; i < CrcWidth; i++) begin
      if (b[i]) product = product ^ ((2 * CrcWidth - 1)'(a) << i);
    end
    result = product[CrcWidth-1:0];
    for (int unsigned i = 0; i < CrcWidth - 1; i++) begin
      if (product[CrcWidth+i]) result = result ^ Crc32High[i];
    end
    return result;
  endfunction

  // CRC-16 remainders sit in the low half.
  function automatic crc_t mode_mask(logic [1:0] mode, crc_t value);
    return (mode == CRC_16) ? crc_t'(value[Crc16Width-1:0]) : value;
  endfunction

  logic   busy_q;
  logic   valid_q;
  index_t index_q;
  crc_t   remainder_q;
  crc_t   factor;
  crc_t   folded;
  logic   last;

  // FOLD STEP

  assign last   = 32'(index_q) + 1 >= 32'(win_eff_i);
  assign factor = last ? factor_last_i : factor_full_i;

  always_comb begin
    if (crc_mode_i == CRC_16) begin
      folded = crc_t'(mul_mod_16(remainder_q[Crc16Width-1:0], factor[Crc16Width-1:0]));
    end else begin
      folded = mul_mod_32(remainder_q, factor);
    end
    folded = folded ^ mode_mask(crc_mode_i, crc_i[index_q]);
  end

  // CONTROL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      valid_q     <= 1'b0;
      index_q     <= '0;
      remainder_q <= '0;
    end else if (abort_i) begin
      busy_q  <= 1'b0;
      valid_q <= 1'b0;
    end else if (start_i) begin
      busy_q      <= win_eff_i > win_count_t'(1);
      valid_q     <= win_eff_i <= win_count_t'(1);
      index_q     <= index_t'(1);
      remainder_q <= mode_mask(crc_mode_i, crc_i[0]);
    end else if (busy_q) begin
      remainder_q <= folded;
      index_q     <= index_q + 1'b1;
      if (last) begin
        busy_q  <= 1'b0;
        valid_q <= 1'b1;
      end
    end
  end

  assign valid_o = valid_q;
  assign remainder_o = remainder_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_windows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> win_eff_i >= win_count_t'(1) && 32'(win_eff_i) <= Windows);

  a_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> crc_mode_i == CRC_16 || crc_mode_i == CRC_32);

  a_no_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> !start_i);

  a_index_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> 32'(index_q) < Windows);

  a_valid_after_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
      start_i |=> valid_o == (win_eff_i <= win_count_t'(1)));
`endif

endmodule
