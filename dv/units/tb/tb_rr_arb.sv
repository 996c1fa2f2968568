// Test top for gr_rr_arb.
module tb_rr_arb #(
  parameter  int unsigned N        = 5,
  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic [       N-1:0] req_i,
  output logic [       N-1:0] gnt_o,
  output logic [IdxWidth-1:0] gnt_idx_o
);

  gr_rr_arb #(
    .N(N)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (req_i),
    .gnt_o    (gnt_o),
    .gnt_idx_o(gnt_idx_o)
  );

endmodule
