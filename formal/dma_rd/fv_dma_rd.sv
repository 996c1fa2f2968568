// Formal harness of the DMA input reader and the AXI read port against a free AXI slave.

module fv_dma_rd
  import gr_ctc_pkg::*;
#(
  parameter  int unsigned BUFFER     = 8,
  parameter  int unsigned BURSTS     = 2,
  parameter  int unsigned MAX_BEATS  = 4,
  parameter  int unsigned DRAIN      = BURSTS * MAX_BEATS + DescBeats,
  localparam int unsigned QueueDepth = BURSTS + 1
) (
  input logic         clk_i,
  input logic         abort_i,
  input logic         quiesce_i,
  // loader
  input logic         request_i,
  input slot_t        request_slot_i,
  input logic  [ 7:0] request_count_i,
  input logic         tready_i,
  // slot table
  input logic         alloc_valid_i,
  input slot_t        alloc_slot_i,
  input logic  [15:4] in_addr_i,
  input logic  [ 7:0] in_len_i,
  // descriptor reader
  input logic         desc_request_i,
  input logic  [15:6] desc_addr_i,
  // AXI slave
  input logic         arready_i,
  input logic         rvalid_i,
  input logic         rid_i,
  input logic  [ 1:0] rresp_i
);

  // Every input beat carries its job's generation and its beat index in the job, in byte 0 of
  // each half, so the checks below can tell whose beat they see.
  localparam int unsigned GenWidth = 3;
  localparam int unsigned IndexWidth = 4;  // jobs of up to 16 beats (255 bytes)
  localparam int unsigned LevelWidth = $clog2(BUFFER + 1);
  localparam int unsigned OwedWidth = $clog2(QueueDepth * MAX_BEATS + 1);
  localparam int unsigned AgeWidth = $clog2(DRAIN + 1);

  typedef logic [GenWidth-1:0] gen_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [OwedWidth-1:0] owed_t;
  typedef logic [$clog2(QueueDepth+1)-1:0] queue_count_t;

  typedef struct packed {
    gen_t gen;
    index_t first;  // beat index of the burst's first beat in its job
    logic [AxiLenWidth-1:0] len;
  } burst_t;

  function automatic logic [7:0] identity(gen_t gen, index_t index, logic upper);
    return {gen, index, upper};
  endfunction

  // RESET AND QUIESCE

  logic started_q = 1'b0;
  logic rst_ni;
  logic quiesce_q;
  logic quiesce;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) quiesce_q <= 1'b0;
    else if (quiesce_i) quiesce_q <= 1'b1;
  end

  assign quiesce = quiesce_i || quiesce_q;

  // DESIGN

  logic                              load_req_valid;
  slot_t                             req_slot_q;
  logic          [              7:0] req_count_q;
  slot_t                             table_slot;
  dma_slot_t                         table_entry;
  logic                              rd_req_valid   [2];
  logic                              rd_req_ready   [2];
  dma_addr_req_t                     rd_req         [2];
  logic                              rd_valid       [2];
  dma_rd_beat_t                      rd_beat;
  logic                              m_axis_tvalid;
  logic          [AxisDataWidth-1:0] m_axis_tdata;
  logic          [       TagWidth:0] m_axis_tuser;
  logic                              m_axis_tlast;
  logic                              m_axis_terror;
  logic                              m_axis_tshort;
  logic                              arvalid;
  logic          [   AxiIdWidth-1:0] arid;
  logic          [ AxiAddrWidth-1:0] araddr;
  logic          [  AxiLenWidth-1:0] arlen;
  logic          [              2:0] arsize;
  logic          [              1:0] arburst;
  logic                              arlock;
  logic          [              3:0] arcache;
  logic          [              2:0] arprot;
  logic          [              3:0] arqos;
  logic          [              3:0] arregion;
  logic                              rready;
  logic          [   AxiIdWidth-1:0] rid;
  logic                              rlast;
  logic          [ AxiDataWidth-1:0] rdata;
  logic                              idle;

  always_comb begin
    table_entry         = '0;
    table_entry.in_addr = beat_addr_t'(in_addr_i);
    table_entry.in_len  = DmaLenWidth'(in_len_i);
  end

  gr_dma_rd_port #(
    .CFG         (GR_CFG_GATEWAY),
    .INPUT_BURSTS(BURSTS)
  ) u_port (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .quiesce_i       (quiesce),
    .req_valid_i     (rd_req_valid),
    .req_ready_o     (rd_req_ready),
    .req_i           (rd_req),
    .r_valid_o       (rd_valid),
    .m_axi_arvalid_o (arvalid),
    .m_axi_arready_i (arready_i),
    .m_axi_arid_o    (arid),
    .m_axi_araddr_o  (araddr),
    .m_axi_arlen_o   (arlen),
    .m_axi_arsize_o  (arsize),
    .m_axi_arburst_o (arburst),
    .m_axi_arlock_o  (arlock),
    .m_axi_arcache_o (arcache),
    .m_axi_arprot_o  (arprot),
    .m_axi_arqos_o   (arqos),
    .m_axi_arregion_o(arregion),
    .m_axi_rvalid_i  (rvalid_i),
    .m_axi_rready_o  (rready),
    .m_axi_rid_i     (rid),
    .m_axi_rlast_i   (rlast),
    .idle_o          (idle)
  );

  gr_dma_rd #(
    .CFG         (GR_CFG_GATEWAY),
    .BUFFER_DEPTH(BUFFER),
    .BURSTS      (BURSTS),
    .MAX_BEATS   (MAX_BEATS)
  ) dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .abort_i         (abort_i),
    .quiesce_i       (quiesce),
    .load_req_valid_i(load_req_valid),
    .load_req_tag_i  (tag_t'(req_slot_q)),
    .load_req_count_i(SoftCountWidth'(req_count_q)),
    .slot_o          (table_slot),
    .slot_i          (table_entry),
    .alloc_valid_i   (alloc_valid_i),
    .alloc_slot_i    (alloc_slot_i),
    .ar_valid_o      (rd_req_valid[1]),
    .ar_ready_i      (rd_req_ready[1]),
    .ar_req_o        (rd_req[1]),
    .r_valid_i       (rd_valid[1]),
    .r_beat_i        (rd_beat),
    .m_axis_tvalid_o (m_axis_tvalid),
    .m_axis_tready_i (tready_i),
    .m_axis_tdata_o  (m_axis_tdata),
    .m_axis_tuser_o  (m_axis_tuser),
    .m_axis_tlast_o  (m_axis_tlast),
    .m_axis_terror_o (m_axis_terror),
    .m_axis_tshort_o (m_axis_tshort)
  );

  // DESCRIPTOR READER

  // One 4-beat read at a time, held until its handshake, and no new one under QUIESCE
  logic desc_valid_q;
  logic desc_open_q;  // address taken, beats returning
  logic [1:0] desc_beat_q;
  logic [15:6] desc_addr_q;
  logic desc_beat;

  assign rd_req_valid[0] = desc_valid_q;
  assign rd_req[0].addr  = beat_addr_t'({desc_addr_q, 2'b00});
  assign rd_req[0].len   = AxiLenWidth'(DescBeats - 1);
  assign desc_beat       = rd_valid[0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      desc_valid_q <= 1'b0;
      desc_open_q  <= 1'b0;
      desc_beat_q  <= '0;
    end else begin
      if (!desc_valid_q && !desc_open_q && desc_request_i && !quiesce) begin
        desc_valid_q <= 1'b1;
        desc_addr_q  <= desc_addr_i;
      end
      if (desc_valid_q && rd_req_ready[0]) begin
        desc_valid_q <= 1'b0;
        desc_open_q  <= 1'b1;
        desc_beat_q  <= '0;
      end
      if (desc_beat) begin
        desc_beat_q <= desc_beat_q + 1'b1;
        if (desc_beat_q == 2'(DescBeats - 1)) desc_open_q <= 1'b0;
      end
    end
  end

  // AXI SLAVE

  // Input bursts are answered in order, descriptor beats may come between any two of their
  // beats, and any beat may return an error. RREADY needs no hold rule on RVALID, because a
  // beat is owed only once RREADY is high.
  burst_t                         queue_q                                             [QueueDepth];
  queue_count_t                   queue_count_q;
  logic         [AxiLenWidth-1:0] beat_q;  // beats of the head burst already returned
  logic                           ar_take;
  logic                           ar_input;
  logic                           r_take;
  logic                           r_input;
  logic                           r_input_last;
  logic                           desc_outstanding;
  burst_t                         head;
  burst_t                         pending;  // burst of the address held by the reader

  assign ar_take          = arvalid && arready_i;
  assign ar_input         = ar_take && arid == AxiIdWidth'(1);
  assign desc_outstanding = desc_open_q;
  assign head             = queue_q[0];
  assign rid              = AxiIdWidth'(rid_i);
  assign rlast            = rid_i ? beat_q == head.len : desc_beat_q == 2'(DescBeats - 1);
  assign r_take           = rvalid_i && rready;
  assign r_input          = r_take && rid_i;
  assign r_input_last     = r_input && rlast;

  always_comb begin
    rdata = '0;
    if (rid_i) begin
      rdata[7:0]   = identity(head.gen, head.first + index_t'(beat_q), 1'b0);
      rdata[71:64] = identity(head.gen, head.first + index_t'(beat_q), 1'b1);
    end
    rd_beat.data  = rdata;
    rd_beat.error = rresp_i[1];
    rd_beat.last  = rlast;
  end

  always_comb begin
    if (rvalid_i) begin
      if (rid_i)
        assume (queue_count_q != '0);
        else assume (desc_open_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      queue_count_q <= '0;
      beat_q        <= '0;
    end else begin
      if (r_input) begin
        beat_q <= rlast ? '0 : beat_q + 1'b1;
        if (rlast) begin
          for (int unsigned entry = 0; entry + 1 < QueueDepth; entry++) begin
            queue_q[entry] <= queue_q[entry+1];
          end
        end
      end
      if (ar_input) begin
        queue_q[queue_count_q-queue_count_t'(r_input_last)] <= pending;
      end
      queue_count_q <= queue_count_q + queue_count_t'(ar_input) - queue_count_t'(r_input_last);
    end
  end

  // LOADER

  // The loader holds its request until it takes the job's first beat or an abort drops the job.
  // It raises the next one once it has the last value of the job, and only for a slot that was
  // allocated again since its last request.
  logic                 req_valid_q;
  logic                 loading_q;
  logic  [         8:0] values_left_q;
  logic  [DmaSlots-1:0] fresh_q;
  logic                 stale_q;  // the beat offered belongs to a job dropped by an abort
  logic                 take;
  logic                 take_start;
  logic                 take_bind;
  logic                 take_end;
  logic                 raise_request;
  slot_t                beat_slot;
  logic  [         8:0] bind_left;

  assign load_req_valid = req_valid_q;
  assign take = m_axis_tvalid && tready_i;
  assign take_start = take && m_axis_tuser[TagWidth];
  assign beat_slot = slot_t'(m_axis_tuser[TagWidth-1:0]);
  assign take_bind = take_start && req_valid_q && beat_slot == req_slot_q && !abort_i;
  assign bind_left = take_bind ? 9'(req_count_q) : values_left_q;
  assign take_end       = (take_bind || (loading_q && take))
      && (m_axis_tlast || m_axis_terror || bind_left <= 9'(AxisSoftLanes));
  assign raise_request  = request_i && !req_valid_q && !loading_q && fresh_q[request_slot_i]
      && !abort_i;

  always_comb begin
    assume (request_count_i != '0);
    if (alloc_valid_i && req_valid_q) assume (alloc_slot_i != req_slot_q);
    if (raise_request && stale_q) assume (request_slot_i != beat_slot);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      loading_q   <= 1'b0;
      fresh_q     <= '0;
      stale_q     <= 1'b0;
    end else begin
      if (alloc_valid_i) fresh_q[alloc_slot_i] <= 1'b1;
      if (raise_request) begin
        req_valid_q             <= 1'b1;
        req_slot_q              <= request_slot_i;
        req_count_q             <= request_count_i;
        fresh_q[request_slot_i] <= 1'b0;
      end
      if (take_bind) begin
        req_valid_q <= 1'b0;
        loading_q   <= 1'b1;
      end
      if (take_bind || (loading_q && take)) begin
        values_left_q <= bind_left - 9'(AxisSoftLanes);
      end
      if (take_end) loading_q <= 1'b0;
      if (abort_i) begin
        req_valid_q <= 1'b0;
        loading_q   <= 1'b0;
      end
      if (take) stale_q <= 1'b0;
      if (abort_i && m_axis_tvalid && !take) stale_q <= 1'b1;
    end
  end

  // JOB BOOKKEEPING

  logic       [GenWidth-1:0] gen_q;  // generation of the job started last
  logic                      live_q;  // that job still reads
  beat_addr_t                base_q;
  index_t                    expect_q;  // next buffer entry the job sends
  logic       [         5:0] data_beats_q;  // data beats sent to the loader
  logic       [         5:0] data_beats_due_q;
  logic       [         1:0] open_jobs_q;  // started, not yet ended
  burst_t                    pending_q;
  logic                      pending_valid_q;
  gen_t                      start_gen;
  logic       [         8:0] amount;

  assign start_gen = gen_q + 1'b1;
  assign amount    = (in_len_i < req_count_q) ? 9'(in_len_i) : 9'(req_count_q);
  assign pending   = pending_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gen_q           <= '0;
      live_q          <= 1'b0;
      open_jobs_q     <= '0;
      pending_valid_q <= 1'b0;
    end else begin
      if (dut.stop) live_q <= 1'b0;
      if (dut.start) begin
        gen_q            <= start_gen;
        live_q           <= 1'b1;
        base_q           <= table_entry.in_addr;
        expect_q         <= '0;
        data_beats_q     <= '0;
        data_beats_due_q <= 6'((amount + 9'd7) >> 3);
      end
      if (dut.pop && !dut.discarding) expect_q <= expect_q + 1'b1;
      if (dut.emit && dut.send_data) data_beats_q <= data_beats_q + 1'b1;
      open_jobs_q <= open_jobs_q + 2'(dut.start)
          - 2'(dut.job_end || (abort_i && dut.current_valid_q));
      if (dut.raise) begin
        pending_valid_q <= 1'b1;
        pending_q.gen   <= gen_q;
        pending_q.first <= index_t'(dut.ar_addr_q - base_q);
        pending_q.len   <= AxiLenWidth'(dut.burst_beats - 1'b1);
      end else if (rd_req_valid[1] && rd_req_ready[1]) begin
        pending_valid_q <= 1'b0;
      end
    end
  end

  // Expected counts from the slave's own record
  owed_t        owed;
  queue_count_t skipped;

  always_comb begin
    owed    = '0;
    skipped = '0;
    if (pending_valid_q) begin
      owed = owed + owed_t'(pending_q.len) + 1'b1;
      if (!(live_q && pending_q.gen == gen_q)) skipped = skipped + 1'b1;
    end
    for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
      if (entry < 32'(queue_count_q)) begin
        owed = owed + owed_t'(queue_q[entry].len) + 1'b1;
        if (!(live_q && queue_q[entry].gen == gen_q)) skipped = skipped + 1'b1;
      end
    end
    owed = owed - owed_t'(beat_q);
  end

  // QUIESCE AND DRAIN

  logic [AgeWidth-1:0] quiesce_age_q;
  logic                ar_waiting_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      quiesce_age_q <= '0;
      ar_waiting_q  <= 1'b0;
    end else begin
      if (quiesce && quiesce_age_q != AgeWidth'(DRAIN)) quiesce_age_q <= quiesce_age_q + 1'b1;
      ar_waiting_q <= arvalid && !arready_i;
    end
  end

`ifdef FV_DRAIN
  // From QUIESCE on the slave answers at once: it takes every address and returns a beat in
  // every cycle in which one is owed.
  always_comb begin
    if (rst_ni && quiesce) begin
      assume (arready_i);
      if (queue_count_q != '0 || desc_outstanding) assume (rvalid_i);
    end
  end

  always_comb begin
    if (rst_ni && quiesce_age_q == AgeWidth'(DRAIN)) assert (idle);
  end
`endif

  // PROPERTIES

  logic [7:0] head_identity;

  assign head_identity = dut.head.data[7:0];

  // Accounting: every beat owed was reserved, RREADY stays high while one is owed, and no count
  // leaves its range
`ifdef FV_COUNTS
  always_comb begin
    if (rst_ni) begin
      assert (32'(dut.reserved_q) == 32'(owed));
      assert (32'(dut.level) + 32'(dut.reserved_q) <= BUFFER);
      if (dut.keep) assert (dut.push_ready);
      if (owed != '0 || desc_open_q) assert (rready);
      assert (32'(dut.bursts_q) == 32'(pending_valid_q) + 32'(queue_count_q));
      assert (32'(dut.bursts_q) <= BURSTS);
      assert (32'(u_port.bursts_q) == 32'(queue_count_q) + 32'(desc_outstanding));
      assert (dut.discard_q <= dut.level);
      assert (queue_count_q <= queue_count_t'(BURSTS));

      // Every started job ends exactly once
      assert (open_jobs_q <= 2'd1);
      assert (32'(open_jobs_q) == 32'(dut.current_valid_q));

      // QUIESCE: no new address, and idle only with nothing owed
      if (quiesce && arvalid) assert (ar_waiting_q);
      if (idle) assert (queue_count_q == '0 && !desc_outstanding && !arvalid);
    end
  end
`endif

`ifdef FV_JOBS
  // Dropped jobs: the skip count is exactly the bursts of dropped jobs still outstanding, a kept
  // beat is the live job's, the job sends its own entries in order and all its data, and an
  // entry removed after an abort never belongs to a job that started later.
  always_comb begin
    if (rst_ni) begin
      assert (32'(dut.skip_q) == 32'(skipped));
      if (dut.keep) assert (live_q && rdata[7:5] == gen_q);
      if (dut.emit && (dut.send_data || dut.send_error)) begin
        assert (dut.current_valid_q && head_identity == identity(gen_q, expect_q, 1'b0));
      end
      if (dut.pop && dut.discarding) begin
        assert (!dut.current_valid_q || head_identity[7:5] != gen_q);
      end
      if (dut.job_end && !dut.send_error) begin
        assert (data_beats_q + 6'(dut.send_data) == data_beats_due_q);
      end
      if (dut.emit && dut.send_data) assert (data_beats_q < data_beats_due_q);
    end
  end
`endif

  // REACHABILITY

`ifdef FV_COVER
  always_comb begin
    if (rst_ni) begin
      cover (dut.pop && dut.discarding && dut.current_valid_q);
      cover (dut.skip_q == 2'd2);
      cover (dut.job_end && dut.send_error && dut.skip_q != '0);
      cover (32'(dut.level) + 32'(dut.reserved_q) == BUFFER && dut.bursts_q == 2'd2);
      cover (quiesce && idle && dut.reserved_q != '0);
    end
  end
`endif

endmodule
