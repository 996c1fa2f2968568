// Push stage of the plan: acceptance, legality, region and extent of a new entry.
module gr_dmd_plan_push #(
  parameter  gr_dmd_pkg::gr_dmd_cfg_t CFG          = gr_dmd_pkg::GR_DMD_CFG,
  parameter  type                     plan_entry_t = gr_dmd_pkg::plan_entry_t,
  localparam int unsigned             ExtentWidth  = 15,
  localparam int unsigned             RegionWidth  = 8
) (
  input  logic                                                     clk_i,
  input  logic                                                     rst_ni,
  input  gr_dmd_pkg::settings_t                                    settings_i,
  input  logic                  [gr_dmd_pkg::MaxCarriers-1:0][2:0] level_i,
  input  logic                                                     orphan_ready_i,
  // push from the registers
  input  logic                                                     push_valid_i,
  output logic                                                     push_ready_o,
  input  plan_entry_t                                              push_entry_i,
  output logic                                                     orphan_valid_o,
  // taken entry of a carrier in the build, one cycle later
  output logic                                                     entry_valid_o,
  output plan_entry_t                                              entry_o,
  output gr_dmd_pkg::segments_t                                    entry_segments_o,
  output logic                                                     entry_legal_o,
  output gr_dmd_pkg::index_t                                       extent_start_o,
  output logic                  [            ExtentWidth-1:0]      extent_length_o,
  output logic                  [            RegionWidth-1:0]      region_length_o
);

  import gr_dmd_pkg::*;

  localparam index_t IndexMask = (CFG.counter_width >= IndexWidth) ? '1 :
      index_t'((64'(1) << CFG.counter_width) - 1);

  // ACCEPTANCE AND LEGALITY

  logic                      in_build;
  logic                      take;
  logic                      legal;
  segments_t                 segments;
  logic      [RegionWidth:0] region;

  assign in_build = 32'(push_entry_i.carrier) < CFG.carriers;
  assign segments = settings_i.preamble_segments[push_entry_i.preamble];
  assign push_ready_o = in_build ? 32'(level_i[push_entry_i.carrier]) < CFG.plan_depth :
      orphan_ready_i;
  assign take = push_valid_i && push_ready_o;
  assign orphan_valid_o = take && !in_build;
  assign legal = in_build && settings_i.carrier_enable[push_entry_i.carrier]
      && 32'(push_entry_i.half_window) <= HalfWindowMax
      && 32'(push_entry_i.data_symbols) >= DataMin && 32'(push_entry_i.data_symbols) <= DataMax
      && push_entry_i.modulation != modulation_e'(2'd3)
      && 32'(segments) >= SegmentsMin && 32'(segments) <= SegmentsMax;

  // REGION AND EXTENT

  // Region 4H + 2P + 8 samples from c - 2H - 4, extent 2D more. An illegal entry's lengths may
  // wrap, and nothing reads them.
  assign region = (RegionWidth + 1)'({push_entry_i.half_window, 2'b00})
      + (RegionWidth + 1)'({segments, 4'b0000}) + (RegionWidth + 1)'(RegionMargin * 2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_o <= 1'b0;
    end else begin
      entry_valid_o <= take && in_build;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && in_build) begin
      entry_o <= push_entry_i;
      entry_o.start <= push_entry_i.start & IndexMask;
      entry_segments_o <= segments;
      entry_legal_o <= legal;
      extent_start_o   <= (push_entry_i.start + index_t'(MfDelay) - index_t'(RegionMargin)
          - index_t'({push_entry_i.half_window, 1'b0})) & IndexMask;
      region_length_o <= RegionWidth'(region);
      extent_length_o <= ExtentWidth'(region) + ExtentWidth'({push_entry_i.data_symbols, 1'b0});
    end
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  a_take_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> push_ready_o);

  a_legal_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take && legal |-> region <= 200);
`endif

endmodule
