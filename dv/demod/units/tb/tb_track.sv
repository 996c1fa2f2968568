// Test top of the tracker with flat ports and a ring buffer model.
module tb_track
  import gr_dmd_pkg::*;
#(
  parameter int unsigned CARRIERS      = 16,
  parameter int unsigned COUNTER_WIDTH = 32
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  // settings
  input  logic [Preambles*PreambleMax*2-1:0] preamble_symbols_i,
  input  logic [         LoopShiftWidth-1:0] timing_kp_i,
  input  logic [         LoopShiftWidth-1:0] timing_ki_i,
  input  logic [         LoopShiftWidth-1:0] phase_kp_i,
  input  logic [         LoopShiftWidth-1:0] phase_ki_i,
  input  logic [                        7:0] phase_limit_i,
  input  logic [                        2:0] phase_soft_i,
  // start
  input  logic                               start_valid_i,
  output logic                               start_ready_o,
  input  logic [           CarrierWidth-1:0] start_carrier_i,
  input  logic [             IndexWidth-1:0] start_position_i,
  input  logic [              FracWidth-1:0] start_fraction_i,
  input  logic [              FreqWidth-1:0] start_freq_i,
  input  logic [             PhaseWidth-1:0] start_phase_i,
  input  logic [              GainWidth-1:0] start_gain_i,
  input  logic [       PreambleSelWidth-1:0] start_preamble_i,
  input  logic [          SegmentsWidth-1:0] start_segments_i,
  input  logic [                        1:0] start_modulation_i,
  input  logic [             ScaleWidth-1:0] start_llr_scale_i,
  input  logic [               TagWidth-1:0] start_tag_i,
  input  logic [              DataWidth-1:0] start_data_symbols_i,
  // abort
  input  logic                               abort_valid_i,
  input  logic [           CarrierWidth-1:0] abort_carrier_i,
  input  logic [                        3:0] abort_result_i,
  // ring writes from the test
  input  logic                               wr_valid_i,
  input  logic [           CarrierWidth-1:0] wr_carrier_i,
  input  logic [             IndexWidth-1:0] wr_word_i,
  input  logic [          2*$bits(iq_t)-1:0] wr_data_i,
  // ring reads, observed
  output logic                               rd_valid_o,
  output logic [           CarrierWidth-1:0] rd_carrier_o,
  output logic [                        7:0] rd_addr_o,
  // symbols
  output logic                               sym_valid_o,
  input  logic                               sym_ready_i,
  output logic [           CarrierWidth-1:0] sym_carrier_o,
  output logic [                        1:0] sym_kind_o,
  output logic [                        3:0] sym_result_o,
  output logic [                        1:0] sym_modulation_o,
  output logic [             ScaleWidth-1:0] sym_llr_scale_o,
  output logic [               TagWidth-1:0] sym_tag_o,
  output logic [            SymbolWidth-1:0] sym_i_o,
  output logic [            SymbolWidth-1:0] sym_q_o
);

  localparam gr_dmd_cfg_t Cfg = '{
      carriers: CARRIERS,
      counter_width: COUNTER_WIDTH,
      plan_depth: GR_DMD_CFG.plan_depth,
      ring_samples: GR_DMD_CFG.ring_samples,
      status_depth: GR_DMD_CFG.status_depth,
      out_depth: GR_DMD_CFG.out_depth
  };
  localparam int unsigned RingWords = ring_words(Cfg);
  localparam int unsigned CarrierIdx = (CARRIERS > 1) ? $clog2(CARRIERS) : 1;

  settings_t    settings;
  trk_start_t   start;
  trk_abort_t   abort_request;
  written_t     written;
  ring_rd_req_t rd;
  ring_word_t   rd_data;
  symbol_t      sym;

  always_comb begin
    settings = '0;
    settings.preamble_symbols = preamble_symbols_i;
    settings.timing_kp = timing_kp_i;
    settings.timing_ki = timing_ki_i;
    settings.phase_kp = phase_kp_i;
    settings.phase_ki = phase_ki_i;
    settings.phase_limit = phase_limit_i;
    settings.phase_soft = phase_soft_i;
  end

  assign start = '{
          carrier: start_carrier_i,
          position: start_position_i,
          fraction: start_fraction_i,
          freq: start_freq_i,
          phase: start_phase_i,
          gain: start_gain_i,
          preamble: start_preamble_i,
          segments: start_segments_i,
          modulation: modulation_e'(start_modulation_i),
          llr_scale: start_llr_scale_i,
          tag: start_tag_i,
          data_symbols: start_data_symbols_i
      };

  assign abort_request = '{carrier: abort_carrier_i, result: result_e'(abort_result_i)};

  // RING MODEL

  // A written word reads back from the next cycle, and a read answers two cycles later.
  ring_word_t ring_q[CARRIERS][RingWords];
  ring_word_t rd_data_q;
  ring_word_t rd_data_qq;

  assign written = '{carrier: wr_carrier_i, word: wr_word_i};

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) ring_q[CarrierIdx'(wr_carrier_i)][wr_word_i[7:0]] <= wr_data_i;
    rd_data_q  <= rd_valid_o ? ring_q[CarrierIdx'(rd.carrier)][rd.addr] : 'x;
    rd_data_qq <= rd_data_q;
  end

  assign rd_data = rd_data_qq;
  assign rd_carrier_o = rd.carrier;
  assign rd_addr_o = rd.addr;

  // TRACKER

  gr_dmd_track #(
    .CFG(Cfg)
  ) u_track (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .settings_i     (settings),
    .start_valid_i  (start_valid_i),
    .start_ready_o  (start_ready_o),
    .start_i        (start),
    .abort_valid_i  (abort_valid_i),
    .abort_i        (abort_request),
    .written_valid_i(wr_valid_i),
    .written_i      (written),
    .rd_valid_o     (rd_valid_o),
    .rd_o           (rd),
    .rd_data_i      (rd_data),
    .sym_valid_o    (sym_valid_o),
    .sym_ready_i    (sym_ready_i),
    .sym_o          (sym)
  );

  assign sym_carrier_o = sym.carrier;
  assign sym_kind_o = sym.kind;
  assign sym_result_o = sym.result;
  assign sym_modulation_o = sym.modulation;
  assign sym_llr_scale_o = sym.llr_scale;
  assign sym_tag_o = sym.tag;
  assign sym_i_o = sym.symbol.i;
  assign sym_q_o = sym.symbol.q;

endmodule
