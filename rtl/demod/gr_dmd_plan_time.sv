// Per-carrier sample counters and superframe marker latches of the plan.
module gr_dmd_plan_time #(
  parameter gr_dmd_pkg::gr_dmd_cfg_t CFG = gr_dmd_pkg::GR_DMD_CFG
) (
  input logic clk_i,
  input logic rst_ni,
  input logic in_valid_i,
  input gr_dmd_pkg::carrier_t in_carrier_i,
  input logic in_marker_i,
  output gr_dmd_pkg::index_t in_index_o,
  output logic [gr_dmd_pkg::MaxCarriers-1:0] superframe_o,
  output logic [gr_dmd_pkg::MaxCarriers-1:0][gr_dmd_pkg::IndexWidth-1:0] sf_count_o,
  output logic [gr_dmd_pkg::MaxCarriers-1:0][gr_dmd_pkg::IndexWidth-1:0] sample_count_o
);

  import gr_dmd_pkg::*;

  localparam index_t IndexMask = (CFG.counter_width >= IndexWidth) ? '1 :
      index_t'((64'(1) << CFG.counter_width) - 1);

  // COUNTERS

  for (genvar carrier = 0; carrier < MaxCarriers; carrier++) begin : g_carriers
    if (carrier < CFG.carriers) begin : g_used
      index_t count_q;
      index_t sf_count_q;
      logic   take;

      assign take = in_valid_i && in_carrier_i == carrier_t'(carrier);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          count_q    <= '0;
          sf_count_q <= '0;
        end else if (take) begin
          count_q <= (count_q + 1'b1) & IndexMask;
          if (in_marker_i) sf_count_q <= count_q;
        end
      end

      assign superframe_o[carrier]   = take && in_marker_i;
      assign sf_count_o[carrier]     = sf_count_q;
      assign sample_count_o[carrier] = count_q;

    end else begin : g_unused
      assign superframe_o[carrier]   = 1'b0;
      assign sf_count_o[carrier]     = '0;
      assign sample_count_o[carrier] = '0;
    end
  end

  assign in_index_o = sample_count_o[in_carrier_i];

  // ASSERTIONS

`ifndef SYNTHESIS
  a_carrier_in_build :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> 32'(in_carrier_i) < CFG.carriers);

  a_counts_in_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (sample_count_o[in_carrier_i] & ~IndexMask) == '0);
`endif

endmodule
