// Cyclic rotation of the first z of Lanes values by a run-time shift, in two stages.
module gr_ldpc_qsn #(
  parameter int unsigned Lanes  = 96,
  parameter int unsigned Width  = 10,
  parameter type         side_t = logic
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  logic                                   valid_i,
  input  gr_ldpc_pkg::z_t                        z_i,
  input  gr_ldpc_pkg::z_t                        shift_i,
  input  logic            [Lanes-1:0][Width-1:0] data_i,
  input  side_t                                  side_i,
  output logic                                   valid_o,
  output logic            [Lanes-1:0][Width-1:0] data_o,
  output side_t                                  side_o
);

  import gr_ldpc_pkg::*;

  localparam int unsigned AmountWidth = $clog2(Lanes + 1);
  localparam int unsigned FirstLevels = (AmountWidth + 1) / 2;

  typedef logic [Lanes-1:0][Width-1:0] vector_t;
  typedef logic [AmountWidth-1:0] amount_t;

  function automatic vector_t shift_down(vector_t data, int unsigned distance);
    vector_t result = '0;
    for (int unsigned lane = 0; lane + distance < Lanes; lane++) begin
      result[lane] = data[lane+distance];
    end
    return result;
  endfunction

  function automatic vector_t shift_up(vector_t data, int unsigned distance);
    vector_t result = '0;
    for (int unsigned lane = distance; lane < Lanes; lane++) begin
      result[lane] = data[lane-distance];
    end
    return result;
  endfunction

  // SHIFT AMOUNTS

  // The down shifter moves lane r + s to r, and the up shifter moves lane r - (z - s) to r. The
  // rows below z - s take the first, the rows from z - s to z the second.
  amount_t down;
  amount_t up;

  assign down = amount_t'(shift_i);
  assign up   = amount_t'(z_i - shift_i);

  // FIRST LEVELS

  vector_t down_first;
  vector_t up_first;

  always_comb begin
    down_first = data_i;
    up_first   = data_i;
    for (int unsigned level = 0; level < FirstLevels; level++) begin
      if (down[level]) down_first = shift_down(down_first, 2 ** level);
      if (up[level]) up_first = shift_up(up_first, 2 ** level);
    end
  end

  logic    valid_q;
  vector_t down_q;
  vector_t up_q;
  amount_t down_amount_q;
  amount_t up_amount_q;
  z_t      z_q;
  side_t   side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      down_q        <= down_first;
      up_q          <= up_first;
      down_amount_q <= down;
      up_amount_q   <= up;
      z_q           <= z_i;
      side_q        <= side_i;
    end
  end

  // LAST LEVELS AND MERGE

  vector_t down_last;
  vector_t up_last;
  vector_t merged;

  always_comb begin
    down_last = down_q;
    up_last   = up_q;
    for (int unsigned level = FirstLevels; level < AmountWidth; level++) begin
      if (down_amount_q[level]) down_last = shift_down(down_last, 2 ** level);
      if (up_amount_q[level]) up_last = shift_up(up_last, 2 ** level);
    end
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (amount_t'(lane) < up_amount_q) begin
        merged[lane] = down_last[lane];
      end else if (z_t'(lane) < z_q) begin
        merged[lane] = up_last[lane];
      end else begin
        merged[lane] = '0;
      end
    end
  end

  logic valid_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_out_q <= 1'b0;
    end else begin
      valid_out_q <= valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q) begin
      data_o <= merged;
      side_o <= side_q;
    end
  end

  assign valid_o = valid_out_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_z_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> z_i != '0 && 32'(z_i) <= Lanes);

  a_shift_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> shift_i < z_i);

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##QsnStages valid_o);

  if (QsnStages != 2) begin : g_stages_check
    $error("gr_ldpc_qsn has two stages");
  end
`endif

endmodule
