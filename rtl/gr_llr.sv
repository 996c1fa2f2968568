// A-posteriori values, extrinsic word, decision and per-window CRC of each couple.
module gr_llr
  import gr_ctc_pkg::*;
#(
  parameter gr_ctc_cfg_t CFG    = GR_CFG_UNIT,
  parameter type         info_t = logic         // carried from input to output unchanged
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              clear_i,          // abort
  input  logic                              start_i,          // new half, clears the results
  input  logic                              log_map_i,
  input  logic        [ScaleWidth-1:0]      scale_i,
  input  logic        [           1:0]      crc_mode_i,
  input  logic                              crc_init_ones_i,
  input  logic                              crc_enable_i,     // natural half
  // couple metrics
  input  logic                              valid_i,
  input  metric_vec_t                       alpha_i,          // alpha[k]
  input  metric_vec_t                       beta_i,           // beta[k+1]
  input  metric_t     [           1:0][3:0] sum_i,            // m(z) of states 0 and t
  input  gamma_t      [           3:0][3:0] gamma_i,
  input  ext_val_t    [           3:1]      intrinsic_i,
  input  logic        [           1:0]      old_dec_i,        // couple orientation
  input  logic                              swap_i,
  input  info_t                             info_i,
  // exchange word, natural orientation
  output logic                              valid_o,
  output ext_word_t                         word_o,
  output logic        [           1:0]      dec_o,            // natural orientation
  output info_t                             info_o,
  output logic                              mismatch_o,
  output logic        [  CrcWidth-1:0]      crc_o
);

  localparam logic [2:0] TbState = code_tb_state(CFG);
  localparam int unsigned LlrWidth = 16;  // t(s, z) and the max* tree
  localparam int unsigned ExtrWidth = 18;  // apo and unscaled extrinsic
  localparam int unsigned ProductWidth = ExtrWidth + ScaleWidth + 1;
  localparam int unsigned SumWidth = ProductWidth - 4 + 1;
  localparam int unsigned NearLimit = 2 ** LutIndexWidth - 1;
  localparam logic [15:0] Crc16Poly = 16'h1021;
  localparam logic [31:0] Crc32Poly = 32'h04C1_1DB7;

  typedef logic signed [MetricWidth-1:0] norm_t;
  typedef logic signed [LlrWidth-1:0] llr_t;
  typedef logic signed [ExtrWidth-1:0] extr_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [SumWidth-1:0] scaled_t;

  typedef struct packed {
    gamma_t [3:1]   base;       // apr(z) + in(z), the gamma of parity 00
    ext_val_t [3:1] intrinsic;
    logic [1:0]     old_dec;
    logic           swap;
    info_t          info;
  } side_t;

  typedef struct packed {
    ext_val_t [3:1] intrinsic;
    logic [1:0]     old_dec;
    logic           swap;
    info_t          info;
  } late_side_t;

  // Exact max* of two integers. The table is zero from 22 on, so the correction needs only the
  // low five bits of the distance and whether it reaches 32.
  function automatic llr_t max_star(llr_t x, llr_t y, logic enable);
    llr_t                     diff;
    logic                     y_wins;
    logic                     far;
    logic [LutIndexWidth-1:0] near;
    diff   = x - y;
    y_wins = diff[LlrWidth-1];
    far    = y_wins ? diff < -llr_t'(NearLimit) : diff > llr_t'(NearLimit);
    near   = y_wins ? -diff[LutIndexWidth-1:0] : diff[LutIndexWidth-1:0];
    return (y_wins ? y : x) + (enable && !far ? llr_t'(max_star_lut(near)) : '0);
  endfunction

  function automatic ext_val_t sat10(scaled_t value);
    if (value > scaled_t'(511)) return ext_val_t'(511);
    if (value < scaled_t'(-512)) return ext_val_t'(-512);
    return ext_val_t'(value);
  endfunction

  function automatic logic [CrcWidth-1:0] crc_bit(logic [CrcWidth-1:0] crc, logic data, logic wide);
    logic                feedback;
    logic [CrcWidth-1:0] result;
    feedback = data ^ (wide ? crc[31] : crc[15]);
    result   = crc << 1;
    if (!wide) result[31:16] = '0;
    if (feedback) result ^= wide ? Crc32Poly : CrcWidth'(Crc16Poly);
    return result;
  endfunction

  // STAGE 0: INPUT REGISTERS

  logic                   valid0_q;
  metric_vec_t            alpha0_q;
  metric_vec_t            beta0_q;
  metric_t     [1:0][3:0] sum0_q;
  gamma_t      [3:0][3:0] gamma0_q;
  side_t                  side0_q;

  // Data registers load every cycle and the valid bits qualify them, which saves a hold mux a
  // bit.
  always_ff @(posedge clk_i) begin
    alpha0_q <= alpha_i;
    beta0_q <= beta_i;
    sum0_q <= sum_i;
    gamma0_q <= gamma_i;
    side0_q <= '{
        base: {gamma_i[3][0], gamma_i[2][0], gamma_i[1][0]},
        intrinsic: intrinsic_i,
        old_dec: old_dec_i,
        swap: swap_i,
        info: info_i
    };
  end

  // STAGE 1: NORMALIZED TERMS

  // Alpha and beta are normalized to state 0 modulo 2^14 and the gamma + beta sums are formed
  // from the normalized beta, which is exact inside the modulo bound. Only then are they
  // widened.
  norm_t [NumStates-1:0] alpha_norm;
  norm_t [NumStates-1:0] beta_norm;
  llr_t [3:0][NumStates-1:0] term;

  assign alpha_norm[0] = '0;
  assign beta_norm[0]  = '0;
  for (genvar s = 1; s < NumStates; s++) begin : g_norm
    assign alpha_norm[s] = norm_t'(alpha0_q[s] - alpha0_q[0]);
    assign beta_norm[s]  = norm_t'(beta0_q[s] - beta0_q[0]);
  end

  for (genvar s = 0; s < NumStates; s++) begin : g_term_state
    for (genvar z = 0; z < 4; z++) begin : g_term_input
      localparam logic [2:0] Next = code_next(CFG, 3'(s), 2'(z));
      localparam logic [1:0] Parity = code_parity(CFG, 3'(s), 2'(z));

      norm_t sum_norm;

      if (s == 0) begin : g_unit0
        assign sum_norm = norm_t'(sum0_q[0][z] - beta0_q[0]);
      end else if (s == int'(TbState)) begin : g_unit1
        assign sum_norm = norm_t'(sum0_q[1][z] - beta0_q[0]);
      end else begin : g_other
        assign sum_norm = beta_norm[Next] + norm_t'(gamma0_q[z][Parity]);
      end

      assign term[z][s] = llr_t'(alpha_norm[s]) + llr_t'(sum_norm);
    end
  end

  logic                       valid1_q;
  llr_t  [3:0][NumStates-1:0] term1_q;
  side_t                      side1_q;

  always_ff @(posedge clk_i) begin
    term1_q <= term;
    side1_q <= side0_q;
  end

  // STAGE 2: FIRST TREE LEVEL

  // One level of the max* tree a stage, since two levels in one cycle leave no margin at the
  // slow corner.
  llr_t [3:0][3:0] pair;

  always_comb begin
    for (int z = 0; z < 4; z++) begin
      for (int p = 0; p < 4; p++) begin
        pair[z][p] = max_star(term1_q[z][2*p], term1_q[z][2*p+1], log_map_i);
      end
    end
  end

  logic             valid2_q;
  llr_t  [3:0][3:0] pair2_q;
  side_t            side2_q;

  always_ff @(posedge clk_i) begin
    pair2_q <= pair;
    side2_q <= side1_q;
  end

  // STAGE 3: SECOND TREE LEVEL

  llr_t [3:0][1:0] quarter;

  always_comb begin
    for (int z = 0; z < 4; z++) begin
      quarter[z][0] = max_star(pair2_q[z][0], pair2_q[z][1], log_map_i);
      quarter[z][1] = max_star(pair2_q[z][2], pair2_q[z][3], log_map_i);
    end
  end

  logic             valid3_q;
  llr_t  [3:0][1:0] quarter3_q;
  side_t            side3_q;

  always_ff @(posedge clk_i) begin
    quarter3_q <= quarter;
    side3_q    <= side2_q;
  end

  // STAGE 4: LAST TREE LEVEL

  llr_t [3:0] total;

  always_comb begin
    for (int z = 0; z < 4; z++) begin
      total[z] = max_star(quarter3_q[z][0], quarter3_q[z][1], log_map_i);
    end
  end

  logic        valid4_q;
  llr_t  [3:0] total4_q;
  side_t       side4_q;

  always_ff @(posedge clk_i) begin
    total4_q <= total;
    side4_q  <= side3_q;
  end

  // STAGE 5: EXTRINSIC AND DECISION

  extr_t [3:1] extrinsic;
  logic  [1:0] decision;

  // The gamma of every term of z holds apr(z) + in(z), so the extrinsic is apo(z) less that
  // base. The decision compares apo(z) against apo(0) = 0, and ties go to the smaller z, so a
  // later candidate wins only when strictly larger.
  always_comb begin
    extr_t [3:1] apo;
    logic        upper_low;  // z = 1 beats z = 0
    logic        upper_high;  // z = 3 beats z = 2
    extr_t       best_low;
    extr_t       best_high;
    for (int z = 1; z < 4; z++) begin
      apo[z] = extr_t'(total4_q[z]) - extr_t'(total4_q[0]);
      extrinsic[z] = apo[z] - extr_t'(side4_q.base[z]);
    end

    upper_low  = apo[1] > extr_t'(0);
    upper_high = apo[3] > apo[2];
    best_low   = upper_low ? apo[1] : extr_t'(0);
    best_high  = upper_high ? apo[3] : apo[2];
    if (best_high > best_low) decision = {1'b1, upper_high};
    else decision = {1'b0, upper_low};
  end

  logic             valid5_q;
  extr_t      [3:1] extrinsic5_q;
  logic       [1:0] decision5_q;
  late_side_t       side5_q;

  always_ff @(posedge clk_i) begin
    extrinsic5_q <= extrinsic;
    decision5_q <= decision;
    side5_q <= '{
        intrinsic: side4_q.intrinsic,
        old_dec: side4_q.old_dec,
        swap: side4_q.swap,
        info: side4_q.info
    };
  end

  // STAGE 6: SCALING AND WORD

  ext_val_t  [3:1] value;
  ext_word_t       word;
  logic      [1:0] dec_natural;

  always_comb begin
    product_t product;
    scaled_t  scaled;
    for (int z = 1; z < 4; z++) begin
      product  = product_t'(extrinsic5_q[z]) * product_t'($signed({1'b0, scale_i}));
      scaled   = scaled_t'((product + product_t'(8)) >>> 4);
      value[z] = sat10(scaled + scaled_t'(side5_q.intrinsic[z]));
    end

    word = '{dec: decision5_q, v11: value[3], v10: value[2], v01: value[1]};
    if (side5_q.swap) begin
      word.v01 = value[2];
      word.v10 = value[1];
      word.dec = {decision5_q[0], decision5_q[1]};
    end
    dec_natural = word.dec;
  end

  logic            valid6_q;
  ext_word_t       word6_q;
  logic      [1:0] dec6_q;
  info_t           info6_q;

  always_ff @(posedge clk_i) begin
    word6_q <= word;
    dec6_q  <= dec_natural;
    info6_q <= side5_q.info;
  end

  // PIPELINE VALIDS

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid0_q <= 1'b0;
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
      valid3_q <= 1'b0;
      valid4_q <= 1'b0;
      valid5_q <= 1'b0;
      valid6_q <= 1'b0;
    end else if (clear_i) begin
      valid0_q <= 1'b0;
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
      valid3_q <= 1'b0;
      valid4_q <= 1'b0;
      valid5_q <= 1'b0;
      valid6_q <= 1'b0;
    end else begin
      valid0_q <= valid_i;
      valid1_q <= valid0_q;
      valid2_q <= valid1_q;
      valid3_q <= valid2_q;
      valid4_q <= valid3_q;
      valid5_q <= valid4_q;
      valid6_q <= valid5_q;
    end
  end

  assign valid_o = valid6_q;
  assign word_o  = word6_q;
  assign dec_o   = dec6_q;
  assign info_o  = info6_q;

  // MISMATCH AND CRC

  logic                mismatch_q;
  logic [CrcWidth-1:0] crc_q;
  logic                crc_wide;
  logic                crc_on;

  assign crc_wide = crc_mode_i == CRC_32;
  assign crc_on   = crc_enable_i && (crc_mode_i == CRC_16 || crc_mode_i == CRC_32);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mismatch_q <= 1'b0;
      crc_q      <= '0;
    end else if (start_i) begin
      mismatch_q <= 1'b0;
      crc_q      <= '0;
      if (crc_init_ones_i && crc_on) crc_q <= crc_wide ? '1 : CrcWidth'(16'hFFFF);
    end else if (valid5_q && !clear_i) begin
      if (decision5_q != side5_q.old_dec) mismatch_q <= 1'b1;
      if (crc_on)
        crc_q <= crc_bit(crc_bit(crc_q, dec_natural[1], crc_wide), dec_natural[0], crc_wide);
    end
  end

  assign mismatch_o = mismatch_q;
  assign crc_o = crc_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  // Inside the modulo bound the normalized terms stay within 12,307 and the scaled
  // extrinsic before saturation within 17 bits.
  localparam int TermBound = 12307;

  logic terms_bounded;

  always_comb begin
    terms_bounded = 1'b1;
    for (int z = 0; z < 4; z++) begin
      for (int s = 0; s < NumStates; s++) begin
        if (int'(term1_q[z][s]) > TermBound || int'(term1_q[z][s]) < -TermBound) begin
          terms_bounded = 1'b0;
        end
      end
    end
  end

  a_llr_terms_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid1_q |-> terms_bounded)
  else $error("a-posteriori term beyond the modulo bound");

  a_llr_no_start_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> !(valid0_q || valid1_q || valid2_q || valid3_q || valid4_q || valid5_q))
  else $error("half started with couples in the LLR pipeline");
`endif

endmodule
