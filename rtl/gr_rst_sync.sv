// Reset synchronizer, asserted asynchronously and released on the second clock edge.
module gr_rst_sync (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no,
  output logic ready_o  // APB PREADY, released with rst_no
);

  logic meta_q;
  logic sync_q;
  logic ready_q;

  // PREADY takes its own copy of the last stage, so the reset tree with its thousands of loads
  // never reaches an output port or the APB access decode. The keep stops synthesis from merging
  // the two identical flops back into one.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q  <= 1'b0;
      sync_q  <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      meta_q  <= 1'b1;
      sync_q  <= meta_q;
      ready_q <= meta_q;
    end
  end

  assign rst_no  = sync_q;
  assign ready_o = ready_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_held_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no && !ready_o);

  a_release_order :
  assert property (@(posedge clk_i) rst_no |-> meta_q);

  a_ready_with_reset :
  assert property (@(posedge clk_i) ready_o == rst_no);
`endif

endmodule
