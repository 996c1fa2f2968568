// Time-multiplexed 33-tap symmetric matched filter with each carrier's delay line in RAM.
module gr_dmd_mf #(
  parameter gr_dmd_pkg::gr_dmd_cfg_t CFG         = gr_dmd_pkg::GR_DMD_CFG,
  parameter type                     in_sample_t = gr_dmd_pkg::in_sample_t,
  parameter type                     sample_t    = gr_dmd_pkg::sample_t
) (
  input  logic                                                clk_i,
  input  logic                                                rst_ni,
  input  gr_dmd_pkg::settings_t                               settings_i,
  // input samples
  input  logic                                                in_valid_i,
  input  in_sample_t                                          in_sample_i,
  // filtered samples
  output logic                                                out_valid_o,
  output sample_t                                             out_sample_o,
  // rate check
  output logic                  [gr_dmd_pkg::MaxCarriers-1:0] rate_error_o
);

  import gr_dmd_pkg::*;

  localparam int unsigned Carriers = CFG.carriers;
  localparam int unsigned CarrierIndexWidth = (Carriers > 1) ? $clog2(Carriers) : 1;
  localparam int unsigned History = MfTaps - 1;  // stored samples a carrier
  localparam int unsigned FillWidth = $clog2(History + 1);
  localparam int unsigned Rails = 2;
  localparam int unsigned EntryWidth = $bits(in_iq_t);

  // The delay lines are split into four arrays of at most 4,096 bits, so that each one stays in
  // flops. A single array would be tiled into 32 two-port macros with 16 of 256 words in use.
  localparam int unsigned Banks = 4;
  localparam int unsigned BankEntries = History / Banks;
  localparam int unsigned BankWidth = BankEntries * EntryWidth;

  localparam int unsigned PreWidth = InWidth + 1;
  localparam int unsigned ProductWidth = PreWidth + CoefWidth;
  localparam int unsigned Groups = 4;
  localparam int unsigned GroupSize = (MfCoefs + Groups - 1) / Groups;
  localparam int unsigned GroupWidth = ProductWidth + $clog2(GroupSize);
  localparam int unsigned AccWidth = GroupWidth + $clog2(Groups);
  localparam int unsigned ShiftBase = 10;
  localparam int unsigned ShiftWidth = 5;

  localparam int unsigned RateWindow = MfRateGap - 1;  // earlier cycles checked for the carrier

  typedef logic [CarrierIndexWidth-1:0] carrier_index_t;
  typedef logic [FillWidth-1:0] fill_t;
  typedef logic signed [InWidth-1:0] rail_t;
  typedef logic signed [PreWidth-1:0] pre_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [GroupWidth-1:0] group_t;
  typedef logic signed [AccWidth-1:0] acc_t;
  typedef logic signed [SampleWidth-1:0] out_rail_t;

  // y = sat_12(round(acc / 2^S)), S = 10 + MF_SHIFT
  function automatic out_rail_t round_saturate(acc_t acc, logic [MfShiftWidth-1:0] mf_shift);
    logic [ShiftWidth-1:0] shift;
    logic signed [AccWidth:0] biased;
    logic signed [AccWidth:0] shifted;
    shift   = ShiftWidth'(ShiftBase) + ShiftWidth'(mf_shift);
    biased  = (AccWidth + 1)'(acc) + ((AccWidth + 1)'(1) << (shift - 1'b1));
    shifted = biased >>> shift;
    if (shifted > (AccWidth + 1)'(2 ** (SampleWidth - 1) - 1)) begin
      return out_rail_t'(2 ** (SampleWidth - 1) - 1);
    end
    if (shifted < -(AccWidth + 1)'(2 ** (SampleWidth - 1))) begin
      return out_rail_t'(-(2 ** (SampleWidth - 1)));
    end
    return out_rail_t'(shifted);
  endfunction

  function automatic rail_t rail_of(in_iq_t sample, int unsigned rail);
    return (rail == 0) ? sample.i : sample.q;
  endfunction

  carrier_index_t in_index;

  assign in_index = carrier_index_t'(in_sample_i.carrier);

  // RATE CHECK

  logic     [ RateWindow-1:0] recent_valid_q;
  carrier_t [ RateWindow-1:0] recent_carrier_q;
  logic                       rate_hit;
  logic     [MaxCarriers-1:0] rate_error_q;

  always_comb begin
    rate_hit = 1'b0;
    for (int unsigned age = 0; age < RateWindow; age++) begin
      if (recent_valid_q[age] && recent_carrier_q[age] == in_sample_i.carrier) rate_hit = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_valid_q <= '0;
      recent_carrier_q <= '0;
      rate_error_q <= '0;
    end else begin
      recent_valid_q <= {recent_valid_q[RateWindow-2:0], in_valid_i};
      recent_carrier_q <= {recent_carrier_q[RateWindow-2:0], in_sample_i.carrier};
      rate_error_q <= '0;
      if (in_valid_i && rate_hit) rate_error_q[in_sample_i.carrier] <= 1'b1;
    end
  end

  assign rate_error_o = rate_error_q;

  // FILL COUNTS

  // RAM contents are unknown after reset, so every entry older than the carrier's first sample
  // is replaced by zero.
  fill_t fill_q[Carriers];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned carrier = 0; carrier < Carriers; carrier++) begin
        fill_q[carrier] <= '0;
      end
    end else if (in_valid_i && fill_q[in_index] != fill_t'(History)) begin
      fill_q[in_index] <= fill_q[in_index] + 1'b1;
    end
  end

  // READ STAGE

  // The data registers up to the output load in every cycle and only the valid flops are reset.
  // An enable on them would make one valid flop drive more than a thousand of them.
  logic           valid1_q;
  carrier_index_t slot1_q;
  carrier_t       carrier1_q;
  index_t         index1_q;
  in_iq_t         sample1_q;
  fill_t          fill1_q;
  carrier_index_t read_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    slot1_q    <= in_index;
    carrier1_q <= in_sample_i.carrier;
    index1_q   <= in_sample_i.index;
    sample1_q  <= in_sample_i.iq;
    fill1_q    <= fill_q[read_index];
  end

  // The lines are read in every cycle, so an idle carrier number past the last carrier reads
  // line 0 instead.
  assign read_index = (32'(in_index) < Carriers) ? in_index : '0;

  // DELAY LINES

  // Entry j of a carrier's line holds the sample j + 1 places before the newest one. The line
  // is read with the sample, shifted by one and written back in the next cycle, well inside the
  // spacing of one carrier's samples.
  logic   [  Banks-1:0][BankWidth-1:0] line_rdata;
  logic   [  Banks-1:0][BankWidth-1:0] line_wdata;
  in_iq_t [History-1:0]                old_entry;
  in_iq_t [History-1:0]                new_entry;
  in_iq_t [ MfTaps-1:0]                tap;

  always_comb begin
    for (int unsigned entry = 0; entry < History; entry++) begin
      old_entry[entry] = line_rdata[entry/BankEntries][(entry%BankEntries)*EntryWidth+:EntryWidth];
      if (fill_t'(entry) >= fill1_q) old_entry[entry] = '0;
    end
    new_entry[0] = sample1_q;
    for (int unsigned entry = 1; entry < History; entry++) begin
      new_entry[entry] = old_entry[entry-1];
    end
    for (int unsigned entry = 0; entry < History; entry++) begin
      line_wdata[entry/BankEntries][(entry%BankEntries)*EntryWidth+:EntryWidth] = new_entry[entry];
    end
    tap[0] = sample1_q;
    for (int unsigned k = 1; k < MfTaps; k++) begin
      tap[k] = old_entry[k-1];
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_banks
    gr_ram_2p #(
      .DEPTH(Carriers),
      .WIDTH(BankWidth)
    ) u_line (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (valid1_q),
      .waddr_i(slot1_q),
      .wdata_i(line_wdata[bank]),
      .wmask_i({BankWidth{1'b1}}),
      .re_i   (1'b1),
      .raddr_i(read_index),
      .rdata_o(line_rdata[bank])
    );
  end

  // PRE-ADD

  logic     valid2_q;
  carrier_t carrier2_q;
  index_t   index2_q;
  pre_t     pre2_q     [Rails][MfCoefs];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    carrier2_q <= carrier1_q;
    index2_q   <= index1_q;
    for (int unsigned rail = 0; rail < Rails; rail++) begin
      for (int unsigned k = 0; k < MfCoefs - 1; k++) begin
        pre2_q[rail][k] <= pre_t'(rail_of(tap[k], rail)) + pre_t'(rail_of(tap[MfTaps-1-k], rail));
      end
      pre2_q[rail][MfCoefs-1] <= pre_t'(rail_of(tap[MfCoefs-1], rail));
    end
  end

  // MULTIPLY

  logic     valid3_q;
  carrier_t carrier3_q;
  index_t   index3_q;
  product_t product3_q [Rails][MfCoefs];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    carrier3_q <= carrier2_q;
    index3_q   <= index2_q;
    for (int unsigned rail = 0; rail < Rails; rail++) begin
      for (int unsigned k = 0; k < MfCoefs; k++) begin
        product3_q[rail][k] <= product_t'(pre2_q[rail][k]) *
            product_t'($signed(settings_i.mf_coef[k]));
      end
    end
  end

  // ADDER TREE

  logic     valid4_q;
  carrier_t carrier4_q;
  index_t   index4_q;
  group_t   group4_q   [Rails][Groups];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid4_q <= 1'b0;
    end else begin
      valid4_q <= valid3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    carrier4_q <= carrier3_q;
    index4_q   <= index3_q;
    for (int unsigned rail = 0; rail < Rails; rail++) begin
      for (int unsigned group = 0; group < Groups; group++) begin
        group_t sum;
        sum = '0;
        for (int unsigned member = 0; member < GroupSize; member++) begin
          if (group * GroupSize + member < MfCoefs) begin
            sum = sum + group_t'(product3_q[rail][group*GroupSize+member]);
          end
        end
        group4_q[rail][group] <= sum;
      end
    end
  end

  logic     valid5_q;
  carrier_t carrier5_q;
  index_t   index5_q;
  acc_t     acc5_q     [Rails];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid5_q <= 1'b0;
    end else begin
      valid5_q <= valid4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    carrier5_q <= carrier4_q;
    index5_q   <= index4_q;
    for (int unsigned rail = 0; rail < Rails; rail++) begin
      acc_t sum;
      sum = '0;
      for (int unsigned group = 0; group < Groups; group++) begin
        sum = sum + acc_t'(group4_q[rail][group]);
      end
      acc5_q[rail] <= sum;
    end
  end

  // ROUND AND SATURATE

  // The output register keeps its enable, so the port holds the last sample between valids.
  logic    out_valid_q;
  sample_t out_sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= valid5_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid5_q) begin
      out_sample_q.carrier <= carrier5_q;
      out_sample_q.index   <= index5_q;
      out_sample_q.iq.i    <= round_saturate(acc5_q[0], settings_i.mf_shift);
      out_sample_q.iq.q    <= round_saturate(acc5_q[1], settings_i.mf_shift);
    end
  end

  assign out_valid_o  = out_valid_q;
  assign out_sample_o = out_sample_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_carrier_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> 32'(in_sample_i.carrier) < Carriers);

  a_fill_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid1_q |-> fill1_q <= fill_t'(History));

  // A line read in the cycle of its own write-back returns the old line, which only a sample
  // that breaks the rate can cause.
  a_line_read_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && valid1_q && in_index == slot1_q |-> rate_hit);

  a_rate_error_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rate_error_q));

  a_out_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> ##6 out_valid_o && out_sample_o.index == $past(
      in_sample_i.index, 6
  ));

  a_out_carrier :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> ##6 out_sample_o.carrier == $past(
      in_sample_i.carrier, 6
  ));

  a_out_from_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> $past(in_valid_i, 6));

  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid5_q |=> $stable(out_sample_o));

  if (History % Banks != 0) begin : g_bank_check
    $error("the delay line must split evenly into %0d banks", Banks);
  end
`endif

endmodule
