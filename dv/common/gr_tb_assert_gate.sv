// Holds assertions off at time zero in Verilator test tops.
module gr_tb_assert_gate (
  input logic clk_i
);

  // Randomized initial values can fake a clock edge at time zero, before the test has driven
  // reset, so the assertions start with the first real edge.
  initial $assertoff;

  always @(posedge clk_i) begin
    if ($time > 0) $asserton;
  end

endmodule
