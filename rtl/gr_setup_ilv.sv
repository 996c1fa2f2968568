// Interleaver constants and window starts of a job in (bank, offset) form.
module gr_setup_ilv
  import gr_ctc_pkg::*;
#(
  parameter gr_ctc_cfg_t CFG = GR_CFG_UNIT
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         clear_i,
  input  logic                         start_i,
  input  len_t                         n_i,                // held from start to the last window
  input  couple_t                      p0_i,
  input  couple_t                      p1_i,
  input  couple_t                      p2_i,
  input  couple_t                      p3_i,
  input  logic                         len_done_i,
  // A legal L fits the bank depth, so its top bits are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  input  len_t                         win_len_i,          // L, valid with len_done_i
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic       [SubWinWidth-1:0] first_sub_i,        // f, valid with len_done_i
  input  logic                         shape_done_i,
  input  logic       [SubWinWidth-1:0] first_last_i,       // f_last, valid with shape_done_i
  // job record
  input  logic                         record_len_i,       // L is in the record
  input  len_t                         record_win_len_i,
  input  len_t                         record_last_len_i,
  input  win_count_t                   record_win_eff_i,
  // constants, one at a time into the record
  output logic                         step_down_valid_o,
  output logic                         step_sub_valid_o,
  output logic                         q1_valid_o,
  output logic                         q2_valid_o,
  output logic                         q3_valid_o,
  output bo_addr_t                     const_o,
  output logic                         consts_done_o,      // level
  // window starts, one window a cycle while chain_run_i is high
  output logic                         chain_ready_o,      // level
  input  logic                         chain_run_i,
  output bank_t                        chain_window_o,
  output bo_addr_t                     chain_start_o,
  output logic                         chain_last_o
);

  localparam int unsigned BankDepth = CFG.n_max / CFG.windows;
  localparam int unsigned LenBoundWidth = $clog2(BankDepth + 1);
  localparam int unsigned SubOffsetWidth = SubWinWidth - 1;  // f - 1 <= 31

  // Const converter items
  typedef enum logic [2:0] {
    ItemStepDown,
    ItemStepSub,
    ItemQ1,
    ItemQ2,
    ItemQ3,
    ConstItems
  } const_item_e;

  // Chain converter items
  typedef enum logic [1:0] {
    ItemFirst,
    ItemLast,
    ItemWindowStep,
    ChainItems
  } chain_item_e;

  localparam int unsigned ConstIndexWidth = $clog2(ConstItems + 1);
  localparam int unsigned ChainIndexWidth = $clog2(ChainItems + 1);

  logic have_step_sub_q;
  logic have_first_q;
  logic have_last_q;
  logic have_window_step_q;

  // MODULAR PRODUCTS OF P0

  logic step_sub_done;
  len_t step_sub;
  logic first_done;
  len_t first_product;
  logic last_done;
  len_t last_product;
  logic window_step_done;
  len_t window_step;

  gr_seq_mulmod #(
    .VALUE_WIDTH     (LenWidth),
    .MULTIPLIER_WIDTH(SubWinWidth)
  ) u_step_sub (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (clear_i),
    .start_i       (start_i),
    .multiplicand_i(len_t'(p0_i)),
    .multiplier_i  (SubWinWidth'(SubWinLen)),
    .modulus_i     (n_i),
    .done_o        (step_sub_done),
    .product_o     (step_sub)
  );

  gr_seq_mulmod #(
    .VALUE_WIDTH     (LenWidth),
    .MULTIPLIER_WIDTH(SubOffsetWidth)
  ) u_first (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (clear_i),
    .start_i       (len_done_i),
    .multiplicand_i(len_t'(p0_i)),
    .multiplier_i  (SubOffsetWidth'(first_sub_i - 1'b1)),
    .modulus_i     (n_i),
    .done_o        (first_done),
    .product_o     (first_product)
  );

  gr_seq_mulmod #(
    .VALUE_WIDTH     (LenWidth),
    .MULTIPLIER_WIDTH(SubOffsetWidth)
  ) u_last (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (clear_i),
    .start_i       (shape_done_i),
    .multiplicand_i(len_t'(p0_i)),
    .multiplier_i  (SubOffsetWidth'(first_last_i - 1'b1)),
    .modulus_i     (n_i),
    .done_o        (last_done),
    .product_o     (last_product)
  );

  // A legal L fits the bank depth, so the multiplier takes only that many bits.
  gr_seq_mulmod #(
    .VALUE_WIDTH     (LenWidth),
    .MULTIPLIER_WIDTH(LenBoundWidth)
  ) u_window_step (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (clear_i),
    .start_i       (len_done_i),
    .multiplicand_i(len_t'(p0_i)),
    .multiplier_i  (LenBoundWidth'(win_len_i)),
    .modulus_i     (n_i),
    .done_o        (window_step_done),
    .product_o     (window_step)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_step_sub_q    <= 1'b0;
      have_first_q       <= 1'b0;
      have_last_q        <= 1'b0;
      have_window_step_q <= 1'b0;
    end else if (clear_i) begin
      have_step_sub_q    <= 1'b0;
      have_first_q       <= 1'b0;
      have_last_q        <= 1'b0;
      have_window_step_q <= 1'b0;
    end else begin
      if (step_sub_done) have_step_sub_q <= 1'b1;
      if (first_done) have_first_q <= 1'b1;
      if (last_done) have_last_q <= 1'b1;
      if (window_step_done) have_window_step_q <= 1'b1;
    end
  end

  // CONSTANTS IN (BANK, OFFSET) FORM

  logic     [         LenWidth:0] q1_sum;
  logic     [         LenWidth:0] q3_sum;
  len_t                           q2_sum;
  len_t     [     ConstItems-1:0] const_items;
  logic     [     ConstItems-1:0] const_ready;
  logic                           const_valid;
  logic     [ConstIndexWidth-1:0] const_index;
  len_t     [     ChainItems-1:0] chain_items;
  logic     [     ChainItems-1:0] chain_ready;
  logic                           chain_valid;
  logic     [ChainIndexWidth-1:0] chain_index;
  bo_addr_t                       chain_result;

  // (Q(r) + 1) mod N with Q(1) = N/2 + P1, Q(2) = P2 and Q(3) = N/2 + P3
  assign q1_sum = (LenWidth + 1)'(n_i >> 1) + (LenWidth + 1)'(p1_i) + 1'b1;
  assign q2_sum = len_t'(p2_i) + 1'b1;
  assign q3_sum = (LenWidth + 1)'(n_i >> 1) + (LenWidth + 1)'(p3_i) + 1'b1;

  always_comb begin
    const_items[ItemStepDown] = n_i - len_t'(p0_i);
    const_items[ItemStepSub] = step_sub;
    const_items[ItemQ1] = len_t'((q1_sum >= (LenWidth + 1)'(n_i)) ? q1_sum - n_i : q1_sum);
    const_items[ItemQ2] = (q2_sum == n_i) ? '0 : q2_sum;
    const_items[ItemQ3] = len_t'((q3_sum >= (LenWidth + 1)'(n_i)) ? q3_sum - n_i : q3_sum);
    const_ready = '1;
    const_ready[ItemStepSub] = have_step_sub_q;
  end

  gr_bo_convert #(
    .ITEMS(int'(ConstItems))
  ) u_const_convert (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (clear_i),
    .enable_i      (record_len_i),
    .win_len_i     (record_win_len_i),
    .item_ready_i  (const_ready),
    .item_i        (const_items),
    .result_valid_o(const_valid),
    .result_index_o(const_index),
    .result_o      (const_o),
    .done_o        (consts_done_o)
  );

  assign step_down_valid_o = const_valid && const_item_e'(const_index) == ItemStepDown;
  assign step_sub_valid_o = const_valid && const_item_e'(const_index) == ItemStepSub;
  assign q1_valid_o = const_valid && const_item_e'(const_index) == ItemQ1;
  assign q2_valid_o = const_valid && const_item_e'(const_index) == ItemQ2;
  assign q3_valid_o = const_valid && const_item_e'(const_index) == ItemQ3;

  always_comb begin
    chain_items[ItemFirst] = first_product;
    chain_items[ItemLast] = last_product;
    chain_items[ItemWindowStep] = window_step;
    chain_ready[ItemFirst] = have_first_q;
    chain_ready[ItemLast] = have_last_q;
    chain_ready[ItemWindowStep] = have_window_step_q;
  end

  gr_bo_convert #(
    .ITEMS(int'(ChainItems))
  ) u_chain_convert (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (clear_i),
    .enable_i      (record_len_i),
    .win_len_i     (record_win_len_i),
    .item_ready_i  (chain_ready),
    .item_i        (chain_items),
    .result_valid_o(chain_valid),
    .result_index_o(chain_index),
    .result_o      (chain_result),
    .done_o        (chain_ready_o)
  );

  // WINDOW STARTS

  // Window w starts its interleaved half at j = wL + f_w - 1, so its start is the running
  // sum of P0 L mod N plus P0 (f_w - 1) mod N.
  bo_addr_t first_bo_q;
  bo_addr_t last_bo_q;
  bo_addr_t window_step_bo_q;
  bo_addr_t chain_base_q;
  bank_t    chain_window_q;
  bo_addr_t chain_next_base;

  assign chain_last_o = win_count_t'(chain_window_q) == record_win_eff_i - 1'b1;

  gr_bo_add u_chain_base_add (
    .a_i       (chain_base_q),
    .b_i       (window_step_bo_q),
    .win_len_i (record_win_len_i),
    .last_len_i(record_last_len_i),
    .win_eff_i (record_win_eff_i),
    .sum_o     (chain_next_base)
  );

  gr_bo_add u_chain_start_add (
    .a_i       (chain_base_q),
    .b_i       (chain_last_o ? last_bo_q : first_bo_q),
    .win_len_i (record_win_len_i),
    .last_len_i(record_last_len_i),
    .win_eff_i (record_win_eff_i),
    .sum_o     (chain_start_o)
  );

  always_ff @(posedge clk_i) begin
    if (chain_valid) begin
      case (chain_item_e'(chain_index))
        ItemFirst: first_bo_q <= chain_result;
        ItemLast:  last_bo_q <= chain_result;
        default:   window_step_bo_q <= chain_result;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_window_q <= '0;
      chain_base_q   <= '0;
    end else if (!chain_run_i) begin
      chain_window_q <= '0;
      chain_base_q   <= '0;
    end else begin
      chain_window_q <= chain_window_q + 1'b1;
      chain_base_q   <= chain_next_base;
    end
  end

  assign chain_window_o = chain_window_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_chain_after_conversions :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chain_run_i |-> chain_ready_o);

  a_chain_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chain_run_i |-> win_count_t'(chain_window_q) < record_win_eff_i);
`endif

endmodule
