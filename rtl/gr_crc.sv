// CRC-16 or CRC-32 register that takes up to DATA_WIDTH bits a cycle, first bit in bit 0.
module gr_crc #(
  parameter  int unsigned DATA_WIDTH = 16,
  localparam int unsigned CountWidth = $clog2(DATA_WIDTH + 1)
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            init_i,   // restart from all ones
  input  logic [                     1:0] mode_i,   // gr_ctc_pkg::crc_mode_e
  input  logic                            valid_i,
  input  logic [          DATA_WIDTH-1:0] data_i,
  input  logic [          CountWidth-1:0] count_i,  // bits taken this cycle, from bit 0
  output logic [gr_ctc_pkg::CrcWidth-1:0] crc_o,
  output logic                            zero_o
);

  import gr_ctc_pkg::*;

  localparam logic [CrcWidth-1:0] Poly16 = 32'h0000_1021;
  localparam logic [CrcWidth-1:0] Poly32 = 32'h04C1_1DB7;
  localparam logic [CrcWidth-1:0] Ones16 = 32'h0000_FFFF;
  localparam logic [CrcWidth-1:0] Ones32 = 32'hFFFF_FFFF;

  typedef logic [CrcWidth-1:0] crc_t;

  function automatic crc_t crc_step(crc_t state, logic data_bit, logic wide);
    logic feedback;
    crc_t next;
    if (wide) begin
      feedback = data_bit ^ state[31];
      next = {state[30:0], 1'b0} ^ (feedback ? Poly32 : '0);
    end else begin
      feedback = data_bit ^ state[15];
      next = {16'h0, state[14:0], 1'b0} ^ (feedback ? Poly16 : '0);
    end
    return next;
  endfunction

  logic wide;
  crc_t crc_q;
  crc_t start;
  crc_t crc_d;

  // UPDATE

  assign wide  = mode_i == CRC_32;
  assign start = init_i ? (wide ? Ones32 : Ones16) : crc_q;

  always_comb begin
    crc_d = start;
    if (valid_i) begin
      for (int unsigned index = 0; index < DATA_WIDTH; index++) begin
        if (index < count_i) crc_d = crc_step(crc_d, data_i[index], wide);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= '0;
    end else if (init_i || valid_i) begin
      crc_q <= crc_d;
    end
  end

  assign crc_o  = crc_q;
  assign zero_o = crc_q == '0;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> int'(count_i) <= DATA_WIDTH);

  a_narrow_upper_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (init_i || valid_i) && !wide |=> crc_q[31:16] == '0);
`endif

endmodule
