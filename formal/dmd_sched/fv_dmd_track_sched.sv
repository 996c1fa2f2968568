// Formal harness of the tracker's scheduler at a small build against free inputs.
module fv_dmd_track_sched
  import gr_dmd_pkg::*;
#(
  parameter  int unsigned CARRIERS   = 3,
  localparam int unsigned Rest       = MfRateGap - 1,
  localparam int unsigned CarrierIdx = (CARRIERS > 1) ? $clog2(CARRIERS) : 1
) (
  input logic              clk_i,
  input logic              start_valid_i,
  input carrier_t          start_carrier_i,
  input index_t            start_position_i,
  input logic              abort_valid_i,
  input carrier_t          abort_carrier_i,
  input result_e           abort_result_i,
  input logic              written_valid_i,
  input carrier_t          written_carrier_i,
  input index_t            written_word_i,
  input logic              credit_i,
  input logic              last_valid_i,
  input carrier_t          last_carrier_i,
  input logic              depth_valid_i,
  input carrier_t          depth_carrier_i,
  input logic signed [2:0] depth_i
);

  // A six-bit counter and a 16-sample ring keep the word distance small, with the overrun
  // limit (7 words) still inside half the word range.
  localparam gr_dmd_cfg_t Cfg = '{
      carriers: CARRIERS,
      counter_width: 6,
      plan_depth: 4,
      ring_samples: 16,
      status_depth: 64,
      out_depth: 32
  };
  localparam int unsigned WordWidth = Cfg.counter_width - 1;

  typedef logic [WordWidth-1:0] word_t;
  typedef logic [CARRIERS-1:0] mask_t;

  // RESET

  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // DESIGN

  logic                        start_take;
  logic                        pick_valid;
  carrier_t                    pick_carrier;
  logic                        pick_fill;
  logic                        pick_symbol;
  logic                        pick_end;
  logic                        pick_read;
  logic signed [          2:0] pick_depth;
  logic        [WordWidth-1:0] pick_word;
  result_e                     pick_result;

  gr_dmd_track_sched #(
    .CFG(Cfg)
  ) dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .start_valid_i    (start_valid_i),
    .start_carrier_i  (start_carrier_i),
    .start_position_i (start_position_i),
    .start_take_o     (start_take),
    .abort_valid_i    (abort_valid_i),
    .abort_carrier_i  (abort_carrier_i),
    .abort_result_i   (abort_result_i),
    .written_valid_i  (written_valid_i),
    .written_carrier_i(written_carrier_i),
    .written_word_i   (written_word_i),
    .credit_i         (credit_i),
    .pick_valid_o     (pick_valid),
    .pick_carrier_o   (pick_carrier),
    .pick_fill_o      (pick_fill),
    .pick_symbol_o    (pick_symbol),
    .pick_end_o       (pick_end),
    .pick_read_o      (pick_read),
    .pick_depth_o     (pick_depth),
    .pick_word_o      (pick_word),
    .pick_result_o    (pick_result),
    .last_valid_i     (last_valid_i),
    .last_carrier_i   (last_carrier_i),
    .depth_valid_i    (depth_valid_i),
    .depth_carrier_i  (depth_carrier_i),
    .depth_i          (depth_i)
  );

  // INPUT PROTOCOLS

  // Ring reports name a real carrier, the depth after a visit stays in its range, and the
  // last-symbol notice comes only for a carrier that holds a burst.
  mask_t holds_q;  // carriers holding a burst, kept from the ports alone

  always_comb begin
    if (rst_ni) begin
      if (written_valid_i) assume (32'(written_carrier_i) < CARRIERS);
      if (depth_valid_i) assume (depth_i >= -3'sd1 && depth_i <= 3'sd3);
      if (last_valid_i) begin
        assume (32'(last_carrier_i) < CARRIERS);
        assume (holds_q[CarrierIdx'(last_carrier_i)]);
      end
    end
  end

  // REFERENCE STATE

  // Carriers touched (picked or started) and starts taken in each of the last 7 cycles, and
  // per carrier the newest word the ring reported at least two cycles ago.
  mask_t touched;
  mask_t touched_q[Rest];
  logic started_last_q[Rest];
  word_t written_q[CARRIERS];
  word_t written_old_q[CARRIERS];
  mask_t recent;
  logic start_recent;

  always_comb begin
    touched = '0;
    if (pick_valid) touched[CarrierIdx'(pick_carrier)] = 1'b1;
    if (start_take) touched[CarrierIdx'(start_carrier_i)] = 1'b1;
    recent = '0;
    start_recent = 1'b0;
    for (int unsigned lag = 0; lag < Rest; lag++) begin
      recent = recent | touched_q[lag];
      start_recent = start_recent || started_last_q[lag];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      holds_q <= '0;
      for (int unsigned lag = 0; lag < Rest; lag++) begin
        touched_q[lag] <= '0;
        started_last_q[lag] <= 1'b0;
      end
      for (int unsigned c = 0; c < CARRIERS; c++) begin
        written_q[c] <= '1;
        written_old_q[c] <= '1;
      end
    end else begin
      touched_q[0] <= touched;
      started_last_q[0] <= start_take;
      for (int unsigned lag = 1; lag < Rest; lag++) begin
        touched_q[lag] <= touched_q[lag-1];
        started_last_q[lag] <= started_last_q[lag-1];
      end
      for (int unsigned c = 0; c < CARRIERS; c++) begin
        written_old_q[c] <= written_q[c];
        if (written_valid_i && written_carrier_i == carrier_t'(c)) begin
          written_q[c] <= word_t'(written_word_i);
        end
        if (pick_valid && pick_end && pick_carrier == carrier_t'(c)) holds_q[c] <= 1'b0;
        if (last_valid_i && last_carrier_i == carrier_t'(c)) holds_q[c] <= 1'b0;
        if (start_take && start_carrier_i == carrier_t'(c)) holds_q[c] <= 1'b1;
      end
    end
  end

  // Ready by the scheduling rules, with the burst's ending flag and read depth taken from
  // the design, and the picks of other carriers while a carrier stays ready
  typedef logic [1:0] passed_t;

  mask_t   ready;
  passed_t passed_q[CARRIERS];

  for (genvar c = 0; c < CARRIERS; c++) begin : g_ready
    word_t ahead;

    assign ahead = written_old_q[c] - dut.word_q[c];
    assign ready[c] = holds_q[c] && !recent[c] && credit_i &&
        (dut.ending_q[c] || dut.depth_q[c] > 3'sd2 || !ahead[WordWidth-1]);

    always_ff @(posedge clk_i) begin
      if (!rst_ni || !ready[c] || touched[c]) passed_q[c] <= '0;
      else if (pick_valid) passed_q[c] <= passed_q[c] + 1'b1;
    end
  end

  // PROPERTIES

  word_t pick_ahead;
  logic  start_free;

  assign pick_ahead = written_old_q[CarrierIdx'(pick_carrier)] - pick_word;
  assign start_free = start_valid_i && 32'(start_carrier_i) < CARRIERS &&
      !holds_q[CarrierIdx'(start_carrier_i)] && !recent[CarrierIdx'(start_carrier_i)] &&
      !start_recent;

  always_comb begin
    if (rst_ni) begin
      // Spacing: no carrier touched twice within 8 cycles, at most one touched a cycle
      assert ((touched & recent) == '0);
      assert (!(pick_valid && start_take));

      // A pick only for an eligible carrier
      if (pick_valid) begin
        assert (32'(pick_carrier) < CARRIERS);
        assert (holds_q[CarrierIdx'(pick_carrier)]);
        assert (credit_i);
        assert (32'(pick_fill) + 32'(pick_symbol) + 32'(pick_end) == 1);
      end
      if (pick_read) assert (!pick_ahead[WordWidth-1]);

      // Starts: exactly when the rules allow one
      assert (start_take == start_free);

      // Progress: a cycle with a ready carrier and no start picks, and a carrier that stays
      // ready sees fewer than CARRIERS picks of others before its own
      if (ready != '0 && !start_take) assert (pick_valid);
      for (int unsigned c = 0; c < CARRIERS; c++) assert (32'(passed_q[c]) < CARRIERS);
    end
  end

  // REACHABILITY

`ifdef FV_COVER
  always_comb begin
    if (rst_ni) begin
      for (int unsigned c = 0; c < CARRIERS; c++) begin
        cover (pick_valid && pick_end && pick_carrier == carrier_t'(c));
        cover (pick_read && pick_carrier == carrier_t'(c) && dut.has_word[c]);
      end
      cover (pick_symbol && start_recent);
      cover (passed_q[0] != '0 && ready[0]);
      cover (dut.result_q[1] == ResOverrun && dut.ending_q[1]);
    end
  end
`endif

endmodule
