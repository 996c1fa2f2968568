// Shared configuration, types and constants of the TDMA burst demodulator.
package gr_dmd_pkg;

  // RELEASE

  localparam logic [15:0] IdTag = 16'h4744;  // "GD"
  localparam logic [7:0] VersionMajor = 8'd1;
  localparam logic [7:0] VersionMinor = 8'd0;

  // BUILD CONFIGURATION

  typedef struct packed {
    int unsigned carriers;       // 1 .. 16
    int unsigned counter_width;  // sample counter bits, 16 .. 32
    int unsigned plan_depth;     // pending plan entries a carrier
    int unsigned ring_samples;   // ring buffer a carrier, a power of two
    int unsigned status_depth;   // status FIFO entries
    int unsigned out_depth;      // output FIFO beats
  } gr_dmd_cfg_t;

  localparam gr_dmd_cfg_t GR_DMD_CFG = '{
      carriers: 16,
      counter_width: 32,
      plan_depth: 4,
      ring_samples: 512,
      status_depth: 64,
      out_depth: 32
  };

  // Small build of the CI runs: two carriers and a counter that wraps within a test
  localparam gr_dmd_cfg_t GR_DMD_CFG_SMALL = '{
      carriers: 2,
      counter_width: 16,
      plan_depth: 4,
      ring_samples: 512,
      status_depth: 64,
      out_depth: 32
  };

  // NAMED WIDTHS

  localparam int unsigned MaxCarriers = 16;
  localparam int unsigned CarrierWidth = 4;
  localparam int unsigned IndexWidth = 32;
  localparam int unsigned SlotWidth = 2;  // plan entry slot in a carrier's queue

  localparam int unsigned InWidth = 16;  // input rail
  localparam int unsigned SampleWidth = 12;  // filtered rail
  localparam int unsigned CoefWidth = 16;
  localparam int unsigned MfCoefs = 17;  // c[0] .. c[16], c[16] at the centre
  localparam int unsigned MfTaps = 33;
  localparam int unsigned MfDelay = 16;  // samples from input to the filter's centre tap
  localparam int unsigned MfShiftWidth = 4;
  localparam int unsigned MfRateGap = 8;  // cycles between two samples of one carrier

  localparam int unsigned Preambles = 4;
  localparam int unsigned PreambleSelWidth = 2;
  localparam int unsigned PreambleMax = 64;
  localparam int unsigned SegmentLen = 8;  // symbols a correlation segment
  localparam int unsigned SegmentsMin = 2;
  localparam int unsigned SegmentsMax = 8;
  localparam int unsigned SegmentsWidth = 4;
  localparam int unsigned HalfWindowMax = 16;
  localparam int unsigned HalfWindowWidth = 5;
  localparam int unsigned RegionMargin = 4;  // samples before and after the search region
  localparam int unsigned DataMin = 32;
  localparam int unsigned DataMax = 8192;
  localparam int unsigned DataWidth = 14;
  localparam int unsigned ScaleWidth = 8;
  localparam int unsigned TagWidth = 8;

  localparam int unsigned FracWidth = 16;  // timing fraction, 2^-16 sample
  localparam int unsigned FreqWidth = 16;  // signed, 2^-16 cycle a symbol
  localparam int unsigned PhaseWidth = 16;  // 2^-16 cycle
  localparam int unsigned GainWidth = 16;  // unsigned, 2^-12
  localparam int unsigned GainFrac = 12;
  localparam int unsigned AmpWidth = 16;
  localparam int unsigned MetricWidth = 32;
  localparam int unsigned NoiseWidth = 32;
  localparam int unsigned ThresholdWidth = 16;
  localparam int unsigned LoopShiftWidth = 5;

  localparam int unsigned SymbolWidth = 12;  // gain-normalized symbol rail
  localparam int unsigned SymbolRef = 256;  // QPSK point (+-256, +-256)
  localparam int unsigned SoftWidth = 8;
  localparam int unsigned SoftLanes = 8;

  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned AxisInWidth = 32;
  localparam int unsigned AxisOutWidth = SoftLanes * SoftWidth;
  localparam int unsigned StatusWords = 4;

  // ENUMERATIONS

  typedef enum logic [1:0] {
    ModQpsk  = 2'd0,
    Mod8psk  = 2'd1,
    Mod16qam = 2'd2
  } modulation_e;

  typedef enum logic [3:0] {
    ResDetected    = 4'd0,
    ResMissed      = 4'd1,
    ResLate        = 4'd2,
    ResConfigError = 4'd3,
    ResOverrun     = 4'd4,
    ResRateError   = 4'd5,
    ResAborted     = 4'd6
  } result_e;

  localparam int unsigned Results = 7;

  typedef enum logic [1:0] {
    SymData = 2'd0,  // a data symbol
    SymLast = 2'd1,  // the last data symbol of the burst
    SymEnd  = 2'd2   // the burst ends early, no symbol
  } symbol_kind_e;

  // BASIC TYPES

  typedef logic [CarrierWidth-1:0] carrier_t;
  typedef logic [IndexWidth-1:0] index_t;  // sample index, low counter_width bits significant
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [SegmentsWidth-1:0] segments_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [ScaleWidth-1:0] scale_t;
  typedef logic [DataWidth-1:0] data_len_t;

  typedef struct packed {
    logic signed [InWidth-1:0] q;
    logic signed [InWidth-1:0] i;
  } in_iq_t;

  typedef struct packed {
    logic signed [SampleWidth-1:0] q;
    logic signed [SampleWidth-1:0] i;
  } iq_t;

  typedef struct packed {
    logic signed [SymbolWidth-1:0] q;
    logic signed [SymbolWidth-1:0] i;
  } symbol_iq_t;

  // SAMPLE PATH

  // Input sample with its index, into the matched filter
  typedef struct packed {
    carrier_t carrier;
    index_t   index;
    in_iq_t   iq;
  } in_sample_t;

  // Filtered sample, into the ring buffer, the noise floor and the plan
  typedef struct packed {
    carrier_t carrier;
    index_t   index;
    iq_t      iq;
  } sample_t;

  // Ring word: samples 2w (even) and 2w + 1 (odd) of one carrier
  typedef struct packed {
    iq_t odd;
    iq_t even;
  } ring_word_t;

  // Word 2w .. 2w + 1 of a carrier has been written and can be read from the next cycle
  typedef struct packed {
    carrier_t carrier;
    index_t   word;  // sample index / 2
  } written_t;

  typedef struct packed {
    carrier_t carrier;
    logic [7:0] addr;  // word index modulo the ring's words
  } ring_rd_req_t;

  typedef struct packed {ring_word_t word;} ring_rd_rsp_t;

  // PLAN

  typedef struct packed {
    index_t      start;        // input index of the first preamble symbol's centre
    carrier_t    carrier;
    logic [HalfWindowWidth-1:0] half_window;  // symbols, 0 .. 16
    logic [PreambleSelWidth-1:0] preamble;
    modulation_e modulation;
    data_len_t   data_symbols;  // 32 .. 8192
    scale_t      llr_scale;     // sixteenths
    tag_t        tag;
  } plan_entry_t;

  // ACQUISITION

  typedef struct packed {
    carrier_t carrier;
    slot_t    slot;
    index_t   centre;  // filtered index of the nominal first preamble symbol (start + MfDelay)
    logic [HalfWindowWidth-1:0] half_window;
    logic [PreambleSelWidth-1:0] preamble;
    segments_t segments;  // preamble length / 8, 2 .. 8
  } acq_req_t;

  typedef struct packed {
    carrier_t carrier;
    slot_t    slot;
    logic     detected;
    index_t   position;  // filtered index of the first preamble symbol, integer part
    logic [FracWidth-1:0] fraction;
    logic signed [FreqWidth-1:0] freq;
    logic [PhaseWidth-1:0] phase;
    logic [GainWidth-1:0] gain;
    logic [AmpWidth-1:0] amplitude;
    logic [MetricWidth-1:0] metric;
  } acq_rsp_t;

  // Noise-floor override from the registers
  typedef struct packed {
    carrier_t carrier;
    logic [NoiseWidth-1:0] value;
  } noise_write_t;

  // TRACKING

  typedef struct packed {
    carrier_t carrier;
    index_t   position;
    logic [FracWidth-1:0] fraction;
    logic signed [FreqWidth-1:0] freq;
    logic [PhaseWidth-1:0] phase;
    logic [GainWidth-1:0] gain;
    logic [PreambleSelWidth-1:0] preamble;
    segments_t segments;
    modulation_e modulation;
    scale_t llr_scale;
    tag_t tag;
    data_len_t data_symbols;
  } trk_start_t;

  typedef struct packed {
    carrier_t carrier;
    result_e  result;  // ResAborted or ResRateError
  } trk_abort_t;

  // Tracker to demapper, one symbol or an early end
  typedef struct packed {
    carrier_t     carrier;
    symbol_kind_e kind;
    result_e      result;  // with SymEnd
    modulation_e  modulation;
    scale_t       llr_scale;
    tag_t         tag;
    symbol_iq_t   symbol;
  } symbol_t;

  // Demapper to plan, a burst closed on the output
  typedef struct packed {
    carrier_t  carrier;
    result_e   result;
    data_len_t symbols;  // data symbols delivered
  } close_t;

  // STATUS

  typedef struct packed {
    logic [MetricWidth-1:0] metric;  // word 3
    logic [PhaseWidth-1:0] phase;  // word 2
    logic [AmpWidth-1:0] amplitude;
    logic signed [FreqWidth-1:0] freq;  // word 1
    logic signed [15:0] timing;  // 2^-8 sample
    logic [1:0] reserved;  // word 0
    data_len_t symbols;
    result_e result;
    carrier_t carrier;
    tag_t tag;
  } status_t;

  // RUN-TIME SETTINGS FROM THE REGISTERS

  typedef struct packed {
    logic [MaxCarriers-1:0] carrier_enable;
    logic [MfShiftWidth-1:0] mf_shift;
    logic [MfCoefs-1:0][CoefWidth-1:0] mf_coef;
    logic [Preambles-1:0][PreambleMax-1:0][1:0] preamble_symbols;  // bit 0 I sign, bit 1 Q sign
    logic [Preambles-1:0][SegmentsWidth-1:0] preamble_segments;
    logic [ThresholdWidth-1:0] threshold;
    logic [3:0] noise_shift;
    logic [MaxCarriers-1:0] noise_hold;
    logic [LoopShiftWidth-1:0] timing_kp;
    logic [LoopShiftWidth-1:0] timing_ki;
    logic [LoopShiftWidth-1:0] phase_kp;
    logic [LoopShiftWidth-1:0] phase_ki;
    logic [7:0] phase_limit;  // 8PSK phase error limit, steps of 256
    logic [2:0] phase_soft;  // QPSK reference slope, halves
  } settings_t;

  // CONSTANT FUNCTIONS

  function automatic int unsigned ring_words(gr_dmd_cfg_t cfg);
    return cfg.ring_samples / 2;
  endfunction

  // a - b > 0 in half-range arithmetic of the counter width
  function automatic logic index_after(index_t a, index_t b, int unsigned width);
    index_t difference = (a - b) & ((width >= 32) ? '1 : ((index_t'(1) << width) - 1));
    return difference != '0 && !difference[width-1];
  endfunction

endpackage
