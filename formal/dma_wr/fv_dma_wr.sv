// Formal harness of the DMA output writer, status writer and AXI write port against a free slave.

// Properties proved by the accounting task are assumed by the tasks that build on them.
`ifdef FV_COUNTS_ASSUMED
`define FV_CHECK assume
`else
`define FV_CHECK assert
`endif

module fv_dma_wr
  import gr_ctc_pkg::*;
#(
  parameter  int unsigned MAX_BEATS     = 4,
  parameter  int unsigned CLOSED_BURSTS = 2,
  parameter  int unsigned OPEN_BURSTS   = 2,
  parameter  int unsigned STATUS_WRITES = 2,
  parameter  int unsigned STEER_DEPTH   = 4,
  parameter  int unsigned WORK_MAX      = OPEN_BURSTS * (MAX_BEATS + 1) + 2 * STATUS_WRITES,
  localparam int unsigned QueueDepth    = OPEN_BURSTS + STATUS_WRITES + 1
) (
  input logic       clk_i,
  input logic       quiesce_i,
  // output stage
  input logic       job_i,           // offer a job
  input logic       decoded_i,       // it has decoded bits
  input logic [2:0] job_beats_i,     // stream beats minus one
  input logic       tvalid_i,
  input logic [7:0] last_keep_i,
  input logic       status_valid_i,
  input logic [1:0] status_flags_i,
  // status FIFO
  input logic       post_ready_i,
  // AXI slave
  input logic       awready_i,
  input logic       wready_i,
  input logic       bvalid_i,
  input logic       bid_i,
  input logic [1:0] bresp_i
);

  localparam int unsigned CountWidth = 4;
  localparam int unsigned OwedWidth = $clog2(QueueDepth * MAX_BEATS + 1);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [OwedWidth-1:0] owed_t;
  typedef logic [$clog2(QueueDepth+1)-1:0] queue_count_t;

  typedef struct packed {
    logic                   id;
    logic [AxiLenWidth-1:0] len;
  } aw_t;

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

  // SLOT TABLE

  // Addresses are free constants per slot, within 64 KB so that bursts can meet a 4 KB boundary.
  logic [15:4] out_addr_q   [DmaSlots];
  logic [15:4] status_addr_q[DmaSlots];
  logic        post_q       [DmaSlots];

  always_ff @(posedge clk_i) begin
    out_addr_q    <= out_addr_q;
    status_addr_q <= status_addr_q;
    post_q        <= post_q;
  end

  slot_t     wr_slot;
  slot_t     status_slot;
  dma_slot_t wr_entry;
  dma_slot_t status_entry;

  always_comb begin
    wr_entry                 = '0;
    wr_entry.out_addr        = beat_addr_t'(out_addr_q[wr_slot]);
    status_entry             = '0;
    status_entry.status_addr = beat_addr_t'(status_addr_q[status_slot]);
    status_entry.post        = post_q[status_slot];
  end

  // OUTPUT STAGE

  // Jobs leave in order. A decoded job sends its stream and then its status, any other job only
  // its status, as the output stage does.
  typedef enum logic [1:0] {
    OutIdle,
    OutSend,
    OutStatus
  } out_state_e;

  out_state_e                       out_state_q;
  slot_t                            job_slot_q;
  logic                             job_decoded_q;
  logic       [                2:0] beats_left_q;
  logic                             s_tvalid;
  logic                             s_tready;
  logic                             s_tlast;
  logic       [AxisDataWidth/8-1:0] s_tkeep;
  logic                             s_take;
  status_t                          status;
  logic                             status_ready;
  logic                             status_valid;
  logic                             status_take;

  assign s_tvalid     = out_state_q == OutSend && tvalid_i;
  assign s_tlast      = beats_left_q == '0;
  assign s_tkeep      = s_tlast ? last_keep_i : '1;
  assign s_take       = s_tvalid && s_tready;
  assign status_valid = out_state_q == OutStatus && status_valid_i;
  assign status_take  = status_valid && status_ready;

  always_comb begin
    status             = '0;
    status.tag         = tag_t'(job_slot_q);
    status.halves      = job_decoded_q ? half_t'(1) : '0;
    status.aborted     = status_flags_i[0] && !job_decoded_q;
    status.write_error = 1'b0;
    status.crc_pass    = status_flags_i[1];
  end

  // A valid stays until taken, with its payload, and the last keep is contiguous from lane 0.
  logic s_waiting_q;
  logic status_waiting_q;
  logic [1:0] status_flags_q;

  always_ff @(posedge clk_i) begin
    s_waiting_q      <= rst_ni && s_tvalid && !s_tready;
    status_waiting_q <= rst_ni && status_valid && !status_ready;
    status_flags_q   <= status_flags_i;
  end

  always_comb begin
    assume (last_keep_i[0] && ((last_keep_i + 1'b1) & last_keep_i) == '0);
    if (s_waiting_q) assume (tvalid_i);
    if (status_waiting_q) assume (status_valid_i && status_flags_i == status_flags_q);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_state_q   <= OutIdle;
      job_slot_q    <= '0;
      job_decoded_q <= 1'b0;
      beats_left_q  <= '0;
    end else begin
      unique case (out_state_q)
        OutIdle: begin
          if (job_i) begin
            out_state_q   <= decoded_i ? OutSend : OutStatus;
            job_decoded_q <= decoded_i;
            beats_left_q  <= job_beats_i;
          end
        end
        OutSend: begin
          if (s_take) begin
            beats_left_q <= beats_left_q - 1'b1;
            if (s_tlast) out_state_q <= OutStatus;
          end
        end
        OutStatus: begin
          if (status_take) begin
            out_state_q <= OutIdle;
            job_slot_q  <= job_slot_q + 1'b1;
          end
        end
        default: out_state_q <= OutIdle;
      endcase
    end
  end

  // DESIGN

  logic                             wr_req_valid[2];
  logic                             wr_req_ready[2];
  dma_addr_req_t                    wr_req      [2];
  logic                             w_valid     [2];
  logic                             w_ready     [2];
  dma_wr_beat_t                     w_beat      [2];
  logic                             b_valid     [2];
  logic                             b_error     [2];
  logic                             done_valid;
  logic                             done_error;
  logic                             wr_busy;
  logic                             status_busy;
  logic                             post_valid;
  status_t                          post;
  logic                             free;
  logic                             idle;

  logic                             awvalid;
  logic          [  AxiIdWidth-1:0] awid;
  logic          [AxiAddrWidth-1:0] awaddr;
  logic          [ AxiLenWidth-1:0] awlen;
  logic          [             2:0] awsize;
  logic          [             1:0] awburst;
  logic                             awlock;
  logic          [             3:0] awcache;
  logic          [             2:0] awprot;
  logic          [             3:0] awqos;
  logic          [             3:0] awregion;
  logic                             wvalid;
  logic          [AxiDataWidth-1:0] wdata;
  logic          [AxiStrbWidth-1:0] wstrb;
  logic                             wlast;
  logic                             bready;

  gr_dma_wr_port #(
    .CFG        (GR_CFG_GATEWAY),
    .STEER_DEPTH(STEER_DEPTH)
  ) u_port (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .req_valid_i     (wr_req_valid),
    .req_ready_o     (wr_req_ready),
    .req_i           (wr_req),
    .w_valid_i       (w_valid),
    .w_ready_o       (w_ready),
    .w_beat_i        (w_beat),
    .b_valid_o       (b_valid),
    .b_error_o       (b_error),
    .m_axi_awvalid_o (awvalid),
    .m_axi_awready_i (awready_i),
    .m_axi_awid_o    (awid),
    .m_axi_awaddr_o  (awaddr),
    .m_axi_awlen_o   (awlen),
    .m_axi_awsize_o  (awsize),
    .m_axi_awburst_o (awburst),
    .m_axi_awlock_o  (awlock),
    .m_axi_awcache_o (awcache),
    .m_axi_awprot_o  (awprot),
    .m_axi_awqos_o   (awqos),
    .m_axi_awregion_o(awregion),
    .m_axi_wvalid_o  (wvalid),
    .m_axi_wready_i  (wready_i),
    .m_axi_wdata_o   (wdata),
    .m_axi_wstrb_o   (wstrb),
    .m_axi_wlast_o   (wlast),
    .m_axi_bvalid_i  (bvalid_i),
    .m_axi_bready_o  (bready),
    .m_axi_bid_i     (AxiIdWidth'(bid_i)),
    .m_axi_bresp_i   (bresp_i),
    .idle_o          (idle)
  );

  gr_dma_wr #(
    .CFG          (GR_CFG_GATEWAY),
    .MAX_BEATS    (MAX_BEATS),
    .CLOSED_BURSTS(CLOSED_BURSTS),
    .OPEN_BURSTS  (OPEN_BURSTS)
  ) u_wr (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .quiesce_i      (quiesce),
    .s_axis_tvalid_i(s_tvalid),
    .s_axis_tready_o(s_tready),
    .s_axis_tdata_i ('0),
    .s_axis_tkeep_i (s_tkeep),
    .s_axis_tuser_i (tag_t'(job_slot_q)),
    .s_axis_tlast_i (s_tlast),
    .slot_o         (wr_slot),
    .slot_i         (wr_entry),
    .aw_valid_o     (wr_req_valid[0]),
    .aw_ready_i     (wr_req_ready[0]),
    .aw_req_o       (wr_req[0]),
    .w_valid_o      (w_valid[0]),
    .w_ready_i      (w_ready[0]),
    .w_beat_o       (w_beat[0]),
    .b_valid_i      (b_valid[0]),
    .b_error_i      (b_error[0]),
    .done_valid_o   (done_valid),
    .done_error_o   (done_error),
    .busy_o         (wr_busy)
  );

  gr_dma_status #(
    .CFG          (GR_CFG_GATEWAY),
    .STATUS_WRITES(STATUS_WRITES)
  ) u_status (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .quiesce_i     (quiesce),
    .status_valid_i(status_valid),
    .status_ready_o(status_ready),
    .status_i      (status),
    .done_valid_i  (done_valid),
    .done_error_i  (done_error),
    .slot_o        (status_slot),
    .slot_i        (status_entry),
    .aw_valid_o    (wr_req_valid[1]),
    .aw_ready_i    (wr_req_ready[1]),
    .aw_req_o      (wr_req[1]),
    .w_valid_o     (w_valid[1]),
    .w_ready_i     (w_ready[1]),
    .w_beat_o      (w_beat[1]),
    .b_valid_i     (b_valid[1]),
    .b_error_i     (b_error[1]),
    .post_valid_o  (post_valid),
    .post_ready_i  (post_ready_i),
    .post_o        (post),
    .free_o        (free),
    .busy_o        (status_busy)
  );

  // AXI SLAVE

  // W follows the addresses in order. A response of either ID may come once the data of the
  // oldest unanswered address of that ID is complete, in any order between the IDs, with any
  // BRESP. BREADY needs no hold rule on BVALID, because it is high once a response is owed.
  aw_t queue_q[QueueDepth];  // addresses whose data is not complete
  queue_count_t queue_count_q;
  logic [AxiLenWidth-1:0] w_beat_q;
  count_t aw_count_q[2];
  count_t w_done_q[2];
  count_t b_count_q[2];
  logic aw_take;
  logic w_take;
  logic w_done;
  logic b_take;

  assign aw_take = awvalid && awready_i;
  assign w_take  = wvalid && wready_i;
  assign w_done  = w_take && wlast;
  assign b_take  = bvalid_i && bready;

  always_comb begin
    if (bvalid_i) assume (b_count_q[bid_i] != w_done_q[bid_i]);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      queue_count_q <= '0;
      w_beat_q      <= '0;
      aw_count_q    <= '{default: '0};
      w_done_q      <= '{default: '0};
      b_count_q     <= '{default: '0};
    end else begin
      if (w_take) begin
        w_beat_q <= wlast ? '0 : w_beat_q + 1'b1;
        if (wlast) begin
          w_done_q[queue_q[0].id] <= w_done_q[queue_q[0].id] + 1'b1;
          for (int unsigned entry = 0; entry + 1 < QueueDepth; entry++) begin
            queue_q[entry] <= queue_q[entry+1];
          end
        end
      end
      if (aw_take) begin
        queue_q[queue_count_q-queue_count_t'(w_done)] <= '{id: awid[0], len: awlen};
        aw_count_q[awid[0]] <= aw_count_q[awid[0]] + 1'b1;
      end
      queue_count_q <= queue_count_q + queue_count_t'(aw_take) - queue_count_t'(w_done);
      if (b_take) b_count_q[bid_i] <= b_count_q[bid_i] + 1'b1;
    end
  end

  // Expected counts from the slave's record
  owed_t  owed;
  count_t open_output;
  count_t open_status;
  count_t unwritten_output;
  count_t unwritten_status;

  always_comb begin
    owed = '0;
    for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
      if (entry < 32'(queue_count_q)) owed = owed + owed_t'(queue_q[entry].len) + 1'b1;
    end
    owed             = owed - owed_t'(w_beat_q);
    open_output      = aw_count_q[0] - b_count_q[0];
    open_status      = aw_count_q[1] - b_count_q[1];
    unwritten_output = aw_count_q[0] - w_done_q[0];
    unwritten_status = aw_count_q[1] - w_done_q[1];
  end

  // Storage slots of the steering FIFO and of the writer's W FIFO, and the lengths of the
  // output addresses still owed data, oldest first
  logic        [$clog2(STEER_DEPTH)-1:0] steer_index  [ QueueDepth];
  logic        [$clog2(OPEN_BURSTS)-1:0] output_index [OPEN_BURSTS];
  logic        [        AxiLenWidth-1:0] output_len   [OPEN_BURSTS];
  int unsigned                           output_count;

  always_comb begin
    automatic int unsigned found = 0;
    for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
      steer_index[entry] =
          $clog2(STEER_DEPTH)'((32'(u_port.u_steer_fifo.read_ptr_q) + entry) % STEER_DEPTH);
    end
    for (int unsigned entry = 0; entry < OPEN_BURSTS; entry++) begin
      output_index[entry] =
          $clog2(OPEN_BURSTS)'((32'(u_wr.u_w_burst_fifo.read_ptr_q) + entry) % OPEN_BURSTS);
      output_len[entry] = '0;
    end
    for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
      if (entry < 32'(queue_count_q) && !queue_q[entry].id && found < OPEN_BURSTS) begin
        output_len[found] = queue_q[entry].len;
        found++;
      end
    end
    output_count = 0;
    for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
      if (entry < 32'(queue_count_q) && !queue_q[entry].id) output_count++;
    end
  end

  // JOB BOOKKEEPING

  // Decoded jobs whose stream has ended, completions given, and status addresses of decoded jobs
  count_t decoded_jobs_q;
  count_t done_q;
  count_t decoded_status_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      decoded_jobs_q   <= '0;
      done_q           <= '0;
      decoded_status_q <= '0;
    end else begin
      if (s_take && s_tlast) decoded_jobs_q <= decoded_jobs_q + 1'b1;
      if (done_valid) done_q <= done_q + 1'b1;
      if (u_status.aw_take && u_status.decoded) decoded_status_q <= decoded_status_q + 1'b1;
    end
  end

  // QUIESCE AND DRAIN

  // Work left on the bus: W beats owed, responses owed, and an address shown with its beats and
  // its response. Under QUIESCE and a slave that answers at once it falls in every cycle, so
  // DMA_IDLE rises at most WORK_MAX cycles after the first cycle without an address shown.
  localparam int unsigned WorkWidth = $clog2(WORK_MAX + 1) + 1;

  typedef logic [WorkWidth-1:0] work_t;

  work_t work;
  work_t work_q;
  logic  aw_waiting_q;
  logic  draining_q;  // QUIESCE and no address shown in the cycle before

  assign work = work_t'(owed) + work_t'(open_output) + work_t'(open_status)
      + (awvalid ? work_t'(awlen) + work_t'(2) : '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_waiting_q <= 1'b0;
      draining_q   <= 1'b0;
      work_q       <= '0;
    end else begin
      aw_waiting_q <= awvalid && !awready_i;
      draining_q   <= quiesce && !awvalid;
      work_q       <= work;
    end
  end

`ifdef FV_DRAIN
  // From QUIESCE on the slave answers at once: it takes every address and beat, and gives a
  // response in every cycle in which one is allowed.
  always_comb begin
    if (rst_ni && quiesce) begin
      assume (awready_i && wready_i);
      if (b_count_q[0] != w_done_q[0] || b_count_q[1] != w_done_q[1]) assume (bvalid_i);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (work <= work_t'(WORK_MAX));
      if (draining_q) begin
        assert (!awvalid);
        if (work_q != '0) assert (work < work_q);
        if (work == '0) assert (idle);
      end
    end
  end
`endif

  // PROPERTIES

`ifdef FV_COUNTS
  always_comb begin
    if (rst_ni) begin
      // Every address gets exactly one response, counted by its own requester
      `FV_CHECK(32'(u_port.outstanding_q) == 32'(open_output) + 32'(open_status));
      `FV_CHECK(32'(u_wr.open_level) == 32'(open_output));
      `FV_CHECK(32'(u_status.result_level) - 32'(u_status.answer_level) == 32'(open_status));
      `FV_CHECK(u_status.answer_level <= u_status.result_level);
      if (b_take) `FV_CHECK(b_valid[bid_i] && !b_valid[!bid_i]);

      // Data steering
      `FV_CHECK(32'(u_port.steer_level) == 32'(queue_count_q));
      `FV_CHECK(32'(u_wr.w_burst_level) == 32'(unwritten_output));
      `FV_CHECK(32'(u_status.w_level) == 32'(unwritten_status));
      `FV_CHECK(queue_count_q < queue_count_t'(QueueDepth));

      // W is steered to the requester of the oldest address with data owed, and each requester
      // holds the lengths of its own addresses in the same order
      `FV_CHECK(32'(u_port.w_count_q) == 32'(w_beat_q));
      `FV_CHECK(32'(u_port.owed_q) == 32'(owed));
      `FV_CHECK(queue_count_q != '0 || w_beat_q == '0);
      `FV_CHECK(queue_count_q == '0 || w_beat_q <= queue_q[0].len);
      `FV_CHECK(32'(open_output) <= OPEN_BURSTS && 32'(open_status) <= STATUS_WRITES);
      `FV_CHECK(unwritten_output <= open_output && unwritten_status <= open_status);
      if (awvalid) begin
        `FV_CHECK(
            awid[0] ? awlen == '0 && 32'(open_status) < STATUS_WRITES
                           : 32'(awlen) < MAX_BEATS && 32'(open_output) < OPEN_BURSTS);
      end
      `FV_CHECK(32'(unwritten_output) == output_count);
      `FV_CHECK(32'(queue_count_q) == 32'(unwritten_output) + 32'(unwritten_status));
      for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
        if (entry < 32'(queue_count_q)) begin
          `FV_CHECK(
              u_port.u_steer_fifo.g_flops.storage_q[steer_index[entry]].id == queue_q[entry].id);
          `FV_CHECK(
              32'(u_port.u_steer_fifo.g_flops.storage_q[steer_index[entry]].len)
                     == 32'(queue_q[entry].len));
          `FV_CHECK(32'(queue_q[entry].len) < (queue_q[entry].id ? 1 : MAX_BEATS));
        end
      end
      for (int unsigned entry = 0; entry < OPEN_BURSTS; entry++) begin
        if (entry < 32'(unwritten_output)) begin
          `FV_CHECK(
              32'(u_wr.u_w_burst_fifo.g_flops.storage_q[output_index[entry]].len)
                     == 32'(output_len[entry]));
        end
      end
      `FV_CHECK(
          32'(u_wr.w_count_q) == ((queue_count_q != '0 && !queue_q[0].id) ? 32'(w_beat_q) : 0));
      if (wr_req_valid[0] || wr_req_valid[1]) `FV_CHECK(u_port.steer_ready);

      // QUIESCE: no new address, and idle only with nothing owed
      if (quiesce && awvalid) `FV_CHECK(aw_waiting_q);
      if (idle) begin
        `FV_CHECK(!awvalid && queue_count_q == '0 && open_output == '0 && open_status == '0);
      end
    end
  end
`endif

`ifdef FV_BEATS
  // Every address gets exactly its beats, with WLAST on the last
  always_comb begin
    if (rst_ni) begin
      if (w_take) assert (queue_count_q != '0 && wlast == (w_beat_q == queue_q[0].len));
    end
  end
`endif

`ifdef FV_JOBS
  // Every decoded job gets exactly one completion, which finds room in its FIFO, before its
  // status is written
  always_comb begin
    if (rst_ni) begin
      if (done_valid) assert (u_status.done_ready);
      assert (32'(done_q) + 32'(u_wr.done_valid_q) <= 32'(decoded_jobs_q));
      assert (32'(decoded_status_q) <= 32'(done_q));
    end
  end
`endif

  // REACHABILITY

`ifdef FV_COVER
  always_comb begin
    if (rst_ni) begin
      cover (32'(open_output) == OPEN_BURSTS && open_status != '0);
      cover (quiesce && idle && decoded_status_q == count_t'(2));
      cover (post_valid && post.write_error && done_q != '0);
      cover (u_port.steer_level == 3'd3);
    end
  end
`endif

endmodule
