// Per-carrier noise floor: running average of the power of samples outside every burst.
module gr_dmd_acq_noise #(
  parameter gr_dmd_pkg::gr_dmd_cfg_t CFG           = gr_dmd_pkg::GR_DMD_CFG,
  parameter type                     noise_write_t = gr_dmd_pkg::noise_write_t
) (
  input logic clk_i,
  input logic rst_ni,
  input logic [3:0] noise_shift_i,
  // The hold bits of carriers beyond the build are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [gr_dmd_pkg::MaxCarriers-1:0] noise_hold_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic fsample_valid_i,
  input gr_dmd_pkg::carrier_t fsample_carrier_i,
  input gr_dmd_pkg::iq_t fsample_iq_i,
  input logic fsample_outside_i,
  input logic noise_write_valid_i,
  input noise_write_t noise_write_i,
  output logic [gr_dmd_pkg::MaxCarriers-1:0][gr_dmd_pkg::NoiseWidth-1:0] noise_floor_o
);

  import gr_dmd_pkg::*;

  localparam int unsigned PowerWidth = 2 * SampleWidth;  // at most 2^23
  localparam int unsigned FloorFrac = 8;
  localparam int unsigned DiffWidth = NoiseWidth + 2;

  typedef logic [NoiseWidth-1:0] floor_t;
  typedef logic signed [DiffWidth-1:0] diff_t;

  // SAMPLE POWER

  logic                      power_valid_q;
  carrier_t                  power_carrier_q;
  logic     [PowerWidth-1:0] power_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_valid_q <= 1'b0;
    end else begin
      power_valid_q <= fsample_valid_i && fsample_outside_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fsample_valid_i && fsample_outside_i) begin
      power_carrier_q <= fsample_carrier_i;
      power_q <= PowerWidth'(fsample_iq_i.i * fsample_iq_i.i) +
          PowerWidth'(fsample_iq_i.q * fsample_iq_i.q);
    end
  end

  // AVERAGE

  floor_t floor_q  [CFG.carriers];
  floor_t current;
  diff_t  step;
  floor_t averaged;

  always_comb begin
    current = '0;
    for (int unsigned carrier = 0; carrier < CFG.carriers; carrier++) begin
      if (power_carrier_q == carrier_t'(carrier)) current = floor_q[carrier];
    end
  end

  assign step = (diff_t'({power_q, FloorFrac'(0)}) - diff_t'({1'b0, current})) >>> noise_shift_i;
  assign averaged = floor_t'(diff_t'({1'b0, current}) + step);

  // A register write wins over the averaging of the same cycle.
  for (genvar carrier = 0; carrier < CFG.carriers; carrier++) begin : g_floor
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        floor_q[carrier] <= '0;
      end else if (noise_write_valid_i && noise_write_i.carrier == carrier_t'(carrier)) begin
        floor_q[carrier] <= noise_write_i.value;
      end else if (power_valid_q && power_carrier_q == carrier_t'(carrier) &&
                   !noise_hold_i[carrier]) begin
        floor_q[carrier] <= averaged;
      end
    end

    assign noise_floor_o[carrier] = floor_q[carrier];
  end

  for (genvar carrier = CFG.carriers; carrier < MaxCarriers; carrier++) begin : g_absent
    assign noise_floor_o[carrier] = '0;
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  a_power_carrier_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      power_valid_q |-> 32'(power_carrier_q) < CFG.carriers);
`endif

endmodule
