// Holds assertions off at time zero in Verilator test tops.
module gr_tb_assert_gate (
  input logic clk_i
);

  // Randomized initial values can fake a clock edge at time zero, before the test has driven
  // reset. A synchronized reset that starts low by chance has no falling edge either, so the
  // flops behind it reset only at the first real clock edge, and the assertions start one edge
  // later.
  bit first_edge_seen;

  initial $assertoff;

  always @(posedge clk_i) begin
    if ($time > 0) begin
      if (first_edge_seen) $asserton;
      first_edge_seen = 1'b1;
    end
  end

endmodule
