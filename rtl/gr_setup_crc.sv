// CRC fold factors of a job, x^(2L) and x^(2 L_last) modulo the generator.
module gr_setup_crc
  import gr_ctc_pkg::*;
#(
  parameter gr_ctc_cfg_t CFG = GR_CFG_UNIT
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                clear_i,
  input  logic [         1:0] crc_mode_i,    // held from len_done_i to done_o
  input  logic                len_done_i,
  // A legal L fits the bank depth, so the top bits of both lengths are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  input  len_t                win_len_i,     // L, valid with len_done_i
  input  logic                shape_done_i,
  input  len_t                last_len_i,    // L_last, valid with shape_done_i
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                full_valid_o,  // one cycle
  output logic [CrcWidth-1:0] full_o,
  output logic                last_valid_o,  // one cycle
  output logic [CrcWidth-1:0] last_o,
  output logic                done_o         // both factors known, level
);

  localparam int unsigned BankDepth = CFG.n_max / CFG.windows;
  localparam int unsigned LenBoundWidth = $clog2(BankDepth + 1);

  logic have_full_q;
  logic have_last_q;

  // FACTOR ENGINES

  gr_crc_power #(
    .EXPONENT_WIDTH(LenBoundWidth + 1)
  ) u_crc_full (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .clear_i   (clear_i),
    .start_i   (len_done_i),
    .exponent_i({LenBoundWidth'(win_len_i), 1'b0}),
    .crc_mode_i(crc_mode_i),
    .done_o    (full_valid_o),
    .power_o   (full_o)
  );

  gr_crc_power #(
    .EXPONENT_WIDTH(LenBoundWidth + 1)
  ) u_crc_last (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .clear_i   (clear_i),
    .start_i   (shape_done_i),
    .exponent_i({LenBoundWidth'(last_len_i), 1'b0}),
    .crc_mode_i(crc_mode_i),
    .done_o    (last_valid_o),
    .power_o   (last_o)
  );

  // PROGRESS

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_full_q <= 1'b0;
      have_last_q <= 1'b0;
    end else if (clear_i) begin
      have_full_q <= 1'b0;
      have_last_q <= 1'b0;
    end else begin
      if (full_valid_o) have_full_q <= 1'b1;
      if (last_valid_o) have_last_q <= 1'b1;
    end
  end

  assign done_o = have_full_q && have_last_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_full_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_valid_o |-> !have_full_q);

  a_last_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) last_valid_o |-> !have_last_q);
`endif

endmodule
