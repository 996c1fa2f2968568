// Round-robin arbiter granting one requester a cycle.
module gr_rr_arb #(
  parameter  int unsigned N        = 4,
  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic [       N-1:0] req_i,
  output logic [       N-1:0] gnt_o,
  output logic [IdxWidth-1:0] gnt_idx_o
);

  logic [N-1:0] priority_q;  // requesters after the last grant
  logic [N-1:0] masked_req;

  // GRANT

  // x & -x keeps the lowest set bit, so no priority loop is needed.
  assign masked_req = req_i & priority_q;
  assign gnt_o = (masked_req != '0) ? masked_req & (~masked_req + 1'b1) : req_i & (~req_i + 1'b1);

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned index = 0; index < N; index++) begin
      if (gnt_o[index]) gnt_idx_o = gnt_idx_o | IdxWidth'(index);
    end
  end

  // POINTER

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= '1;
    end else if (req_i != '0) begin
      priority_q <= ~((gnt_o - 1'b1) | gnt_o);
    end
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);

  a_grant_when_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i != '0 |-> gnt_o != '0);

  a_grant_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_o != '0 |-> gnt_o[gnt_idx_o]);
`endif

endmodule
