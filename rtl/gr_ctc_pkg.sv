// Shared configuration, types and constant functions of the Glenrock-CTC decoder.
package gr_ctc_pkg;

  // RELEASE

  localparam logic [7:0] VersionMajor = 8'd1;
  localparam logic [7:0] VersionMinor = 8'd0;

  // BUILD CONFIGURATION

  typedef struct packed {
    int unsigned windows;       // SISO windows in the build (W)
    int unsigned n_max;         // largest block in couples
    logic [3:1]  code_fb;       // feedback taps on s1..s3
    logic [3:2]  code_b;        // input B into s2 and s3
    logic [3:0]  code_y;        // parity Y taps on u, s1..s3
    logic [3:0]  code_w;        // parity W taps on u, s1..s3
    bit          has_encoder;
    bit          has_dma;
    int unsigned ctx_depth;     // context queue entries
    int unsigned status_depth;  // status FIFO entries
  } gr_ctc_cfg_t;

  localparam gr_ctc_cfg_t GR_CFG_PAYLOAD = '{
      windows: 8,
      n_max: 4096,
      code_fb: 3'b101,
      code_b: 2'b11,
      code_y: 4'b1101,
      code_w: 4'b1001,
      has_encoder: 1'b1,
      has_dma: 1'b0,
      ctx_depth: 64,
      status_depth: 16
  };

  localparam gr_ctc_cfg_t GR_CFG_GATEWAY = '{
      windows: 16,
      n_max: 4096,
      code_fb: 3'b101,
      code_b: 2'b11,
      code_y: 4'b1101,
      code_w: 4'b1001,
      has_encoder: 1'b0,
      has_dma: 1'b1,
      ctx_depth: 64,
      status_depth: 16
  };

  // Default of every unit below the two tops, which a unit-by-unit layout elaborates alone
`ifdef GR_UNIT_GATEWAY
  localparam gr_ctc_cfg_t GR_CFG_UNIT = GR_CFG_GATEWAY;
`else
  localparam gr_ctc_cfg_t GR_CFG_UNIT = GR_CFG_PAYLOAD;
`endif

  // NAMED WIDTHS

  localparam int unsigned MaxWindows = 16;
  localparam int unsigned NMax = 4096;
  localparam int unsigned NMin = 16;
  localparam int unsigned LenWidth = 13;  // 0..4096
  localparam int unsigned CoupleWidth = 12;  // couple index 0..4095
  localparam int unsigned BankWidth = 4;
  localparam int unsigned WinCountWidth = 5;  // 1..16
  localparam int unsigned SoftWidth = 8;
  localparam int unsigned ExtWidth = 10;
  localparam int unsigned GammaWidth = 11;
  localparam int unsigned MetricWidth = 14;
  localparam int unsigned BndWidth = 12;
  localparam int unsigned NumStates = 8;
  localparam int unsigned SubWinLen = 32;
  localparam int unsigned SubWinWidth = 6;  // 1..32
  localparam int unsigned MaskWidth = 32;
  localparam int unsigned MaskLenWidth = 6;  // 1..32
  localparam int unsigned IterWidth = 5;  // 1..16
  localparam int unsigned HalfWidth = 6;  // 0..32
  localparam int unsigned ScaleWidth = 5;  // 1..16
  localparam int unsigned TagWidth = 8;
  localparam int unsigned SeqWidth = 8;
  localparam int unsigned SoftCountWidth = 15;  // up to 6 x 4096
  localparam int unsigned CrcWidth = 32;
  localparam int unsigned LutIndexWidth = 5;
  localparam int unsigned LutValueWidth = 3;  // correction 0..6
  localparam int unsigned AxisDataWidth = 64;
  localparam int unsigned AxisSoftLanes = AxisDataWidth / SoftWidth;
  localparam int unsigned InMemRdLatency = 2;  // request to data, input memory
  localparam int unsigned ExtRdCredits = 8;  // reads a window keeps outstanding
  localparam int unsigned DecRdLatency = 2;  // request to data, decision memory
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  typedef logic [LenWidth-1:0] len_t;
  typedef logic [CoupleWidth-1:0] couple_t;
  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [WinCountWidth-1:0] win_count_t;
  typedef logic signed [SoftWidth-1:0] soft_t;
  typedef logic signed [ExtWidth-1:0] ext_val_t;
  typedef logic signed [GammaWidth-1:0] gamma_t;
  typedef logic [MetricWidth-1:0] metric_t;
  typedef logic [LutValueWidth-1:0] lut_value_t;
  typedef logic signed [BndWidth-1:0] bnd_t;
  typedef logic [HalfWidth-1:0] half_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [SeqWidth-1:0] seq_t;

  typedef metric_t [NumStates-1:0] metric_vec_t;
  typedef bnd_t [NumStates-1:0] bnd_vec_t;

  // JOB CONTEXT AND RECORD

  typedef enum logic [1:0] {
    CRC_NONE = 2'd0,
    CRC_16   = 2'd1,
    CRC_32   = 2'd2
  } crc_mode_e;

  typedef struct packed {
    tag_t                    tag;
    logic                    reencode;
    logic                    early_stop;
    logic [1:0]              crc_mode;
    logic                    log_map;
    win_count_t              windows;
    logic [ScaleWidth-1:0]   scale;
    logic [IterWidth-1:0]    iterations;
    logic [MaskLenWidth-1:0] mask_len;
    logic [MaskWidth-1:0]    mask;
    couple_t                 p3;
    couple_t                 p2;
    couple_t                 p1;
    couple_t                 p0;
    len_t                    n;
  } ctx_t;

  // Couple position in (bank, offset) form: value = bank * L + offset, offset < L
  typedef struct packed {
    bank_t   bank;
    couple_t offset;
  } bo_addr_t;

  // Interleaver constants, every value in (bank, offset) form
  typedef struct packed {
    bo_addr_t [MaxWindows-1:0] win_start;  // P0 (w L + f_w - 1) mod N, first j read by window w
    bo_addr_t [3:0]            q_offset;   // (Q(r) + 1) mod N
    bo_addr_t                  step_down;  // (N - P0) mod N, j to j - 1
    bo_addr_t                  step_sub;   // 32 P0 mod N, j to j + 32
  } ilv_const_t;

  typedef struct packed {
    logic [CrcWidth-1:0] factor_full;  // x^(2L) mod G
    logic [CrcWidth-1:0] factor_last;  // x^(2 L_last) mod G
  } crc_const_t;

  typedef struct packed {
    logic config_error;
    logic input_short;
    logic input_long;
    logic aborted;
    logic input_missing;
    logic read_error;
    logic write_error;
  } job_flags_t;

  typedef struct packed {
    ctx_t                      ctx;
    seq_t                      seq;
    job_flags_t                flags;
    logic                      empty;       // travels without decoding
    logic                      in_buf;      // input memory half
    len_t                      win_len;     // L
    len_t                      last_len;    // L_last
    win_count_t                win_eff;     // W_eff
    logic [SubWinWidth-1:0]    first_sub;   // f, first sub-window of a full window
    logic [SubWinWidth-1:0]    first_last;  // f_last, first sub-window of the last window
    logic [SoftCountWidth-1:0] soft_count;  // expected soft values
    ilv_const_t                ilv;
    crc_const_t                crc;
  } job_t;

  // Job handed from the decoder core to the output stage
  typedef struct packed {
    job_t  job;
    logic  dec_buf;     // decision memory half holding the result
    half_t halves;      // halves run, 0 for an empty record
    logic  early_stop;
  } out_job_t;

  // STATUS WORD

  typedef struct packed {
    logic  reserved;
    logic  write_error;
    logic  read_error;
    logic  input_missing;
    logic  aborted;
    logic  input_long;
    logic  input_short;
    logic  config_error;
    logic  early_stop;
    logic  crc_pass;
    half_t halves;
    seq_t  seq;
    tag_t  tag;
  } status_t;

  // EXCHANGE WORD AND COUPLES

  typedef struct packed {
    logic [1:0] dec;  // {x1, x2}, natural orientation
    ext_val_t   v11;
    ext_val_t   v10;
    ext_val_t   v01;
  } ext_word_t;

  typedef struct packed {
    soft_t w2;
    soft_t y2;
    soft_t w1;
    soft_t y1;
    soft_t b;
    soft_t a;
  } couple_in_t;

  // UNIT INTERFACES

  // Window to input memory, private bank, fixed latency InMemRdLatency
  typedef struct packed {couple_t offset;} in_rd_req_t;

  typedef struct packed {couple_in_t couple;} in_rd_rsp_t;

  // Loader to input memory, two couples a cycle
  typedef struct packed {
    logic       buf_sel;
    bank_t      bank;
    couple_t    offset;   // even offset of the first couple
    logic [1:0] valid;    // per couple
    couple_in_t couple1;
    couple_in_t couple0;
  } in_wr_req_t;

  // Window to extrinsic memory, valid/ready, data back in request order
  typedef struct packed {bo_addr_t addr;} ext_rd_req_t;

  typedef struct packed {ext_word_t word;} ext_rd_rsp_t;

  typedef struct packed {
    bo_addr_t  addr;
    ext_word_t word;
  } ext_wr_req_t;

  // Iteration controller to window, held for the whole half
  typedef struct packed {
    logic                   interleaved;    // half type
    logic                   first_half;     // exchange reads replaced by zeros
    logic                   first_iter;     // boundary values replaced by zeros
    logic                   log_map;
    logic [ScaleWidth-1:0]  scale;
    logic [1:0]             crc_mode;
    logic                   crc_init_ones;  // window 0 only
    len_t                   win_len;        // this window's length
    logic [SubWinWidth-1:0] first_sub;      // this window's first sub-window length
  } win_cmd_t;

  typedef struct packed {
    logic                mismatch;  // a decision differed from the old one
    logic [CrcWidth-1:0] crc;       // remainder over the window's decisions
  } win_rsp_t;

  // Decision memory read by the output stage, 8 couples a word
  typedef struct packed {
    logic    buf_sel;
    bank_t   bank;
    couple_t offset; // multiple of 8
  } dec_rd_req_t;

  typedef struct packed {
    logic [15:0] bits;  // couple i in bits [2i+1:2i], x1 in the lower bit
  } dec_rd_rsp_t;

  // GATEWAY DMA

  localparam int unsigned AxiAddrWidth = 64;
  localparam int unsigned AxiDataWidth = 128;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned AxiLenWidth = 8;
  localparam int unsigned AxiMaxBeats = 16;  // longest burst
  localparam int unsigned AxiBeatBytes = AxiDataWidth / 8;
  localparam int unsigned DmaSlots = 8;  // jobs in flight, slot number is the tag
  localparam int unsigned DmaSlotWidth = $clog2(DmaSlots);
  localparam int unsigned DmaLenWidth = 16;  // input length in bytes
  localparam int unsigned DescBeats = 4;  // 64-byte descriptor
  localparam int unsigned DmaRdBursts = 4;  // input reads outstanding
  localparam int unsigned RingIndexWidth = 8;

  typedef logic [AxiAddrWidth-1:4] beat_addr_t;  // address of a 16-byte beat
  typedef logic [DmaSlotWidth-1:0] slot_t;
  typedef logic [RingIndexWidth-1:0] ring_index_t;

  // Per-job addresses kept from descriptor fetch to status write
  typedef struct packed {
    beat_addr_t             in_addr;
    logic [DmaLenWidth-1:0] in_len;
    beat_addr_t             out_addr;
    beat_addr_t             status_addr;
    logic                   post;
  } dma_slot_t;

  // Address request of a DMA unit, one burst
  typedef struct packed {
    beat_addr_t             addr;
    logic [AxiLenWidth-1:0] len;   // beats minus one
  } dma_addr_req_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic                    error;
    logic                    last;
  } dma_rd_beat_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } dma_wr_beat_t;

  // CODE FUNCTIONS

  // Next state, state packed as {s1, s2, s3}
  function automatic logic [2:0] code_next(gr_ctc_cfg_t cfg, logic [2:0] state, logic [1:0] z);
    logic u;
    logic a;
    logic b;
    a = z[1];
    b = z[0];
    u = a ^ b ^ (cfg.code_fb[1] & state[2]) ^ (cfg.code_fb[2] & state[1]) ^ (cfg.code_fb[3] & state[0]);
    return {u, state[2] ^ (cfg.code_b[2] & b), state[1] ^ (cfg.code_b[3] & b)};
  endfunction

  // Parity bits {y, w} of the transition
  function automatic logic [1:0] code_parity(gr_ctc_cfg_t cfg, logic [2:0] state, logic [1:0] z);
    logic u;
    logic [3:0] taps;
    u = z[1] ^ z[0] ^ (cfg.code_fb[1] & state[2]) ^ (cfg.code_fb[2] & state[1])
      ^ (cfg.code_fb[3] & state[0]);
    taps = {state[0], state[1], state[2], u};
    return {^(taps & cfg.code_y), ^(taps & cfg.code_w)};
  endfunction

  // Predecessor of state s' under input z
  function automatic logic [2:0] code_prev(gr_ctc_cfg_t cfg, logic [2:0] next_state, logic [1:0] z);
    logic [2:0] result;
    result = '0;
    for (int s = 0; s < NumStates; s++) begin
      if (code_next(cfg, 3'(s), z) == next_state) result = 3'(s);
    end
    return result;
  endfunction

  // Second traceback state: smallest state whose successors miss those of state 0
  function automatic logic [2:0] code_tb_state(gr_ctc_cfg_t cfg);
    logic [2:0] result;
    logic found;
    logic hit;
    result = '0;
    found  = 1'b0;
    for (int t = 1; t < NumStates; t++) begin
      hit = 1'b0;
      for (int z0 = 0; z0 < 4; z0++) begin
        for (int z1 = 0; z1 < 4; z1++) begin
          if (code_next(cfg, 3'd0, 2'(z0)) == code_next(cfg, 3'(t), 2'(z1))) hit = 1'b1;
        end
      end
      if (!hit && !found) begin
        result = 3'(t);
        found  = 1'b1;
      end
    end
    return result;
  endfunction

  // Correction table, round(8 ln(1 + exp(-d / 8))), zero from d = 22 on
  function automatic logic [2:0] max_star_lut(logic [LutIndexWidth-1:0] d);
    case (d)
      5'd0: return 3'd6;
      5'd1, 5'd2: return 3'd5;
      5'd3, 5'd4: return 3'd4;
      5'd5, 5'd6, 5'd7, 5'd8: return 3'd3;
      5'd9, 5'd10, 5'd11, 5'd12: return 3'd2;
      5'd13, 5'd14, 5'd15, 5'd16, 5'd17, 5'd18, 5'd19, 5'd20, 5'd21: return 3'd1;
      default: return 3'd0;
    endcase
  endfunction

  // Correction lut(|d|) of a modulo metric difference, zero once |d| reaches 32
  function automatic lut_value_t max_star_corr(metric_t diff, logic enable);
    logic                     negative;
    logic [LutIndexWidth-1:0] index;
    logic                     in_table;
    negative = diff[MetricWidth-1];
    index = negative ? LutIndexWidth'(-diff[LutIndexWidth-1:0]) : diff[LutIndexWidth-1:0];
    in_table = negative ? (&diff[MetricWidth-1:LutIndexWidth]) && (|diff[LutIndexWidth-1:0])
                        : ~|diff[MetricWidth-1:LutIndexWidth];
    return (enable && in_table) ? max_star_lut(index) : '0;
  endfunction

endpackage
