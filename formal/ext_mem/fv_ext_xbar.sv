// Formal harness of the extrinsic memory crossbars.
module fv_ext_xbar
  import gr_ctc_pkg::*;
#(
  parameter  int unsigned WINDOWS     = 4,
  parameter  int unsigned N_MAX       = 16,
  localparam int unsigned BankDepth   = N_MAX / WINDOWS,
  localparam int unsigned OffsetWidth = $clog2(BankDepth),
  localparam int unsigned IndexWidth  = $clog2(WINDOWS),
  localparam int unsigned SeqWidth    = 5
) (
  input logic                           clk_i,
  input logic                           flush_i,
  input logic [            WINDOWS-1:0] rd_valid_i,
  input logic [ WINDOWS*IndexWidth-1:0] rd_bank_i,
  input logic [WINDOWS*OffsetWidth-1:0] rd_offset_i,
  input logic [            WINDOWS-1:0] wr_valid_i,
  input logic [ WINDOWS*IndexWidth-1:0] wr_bank_i,
  input logic [WINDOWS*OffsetWidth-1:0] wr_offset_i
);

  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [OffsetWidth-1:0] offset_t;

  function automatic gr_ctc_cfg_t make_cfg();
    gr_ctc_cfg_t cfg;
    cfg = GR_CFG_PAYLOAD;
    cfg.windows = WINDOWS;
    cfg.n_max = N_MAX;
    return cfg;
  endfunction

  localparam gr_ctc_cfg_t Cfg = make_cfg();

  function automatic ext_word_t bank_word(index_t bank, offset_t offset);
    return ext_word_t'({1'b1, offset, bank});
  endfunction

  // RESET, JOB AND WATCHED REQUESTS

  // Registers without a reset start from any value and hold it, so they act as free constants.
  logic       started_q = 1'b0;
  logic       rst_ni;
  win_count_t win_eff_q;
  index_t     watch_window_q;
  seq_t       watch_seq_q;

  always_ff @(posedge clk_i) begin
    started_q      <= 1'b1;
    win_eff_q      <= win_eff_q;
    watch_window_q <= watch_window_q;
    watch_seq_q    <= watch_seq_q;
  end

  assign rst_ni = started_q;

  always_comb begin
    assume (win_eff_q >= win_count_t'(1) && 32'(win_eff_q) <= WINDOWS);
  end

  // WINDOWS

  logic        ext_rd_valid    [WINDOWS];
  logic        ext_rd_ready    [WINDOWS];
  ext_rd_req_t ext_rd_req      [WINDOWS];
  logic        ext_rd_rsp_valid[WINDOWS];
  ext_rd_rsp_t ext_rd_rsp      [WINDOWS];
  logic        ext_wr_valid    [WINDOWS];
  logic        ext_wr_ready    [WINDOWS];
  ext_wr_req_t ext_wr_req      [WINDOWS];
  seq_t        wr_accepted_q   [WINDOWS];

  for (genvar w = 0; w < WINDOWS; w++) begin : g_window
    index_t  rd_bank;
    index_t  wr_bank;
    offset_t rd_offset;
    offset_t wr_offset;

    assign rd_bank   = rd_bank_i[w*IndexWidth+:IndexWidth];
    assign wr_bank   = wr_bank_i[w*IndexWidth+:IndexWidth];
    assign rd_offset = rd_offset_i[w*OffsetWidth+:OffsetWidth];
    assign wr_offset = wr_offset_i[w*OffsetWidth+:OffsetWidth];

    // Windows of the job only, banks of the job only
    always_comb begin
      assume (w < 32'(win_eff_q) || (!rd_valid_i[w] && !wr_valid_i[w]));
      assume (32'(rd_bank) < 32'(win_eff_q) && 32'(wr_bank) < 32'(win_eff_q));
`ifdef FV_WRITES
      assume (!rd_valid_i[w]);
`endif
`ifdef FV_READS
      assume (!wr_valid_i[w]);
`endif
    end

    // Only the watched write carries a set bit 0.
    always_comb begin
      ext_rd_valid[w]           = rd_valid_i[w];
      ext_rd_req[w]             = '0;
      ext_rd_req[w].addr.bank   = bank_t'(rd_bank);
      ext_rd_req[w].addr.offset = couple_t'(rd_offset);
      ext_wr_valid[w]           = wr_valid_i[w];
      ext_wr_req[w]             = '0;
      ext_wr_req[w].addr.bank   = bank_t'(wr_bank);
      ext_wr_req[w].addr.offset = couple_t'(wr_offset);
      ext_wr_req[w].word.v01[0] = w == 32'(watch_window_q) && wr_accepted_q[w] == watch_seq_q;
    end
  end

  // DESIGN

  logic      bank_rd_en    [WINDOWS];
  offset_t   bank_rd_offset[WINDOWS];
  ext_word_t bank_rd_word  [WINDOWS];
  logic      bank_wr_en    [WINDOWS];
  offset_t   bank_wr_offset[WINDOWS];
  ext_word_t bank_wr_word  [WINDOWS];
  logic      idle;

  gr_ext_xbar #(
    .CFG(Cfg)
  ) dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .flush_i           (flush_i),
    .win_eff_i         (win_eff_q),
    .ext_rd_valid_i    (ext_rd_valid),
    .ext_rd_ready_o    (ext_rd_ready),
    .ext_rd_req_i      (ext_rd_req),
    .ext_rd_rsp_valid_o(ext_rd_rsp_valid),
    .ext_rd_rsp_o      (ext_rd_rsp),
    .ext_wr_valid_i    (ext_wr_valid),
    .ext_wr_ready_o    (ext_wr_ready),
    .ext_wr_req_i      (ext_wr_req),
    .bank_rd_en_o      (bank_rd_en),
    .bank_rd_offset_o  (bank_rd_offset),
    .bank_rd_word_i    (bank_rd_word),
    .bank_wr_en_o      (bank_wr_en),
    .bank_wr_offset_o  (bank_wr_offset),
    .bank_wr_word_o    (bank_wr_word),
    .idle_o            (idle)
  );

  // Banks return the word of the address read one cycle before.
  for (genvar b = 0; b < WINDOWS; b++) begin : g_bank
    offset_t read_offset_q;
    always_ff @(posedge clk_i) begin
      if (bank_rd_en[b]) read_offset_q <= bank_rd_offset[b];
    end
    assign bank_rd_word[b] = bank_word(index_t'(b), read_offset_q);
  end

  // EXACTLY-ONCE WRITES

  // The watched write leaves its queue once, after it was accepted, with its own address, and
  // before the memory reports idle. Every bank port writes exactly the head granted on it, so
  // together the two give exactly one bank write for every accepted write.
  logic          watch_accepted_q;
  logic    [1:0] watch_written_q;
  index_t        watch_bank_q;
  offset_t       watch_offset_q;
  logic    [1:0] watch_writes;  // leaving this cycle

  always_comb begin
    watch_writes = '0;
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      watch_writes = watch_writes + 2'(dut.wr_grant[w] && dut.wr_head[w].word.v01[0]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_accepted_q <= 1'b0;
      watch_written_q  <= '0;
      for (int unsigned w = 0; w < WINDOWS; w++) wr_accepted_q[w] <= '0;
    end else begin
      for (int unsigned w = 0; w < WINDOWS; w++) begin
        if (ext_wr_valid[w] && ext_wr_ready[w]) begin
          wr_accepted_q[w] <= wr_accepted_q[w] + 1'b1;
          if (ext_wr_req[w].word.v01[0]) begin
            watch_accepted_q <= 1'b1;
            watch_bank_q     <= index_t'(ext_wr_req[w].addr.bank);
            watch_offset_q   <= offset_t'(ext_wr_req[w].addr.offset);
          end
        end
      end
      if (watch_written_q != 2'd3) watch_written_q <= watch_written_q + watch_writes;
    end
  end

`ifdef FV_WRITES
  always_comb begin
    if (rst_ni) begin
      assert (32'(watch_written_q) + 32'(watch_writes) <= 1);
      assert (watch_writes == '0 || watch_accepted_q);
      for (int unsigned w = 0; w < WINDOWS; w++) begin
        if (dut.wr_grant[w] && dut.wr_head[w].word.v01[0]) begin
          assert (index_t'(dut.wr_head[w].addr.bank) == watch_bank_q);
          assert (offset_t'(dut.wr_head[w].addr.offset) == watch_offset_q);
        end
      end
      if (idle && watch_accepted_q) assert (watch_written_q == 2'd1);
    end
  end
`endif

`ifdef FV_PORTS
  always_comb begin
    if (rst_ni) begin
      for (int unsigned w = 0; w < WINDOWS; w++) begin
        assert (!dut.wr_grant[w] || dut.wr_head_valid[w]);
      end
      for (int unsigned b = 0; b < WINDOWS; b++) begin
        automatic logic granted = 1'b0;
        automatic ext_wr_req_t head = '0;
        for (int unsigned w = 0; w < WINDOWS; w++) begin
          if (dut.wr_grant[w] && 32'(dut.wr_head[w].addr.bank) == b) begin
            assert (!granted);
            granted = 1'b1;
            head = dut.wr_head[w];
          end
        end
        assert (bank_wr_en[b] == granted);
        if (granted) begin
          assert (bank_wr_word[b] == head.word);
          assert (32'(bank_wr_offset[b]) == 32'(head.addr.offset));
        end
      end
    end
  end
`endif

  // STALL BOUND

  logic [3:0] rd_wait_q[WINDOWS];
  logic [3:0] wr_wait_q[WINDOWS];

  always_ff @(posedge clk_i) begin
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      if (!rst_ni) begin
        rd_wait_q[w] <= '0;
        wr_wait_q[w] <= '0;
      end else begin
        rd_wait_q[w] <= (dut.rd_head_valid[w] && !dut.rd_grant[w] && !dut.rd_flush)
            ? rd_wait_q[w] + 1'b1 : '0;
        wr_wait_q[w] <= (dut.wr_head_valid[w] && !dut.wr_grant[w]) ? wr_wait_q[w] + 1'b1 : '0;
      end
    end
  end

`ifdef FV_STALL
  always_comb begin
    if (rst_ni) begin
      for (int unsigned w = 0; w < WINDOWS; w++) begin
        assert (!dut.rd_head_valid[w] || 32'(rd_wait_q[w]) < 32'(win_eff_q));
        assert (!dut.wr_head_valid[w] || 32'(wr_wait_q[w]) < 32'(win_eff_q));
      end
    end
  end
`endif

  // IN-ORDER READS

  // The watched read, the n-th accepted by one window, must come back as that window's n-th
  // response with the word of its own address.
  seq_t    rd_accepted_q[WINDOWS];
  seq_t    rd_returned_q[WINDOWS];
  logic    read_taken_q;
  index_t  read_bank_q;
  offset_t read_offset_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      read_taken_q <= 1'b0;
      for (int unsigned w = 0; w < WINDOWS; w++) begin
        rd_accepted_q[w] <= '0;
        rd_returned_q[w] <= '0;
      end
    end else begin
      for (int unsigned w = 0; w < WINDOWS; w++) begin
        if (ext_rd_valid[w] && ext_rd_ready[w]) begin
          rd_accepted_q[w] <= rd_accepted_q[w] + 1'b1;
          if (w == 32'(watch_window_q) && rd_accepted_q[w] == watch_seq_q) begin
            read_taken_q  <= 1'b1;
            read_bank_q   <= index_t'(ext_rd_req[w].addr.bank);
            read_offset_q <= offset_t'(ext_rd_req[w].addr.offset);
          end
        end
        if (ext_rd_rsp_valid[w]) rd_returned_q[w] <= rd_returned_q[w] + 1'b1;
      end
    end
  end

`ifdef FV_READS
  always_comb begin
    if (rst_ni && !flush_i) begin
      for (int unsigned w = 0; w < WINDOWS; w++) begin
        // No response without a read outstanding
        if (ext_rd_rsp_valid[w]) assert (rd_returned_q[w] != rd_accepted_q[w]);
        if (ext_rd_rsp_valid[w] && w == 32'(watch_window_q) && rd_returned_q[w] == watch_seq_q)
        begin
          assert (read_taken_q);
          assert (ext_rd_rsp[w].word == bank_word(read_bank_q, read_offset_q));
        end
      end
    end
  end
`endif

endmodule
