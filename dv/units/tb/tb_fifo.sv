// Test top for gr_fifo with a vector payload.
module tb_fifo #(
  parameter  int unsigned WIDTH              = 16,
  parameter  int unsigned DEPTH              = 5,
  parameter  int unsigned RAM_THRESHOLD_BITS = 4096,
  localparam int unsigned LevelWidth         = $clog2(DEPTH + 1)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  push_valid_i,
  output logic                  push_ready_o,
  input  logic [     WIDTH-1:0] push_data_i,
  output logic                  pop_valid_o,
  input  logic                  pop_ready_i,
  output logic [     WIDTH-1:0] pop_data_o,
  output logic [LevelWidth-1:0] level_o
);

  gr_fifo #(
    .data_t            (logic [WIDTH-1:0]),
    .DEPTH             (DEPTH),
    .RAM_THRESHOLD_BITS(RAM_THRESHOLD_BITS)
  ) u_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(push_valid_i),
    .push_ready_o(push_ready_o),
    .push_data_i (push_data_i),
    .pop_valid_o (pop_valid_o),
    .pop_ready_i (pop_ready_i),
    .pop_data_o  (pop_data_o),
    .level_o     (level_o)
  );

endmodule
