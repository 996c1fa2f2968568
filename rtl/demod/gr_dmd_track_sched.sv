// Tracker scheduler: per-carrier burst state, ring progress and the round-robin pick.
module gr_dmd_track_sched #(
  parameter  gr_dmd_pkg::gr_dmd_cfg_t CFG        = gr_dmd_pkg::GR_DMD_CFG,
  localparam int unsigned             WordWidth  = CFG.counter_width - 1,
  localparam int unsigned             CarrierIdx = (CFG.carriers > 1) ? $clog2(CFG.carriers) : 1
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  // start of a burst
  input  logic                                 start_valid_i,
  input  gr_dmd_pkg::carrier_t                 start_carrier_i,
  input  gr_dmd_pkg::index_t                   start_position_i,
  output logic                                 start_take_o,
  // abort of a burst
  input  logic                                 abort_valid_i,
  input  gr_dmd_pkg::carrier_t                 abort_carrier_i,
  input  gr_dmd_pkg::result_e                  abort_result_i,
  // ring progress
  input  logic                                 written_valid_i,
  input  gr_dmd_pkg::carrier_t                 written_carrier_i,
  input  gr_dmd_pkg::index_t                   written_word_i,
  // room in the output queue for one more visit
  input  logic                                 credit_i,
  // visit picked this cycle
  output logic                                 pick_valid_o,
  output gr_dmd_pkg::carrier_t                 pick_carrier_o,
  output logic                                 pick_fill_o,
  output logic                                 pick_symbol_o,
  output logic                                 pick_end_o,
  output logic                                 pick_read_o,
  output logic signed          [          2:0] pick_depth_o,
  output logic                 [WordWidth-1:0] pick_word_o,
  output gr_dmd_pkg::result_e                  pick_result_o,
  // the visit of a burst's last symbol has started
  input  logic                                 last_valid_i,
  input  gr_dmd_pkg::carrier_t                 last_carrier_i,
  // read depth after a visit
  input  logic                                 depth_valid_i,
  input  gr_dmd_pkg::carrier_t                 depth_carrier_i,
  input  logic signed          [          2:0] depth_i
);

  import gr_dmd_pkg::*;

  localparam int unsigned Carriers = CFG.carriers;
  localparam int unsigned Spacing = MfRateGap - 1;  // cycles a carrier rests after a pick
  localparam int unsigned OverrunWords = ring_words(CFG) - 1;

  typedef logic [WordWidth-1:0] word_t;
  typedef logic signed [2:0] depth_t;
  typedef logic [2:0] rest_t;

  logic    [  Carriers-1:0] active_q;
  logic    [  Carriers-1:0] ending_q;
  result_e                  result_q       [Carriers];
  depth_t                   depth_q        [Carriers];
  word_t                    word_q         [Carriers];
  word_t                    written_q      [Carriers];
  rest_t                    rest_q         [Carriers];
  rest_t                    start_rest_q;

  logic    [  Carriers-1:0] needs_read;
  logic    [  Carriers-1:0] has_word;
  logic    [  Carriers-1:0] overrun;
  logic    [  Carriers-1:0] eligible;
  logic    [  Carriers-1:0] request;
  logic    [  Carriers-1:0] grant;
  logic    [CarrierIdx-1:0] grant_index;
  word_t                    start_word;
  depth_t                   start_depth;
  logic    [CarrierIdx-1:0] start_index;

  logic                     unused_written;

  // Word indices wrap with the sample counter, one bit below its width.
  assign unused_written = ^written_word_i[IndexWidth-1:WordWidth];

  // ELIGIBILITY

  for (genvar c = 0; c < Carriers; c++) begin : g_state
    word_t ahead;

    assign ahead = written_q[c] - word_q[c];
    assign needs_read[c] = depth_q[c] <= depth_t'(2);
    // Registered to keep the subtraction off the pick. A carrier rests for seven cycles
    // after a pick, so the flag is never older than the read position it is checked with.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        has_word[c] <= 1'b0;
      end else begin
        has_word[c] <= !ahead[WordWidth-1];
      end
    end

    assign overrun[c] = !ahead[WordWidth-1] && ahead >= word_t'(OverrunWords);
    assign eligible[c] = active_q[c] && rest_q[c] == '0 && credit_i &&
        (ending_q[c] || !needs_read[c] || has_word[c]);
  end

  // START

  // The first visit reads the word holding sample position - 2.
  assign start_word = word_t'((start_position_i - index_t'(2)) >> 1);
  assign start_depth = start_position_i[0] ? depth_t'(-3) : depth_t'(-2);

  assign start_index = CarrierIdx'(start_carrier_i);
  assign start_take_o = start_valid_i && 32'(start_carrier_i) < Carriers &&
      !active_q[start_index] && rest_q[start_index] == '0 && start_rest_q == '0;

  // PICK

  assign request = start_take_o ? '0 : eligible;

  gr_rr_arb #(
    .N(Carriers)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (request),
    .gnt_o    (grant),
    .gnt_idx_o(grant_index)
  );

  assign pick_valid_o = grant != '0;
  assign pick_carrier_o = carrier_t'(grant_index);
  assign pick_end_o = pick_valid_o && ending_q[grant_index];
  assign pick_read_o = pick_valid_o && !ending_q[grant_index] && needs_read[grant_index];
  assign pick_fill_o = pick_valid_o && !ending_q[grant_index] && depth_q[grant_index] <= 0;
  assign pick_symbol_o = pick_valid_o && !ending_q[grant_index] && depth_q[grant_index] > 0;
  assign pick_depth_o = depth_q[grant_index];
  assign pick_word_o = word_q[grant_index];
  assign pick_result_o = result_q[grant_index];

  // CARRIER STATE

  for (genvar c = 0; c < Carriers; c++) begin : g_update
    logic start_here;
    logic pick_here;
    logic release_here;
    logic abort_here;

    assign start_here = start_take_o && start_carrier_i == carrier_t'(c);
    assign pick_here = grant[c];
    assign release_here = (pick_here && ending_q[c]) ||
        (last_valid_i && last_carrier_i == carrier_t'(c));
    assign abort_here = abort_valid_i && abort_carrier_i == carrier_t'(c);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q[c] <= 1'b0;
        ending_q[c] <= 1'b0;
        result_q[c] <= ResDetected;
        depth_q[c] <= '0;
        word_q[c] <= '0;
        written_q[c] <= '1;
        rest_q[c] <= '0;
      end else begin
        if (written_valid_i && written_carrier_i == carrier_t'(c)) begin
          written_q[c] <= word_t'(written_word_i);
        end

        if (start_here || pick_here) begin
          rest_q[c] <= rest_t'(Spacing);
        end else if (rest_q[c] != '0) begin
          rest_q[c] <= rest_q[c] - 1'b1;
        end

        if (start_here) begin
          active_q[c] <= 1'b1;
          ending_q[c] <= 1'b0;
          word_q[c]   <= start_word;
          depth_q[c]  <= start_depth;
        end else begin
          if (pick_here && needs_read[c] && !ending_q[c]) word_q[c] <= word_q[c] + 1'b1;
          if (depth_valid_i && depth_carrier_i == carrier_t'(c)) depth_q[c] <= depth_i;

          // An abort wins over an overrun found in the same cycle.
          if (release_here) begin
            active_q[c] <= 1'b0;
            ending_q[c] <= 1'b0;
          end else if (active_q[c] && !ending_q[c] && abort_here) begin
            ending_q[c] <= 1'b1;
            result_q[c] <= abort_result_i;
          end else if (active_q[c] && !ending_q[c] && overrun[c]) begin
            ending_q[c] <= 1'b1;
            result_q[c] <= ResOverrun;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_rest_q <= '0;
    end else if (start_take_o) begin
      start_rest_q <= rest_t'(Spacing);
    end else if (start_rest_q != '0) begin
      start_rest_q <= start_rest_q - 1'b1;
    end
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  logic [Carriers-1:0] touched;

  assign touched = grant | (start_take_o ? Carriers'(1) << start_carrier_i : '0);

  // Two picks of one carrier are at least eight cycles apart, so its state needs no bypass.
  for (genvar lag = 1; lag < MfRateGap; lag++) begin : g_spacing
    a_pick_spacing :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (touched & $past(touched, lag)) == '0)
    else $error("carrier picked again after %0d cycles", lag);
  end

  a_pick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(touched));

  // Starts of any carriers are eight cycles apart too, and a visit is picked only with credit.
  for (genvar lag = 1; lag < MfRateGap; lag++) begin : g_start_spacing
    a_start_spacing :
    assert property (@(posedge clk_i) disable iff (!rst_ni) start_take_o |-> !$past(
        start_take_o, lag
    ));
  end

  a_pick_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid_o |-> credit_i);

  a_pick_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant & ~active_q) == '0);

  a_pick_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid_o |-> $onehot(
      {pick_fill_o, pick_symbol_o, pick_end_o}
  ));

  word_t read_ahead;

  assign read_ahead = written_q[grant_index] - word_q[grant_index];

  a_read_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_read_o |-> !read_ahead[WordWidth-1]);

  a_depth_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      depth_valid_i |-> depth_i >= depth_t'(-1) && depth_i <= depth_t'(3));

  a_written_carrier :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      written_valid_i |-> 32'(written_carrier_i) < Carriers);

  a_last_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      last_valid_i |-> active_q[CarrierIdx'(last_carrier_i)]);

  if (WordWidth < 12) begin : g_width_check
    $error("counter_width too small for the ring's word distance");
  end
`endif

endmodule
