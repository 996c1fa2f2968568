// Test top of the rotation network with a side word of several bits.
module tb_qsn #(
  parameter int unsigned Lanes     = 8,
  parameter int unsigned Width     = 10,
  parameter int unsigned SideWidth = 8
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   valid_i,
  input  logic [            6:0] z_i,
  input  logic [            6:0] shift_i,
  input  logic [Lanes*Width-1:0] data_i,
  input  logic [  SideWidth-1:0] side_i,
  output logic                   valid_o,
  output logic [Lanes*Width-1:0] data_o,
  output logic [  SideWidth-1:0] side_o
);

  typedef logic [SideWidth-1:0] side_t;

  gr_ldpc_qsn #(
    .Lanes (Lanes),
    .Width (Width),
    .side_t(side_t)
  ) u_qsn (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(valid_i),
    .z_i    (z_i),
    .shift_i(shift_i),
    .data_i (data_i),
    .side_i (side_i),
    .valid_o(valid_o),
    .data_o (data_o),
    .side_o (side_o)
  );

endmodule
