// Window request queues, bank arbiters and crossbars of the extrinsic memory.
module gr_ext_xbar
  import gr_ctc_pkg::*;
#(
  parameter  gr_ctc_cfg_t CFG            = GR_CFG_UNIT,
  parameter  type         ext_rd_req_t   = gr_ctc_pkg::ext_rd_req_t,
  parameter  type         ext_rd_rsp_t   = gr_ctc_pkg::ext_rd_rsp_t,
  parameter  type         ext_wr_req_t   = gr_ctc_pkg::ext_wr_req_t,
  parameter  int unsigned RD_QUEUE_DEPTH = 2,
  parameter  int unsigned WR_QUEUE_DEPTH = 4,
  localparam int unsigned Windows        = CFG.windows,
  localparam int unsigned BankDepth      = CFG.n_max / CFG.windows,
  localparam int unsigned OffsetWidth    = (BankDepth > 1) ? $clog2(BankDepth) : 1
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          flush_i,                      // drop queued reads
  input  win_count_t                    win_eff_i,
  // windows
  input  logic                          ext_rd_valid_i    [Windows],
  output logic                          ext_rd_ready_o    [Windows],
  input  ext_rd_req_t                   ext_rd_req_i      [Windows],
  output logic                          ext_rd_rsp_valid_o[Windows],
  output ext_rd_rsp_t                   ext_rd_rsp_o      [Windows],
  input  logic                          ext_wr_valid_i    [Windows],
  output logic                          ext_wr_ready_o    [Windows],
  input  ext_wr_req_t                   ext_wr_req_i      [Windows],
  // banks
  output logic                          bank_rd_en_o      [Windows],
  output logic        [OffsetWidth-1:0] bank_rd_offset_o  [Windows],
  input  ext_word_t                     bank_rd_word_i    [Windows],
  output logic                          bank_wr_en_o      [Windows],
  output logic        [OffsetWidth-1:0] bank_wr_offset_o  [Windows],
  output ext_word_t                     bank_wr_word_o    [Windows],
  output logic                          idle_o
);

  localparam int unsigned IndexWidth = (Windows > 1) ? $clog2(Windows) : 1;
  localparam int unsigned RdLevelWidth = $clog2(RD_QUEUE_DEPTH + 1);
  localparam int unsigned WrLevelWidth = $clog2(WR_QUEUE_DEPTH + 1);
  localparam int unsigned ReadLatency = 2;  // grant to response

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [Windows-1:0] window_set_t;

  // Window side
  logic                           rd_push_ready      [Windows];
  logic                           rd_head_valid      [Windows];
  ext_rd_req_t                    rd_head            [Windows];
  logic                           rd_pop             [Windows];
  logic        [RdLevelWidth-1:0] rd_level           [Windows];
  logic                           rd_grant           [Windows];
  logic                           wr_head_valid      [Windows];
  ext_wr_req_t                    wr_head            [Windows];
  logic        [WrLevelWidth-1:0] wr_level           [Windows];
  logic                           wr_grant           [Windows];
  logic                           rd_pending_q       [Windows];  // granted, bank reading
  index_t                         rd_pending_bank_q  [Windows];
  logic                           rsp_valid_q        [Windows];
  ext_rd_rsp_t                    rsp_d              [Windows];
  ext_rd_rsp_t                    rsp_q              [Windows];

  // Bank side
  window_set_t                    rd_bid             [Windows];
  window_set_t                    rd_bank_grant      [Windows];
  index_t                         rd_bank_grant_index[Windows];
  window_set_t                    wr_bid             [Windows];
  window_set_t                    wr_bank_grant      [Windows];
  index_t                         wr_bank_grant_index[Windows];

  logic                           flushing_q;
  logic                           rd_flush;
  window_set_t                    rd_queue_busy;
  window_set_t                    wr_queue_busy;
  window_set_t                    wr_push;

  assign rd_flush = flush_i || flushing_q;

  // WINDOW QUEUES

  for (genvar w = 0; w < Windows; w++) begin : g_window

    gr_fifo #(
      .data_t(ext_rd_req_t),
      .DEPTH (RD_QUEUE_DEPTH)
    ) u_rd_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ext_rd_valid_i[w] && !rd_flush),
      .push_ready_o(rd_push_ready[w]),
      .push_data_i (ext_rd_req_i[w]),
      .pop_valid_o (rd_head_valid[w]),
      .pop_ready_i (rd_pop[w]),
      .pop_data_o  (rd_head[w]),
      .level_o     (rd_level[w])
    );

    gr_fifo #(
      .data_t(ext_wr_req_t),
      .DEPTH (WR_QUEUE_DEPTH)
    ) u_wr_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ext_wr_valid_i[w]),
      .push_ready_o(ext_wr_ready_o[w]),
      .push_data_i (ext_wr_req_i[w]),
      .pop_valid_o (wr_head_valid[w]),
      .pop_ready_i (wr_grant[w]),
      .pop_data_o  (wr_head[w]),
      .level_o     (wr_level[w])
    );

    assign ext_rd_ready_o[w] = rd_push_ready[w] && !rd_flush;
    assign rd_pop[w] = rd_grant[w] || (rd_flush && rd_head_valid[w]);
    assign rd_queue_busy[w] = rd_head_valid[w];
    assign wr_queue_busy[w] = wr_head_valid[w];
    assign wr_push[w] = ext_wr_valid_i[w] && ext_wr_ready_o[w];

    // Only the head of each queue bids, and a window targets one bank at a time.
    always_comb begin
      rd_grant[w] = 1'b0;
      wr_grant[w] = 1'b0;
      for (int unsigned bank = 0; bank < Windows; bank++) begin
        rd_grant[w] = rd_grant[w] || rd_bank_grant[bank][w];
        wr_grant[w] = wr_grant[w] || wr_bank_grant[bank][w];
      end
    end

    // READ RETURN

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_pending_q[w] <= 1'b0;
        rsp_valid_q[w]  <= 1'b0;
      end else begin
        rd_pending_q[w] <= rd_grant[w];
        rsp_valid_q[w]  <= rd_pending_q[w] && !flush_i;
      end
    end

    always_comb begin
      rsp_d[w] = '0;
      rsp_d[w].word = bank_rd_word_i[rd_pending_bank_q[w]];
    end

    always_ff @(posedge clk_i) begin
      if (rd_grant[w]) rd_pending_bank_q[w] <= index_t'(rd_head[w].addr.bank);
      if (rd_pending_q[w]) rsp_q[w] <= rsp_d[w];
    end

    assign ext_rd_rsp_valid_o[w] = rsp_valid_q[w];
    assign ext_rd_rsp_o[w] = rsp_q[w];

  end

  // BANK ARBITERS AND CROSSBARS

  for (genvar b = 0; b < Windows; b++) begin : g_bank

    always_comb begin
      for (int unsigned window = 0; window < Windows; window++) begin
        rd_bid[b][window] = rd_head_valid[window] && !rd_flush
            && rd_head[window].addr.bank == bank_t'(b);
        wr_bid[b][window] = wr_head_valid[window] && wr_head[window].addr.bank == bank_t'(b);
      end
    end

    gr_rr_arb #(
      .N(Windows)
    ) u_rd_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rd_bid[b]),
      .gnt_o    (rd_bank_grant[b]),
      .gnt_idx_o(rd_bank_grant_index[b])
    );

    gr_rr_arb #(
      .N(Windows)
    ) u_wr_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wr_bid[b]),
      .gnt_o    (wr_bank_grant[b]),
      .gnt_idx_o(wr_bank_grant_index[b])
    );

    assign bank_rd_en_o[b] = rd_bid[b] != '0;
    assign bank_rd_offset_o[b] = offset_t'(rd_head[rd_bank_grant_index[b]].addr.offset);
    assign bank_wr_en_o[b] = wr_bid[b] != '0;
    assign bank_wr_offset_o[b] = offset_t'(wr_head[wr_bank_grant_index[b]].addr.offset);
    assign bank_wr_word_o[b] = wr_head[wr_bank_grant_index[b]].word;

  end

  // FLUSH AND IDLE

  // Queued reads of an aborted half are popped unserved, one a cycle per window. Writes drain
  // normally, so that every accepted write still lands before the next half starts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushing_q <= 1'b0;
    end else begin
      flushing_q <= flush_i || (flushing_q && rd_queue_busy != '0);
    end
  end

  // Idle follows flushing_q rather than flush_i. The controller starts nothing in the abort
  // cycle, and a path from the abort would show the memory busy in the cycle a half starts.
  assign idle_o = wr_queue_busy == '0 && wr_push == '0 && !flushing_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  typedef logic [15:0] count_t;

  if (RD_QUEUE_DEPTH < 2 || WR_QUEUE_DEPTH < 2) begin : g_depth_check
    $error("queues need two entries for one request a cycle");
  end

  for (genvar b = 0; b < Windows; b++) begin : g_bank_assert
    a_rd_grant_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_bank_grant[b]));

    a_wr_grant_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wr_bank_grant[b]));

    a_bank_in_job :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_rd_en_o[b] || bank_wr_en_o[b] |-> b < int'(win_eff_i));

    a_rd_offset_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_rd_en_o[b] |-> int'(rd_head[rd_bank_grant_index[b]].addr.offset) < BankDepth);

    a_wr_offset_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_wr_en_o[b] |-> int'(wr_head[wr_bank_grant_index[b]].addr.offset) < BankDepth);
  end

  for (genvar w = 0; w < Windows; w++) begin : g_window_assert
    count_t                        rd_wait_q;
    count_t                        wr_wait_q;
    count_t                        rd_accepted_q;
    count_t                        rd_returned_q;
    count_t                        wr_accepted_q;
    count_t                        wr_written_q;
    logic                          rd_hold_q;  // request refused last cycle
    logic                          wr_hold_q;
    ext_rd_req_t                   rd_request_q;
    ext_wr_req_t                   wr_request_q;
    logic        [ReadLatency-1:0] grant_history_q;

    // Multi-cycle checks in this loop use explicit history registers, because the simulator
    // evaluates $past, $stable and |=> inside a generate loop with another iteration's samples.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_wait_q       <= '0;
        wr_wait_q       <= '0;
        rd_accepted_q   <= '0;
        rd_returned_q   <= '0;
        wr_accepted_q   <= '0;
        wr_written_q    <= '0;
        rd_hold_q       <= 1'b0;
        wr_hold_q       <= 1'b0;
        grant_history_q <= '0;
      end else begin
        rd_wait_q <= (rd_head_valid[w] && !rd_grant[w] && !rd_flush) ? rd_wait_q + 1'b1 : '0;
        wr_wait_q <= (wr_head_valid[w] && !wr_grant[w]) ? wr_wait_q + 1'b1 : '0;
        if (flush_i) begin
          rd_accepted_q <= '0;
          rd_returned_q <= '0;
        end else begin
          rd_accepted_q <= rd_accepted_q + count_t'(ext_rd_valid_i[w] && ext_rd_ready_o[w]);
          rd_returned_q <= rd_returned_q + count_t'(ext_rd_rsp_valid_o[w]);
        end
        wr_accepted_q   <= wr_accepted_q + count_t'(wr_push[w]);
        wr_written_q    <= wr_written_q + count_t'(wr_grant[w]);
        rd_hold_q       <= ext_rd_valid_i[w] && !ext_rd_ready_o[w] && !flush_i;
        wr_hold_q       <= ext_wr_valid_i[w] && !ext_wr_ready_o[w] && !flush_i;
        grant_history_q <= flush_i ? '0 : {grant_history_q[ReadLatency-2:0], rd_grant[w]};
      end
    end

    always_ff @(posedge clk_i) begin
      rd_request_q <= ext_rd_req_i[w];
      wr_request_q <= ext_wr_req_i[w];
    end

    a_rd_stall_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_head_valid[w] |-> 32'(rd_wait_q) < 32'(win_eff_i))
    else $error("window %0d read head waited %0d cycles, W_eff %0d", w, rd_wait_q, win_eff_i);

    a_wr_stall_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_head_valid[w] |-> 32'(wr_wait_q) < 32'(win_eff_i))
    else $error("window %0d write head waited %0d cycles, W_eff %0d", w, wr_wait_q, win_eff_i);

    a_window_in_job :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ext_rd_valid_i[w] || ext_wr_valid_i[w] |-> w < int'(win_eff_i));

    a_rd_request_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
        rd_hold_q |-> ext_rd_valid_i[w] && ext_rd_req_i[w] == rd_request_q);

    a_wr_request_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
        wr_hold_q |-> ext_wr_valid_i[w] && ext_wr_req_i[w] == wr_request_q);

    a_rd_grant_from_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_grant[w] |-> rd_head_valid[w]);

    a_rd_fixed_latency :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
        ext_rd_rsp_valid_o[w] == grant_history_q[ReadLatency-1]);

    // Accepted reads are queued, being read or returned, and nothing else.
    a_rd_in_order_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni || rd_flush)
        rd_accepted_q - rd_returned_q
        == count_t'(rd_level[w]) + count_t'(rd_pending_q[w]) + count_t'(rsp_valid_q[w]));

    // Every accepted write is queued until written once, and nothing is written twice.
    a_wr_exactly_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_accepted_q - wr_written_q == count_t'(wr_level[w]));

    a_wr_grant_from_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_grant[w] |-> wr_head_valid[w]);
  end

  a_idle_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle_o |-> wr_queue_busy == '0 && !flushing_q);

  a_flush_not_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> !idle_o);
`endif

endmodule
