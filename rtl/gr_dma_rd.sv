// Input reader: reads the soft values of the job at the loader's head and streams them to it.
module gr_dma_rd #(
  parameter gr_ctc_pkg::gr_ctc_cfg_t CFG          = gr_ctc_pkg::GR_CFG_GATEWAY,
  parameter int unsigned             BUFFER_DEPTH = 32,                          // AXI beats
  parameter int unsigned             BURSTS       = gr_ctc_pkg::DmaRdBursts,
  parameter int unsigned             MAX_BEATS    = gr_ctc_pkg::AxiMaxBeats
) (
  input  logic                                                       clk_i,
  input  logic                                                       rst_ni,
  input  logic                                                       abort_i,
  input  logic                                                       quiesce_i,
  // load requests from the loader
  input  logic                                                       load_req_valid_i,
  input  gr_ctc_pkg::tag_t                                           load_req_tag_i,
  input  logic                      [gr_ctc_pkg::SoftCountWidth-1:0] load_req_count_i,
  // slot table
  output gr_ctc_pkg::slot_t                                          slot_o,
  input  gr_ctc_pkg::dma_slot_t                                      slot_i,
  input  logic                                                       alloc_valid_i,
  input  gr_ctc_pkg::slot_t                                          alloc_slot_i,
  // read port
  output logic                                                       ar_valid_o,
  input  logic                                                       ar_ready_i,
  output gr_ctc_pkg::dma_addr_req_t                                  ar_req_o,
  input  logic                                                       r_valid_i,
  input  gr_ctc_pkg::dma_rd_beat_t                                   r_beat_i,
  // soft stream to the loader
  output logic                                                       m_axis_tvalid_o,
  input  logic                                                       m_axis_tready_i,
  output logic                      [ gr_ctc_pkg::AxisDataWidth-1:0] m_axis_tdata_o,
  output logic                      [        gr_ctc_pkg::TagWidth:0] m_axis_tuser_o,
  output logic                                                       m_axis_tlast_o,
  output logic                                                       m_axis_terror_o,
  output logic                                                       m_axis_tshort_o
);

  import gr_ctc_pkg::*;

  localparam int unsigned BufferDepth = BUFFER_DEPTH;
  localparam int unsigned LevelWidth = $clog2(BufferDepth + 1);
  localparam int unsigned AmountWidth = SoftCountWidth;  // bytes read, at most K
  localparam int unsigned BeatShift = $clog2(AxiBeatBytes);
  localparam int unsigned BeatCountWidth = AmountWidth - BeatShift + 1;
  localparam int unsigned BurstCountWidth = $clog2(BURSTS + 1);
  localparam int unsigned BurstBeatsWidth = $clog2(MAX_BEATS + 1);
  localparam int unsigned PageBeats = 4096 / AxiBeatBytes;
  localparam int unsigned PageWidth = $clog2(PageBeats);
  localparam int unsigned Lanes = AxisSoftLanes;
  localparam int unsigned LaneBytes = AxisDataWidth / 8;

  typedef logic [AmountWidth-1:0] amount_t;
  typedef logic [BeatCountWidth-1:0] beat_count_t;
  typedef logic [LevelWidth-1:0] level_t;
  typedef logic [BurstCountWidth-1:0] burst_count_t;
  typedef logic [BurstBeatsWidth-1:0] burst_beats_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic                    error;
  } entry_t;

  typedef struct packed {
    slot_t   slot;
    amount_t amount;  // bytes to send, min(length, K)
    logic    input_long;   // length over K
    logic    input_short;  // length under K
  } stream_job_t;

  // JOB START

  slot_t                       request_slot;
  logic                        unused_slot;
  logic        [ DmaSlots-1:0] started_q;
  logic                        start;
  logic                        job_room;
  logic                        input_long;
  logic                        input_short;
  amount_t                     amount;
  logic        [AmountWidth:0] amount_rounded;
  beat_count_t                 beats;
  stream_job_t                 start_job;

  // Tags of DMA jobs are slot numbers, so the upper tag bits are zero.
  assign request_slot = slot_t'(load_req_tag_i);
  assign slot_o = request_slot;
  assign unused_slot = ^{load_req_tag_i[TagWidth-1:DmaSlotWidth], slot_i.out_addr,
                         slot_i.status_addr, slot_i.post};

  // The request stays high until the burst's first beat reaches the loader, so each slot starts
  // once and is armed again only when the descriptor fetch allocates it to a new job.
  assign start = load_req_valid_i && !started_q[request_slot] && !abort_i && job_room;

  assign input_long = DmaLenWidth'(load_req_count_i) < slot_i.in_len;
  assign input_short = slot_i.in_len < DmaLenWidth'(load_req_count_i);
  assign amount = input_long ? amount_t'(load_req_count_i) : amount_t'(slot_i.in_len);
  assign amount_rounded = (AmountWidth + 1)'(amount) + (AmountWidth + 1)'(AxiBeatBytes - 1);
  assign beats = beat_count_t'(amount_rounded >> BeatShift);
  assign start_job = '{
          slot: request_slot,
          amount: amount,
          input_long: input_long,
          input_short: input_short
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= '0;
    end else begin
      if (alloc_valid_i) started_q[alloc_slot_i] <= 1'b0;
      if (start) started_q[request_slot] <= 1'b1;
    end
  end

  // READ REQUESTS

  logic                         ar_active_q;
  beat_addr_t                   ar_addr_q;
  beat_count_t                  ar_left_q;
  logic                         req_valid_q;
  dma_addr_req_t                req_q;
  burst_count_t                 bursts_q;  // raised, last beat not yet returned
  level_t                       reserved_q;  // beats raised, not yet returned

  level_t                       level;
  logic          [ PageWidth:0] page_room;
  burst_beats_t                 burst_beats;
  logic          [LevelWidth:0] committed;  // buffer entries held or promised
  logic                         fits;
  logic                         raise;
  logic                         stop;
  logic                         keep;
  logic                         error_now;
  logic                         burst_end;
  burst_count_t                 bursts_next;

  assign page_room = (PageWidth + 1)'(PageBeats) - (PageWidth + 1)'(ar_addr_q[PageWidth+3:4]);

  always_comb begin
    burst_beats = burst_beats_t'(MAX_BEATS);
    if (ar_left_q < beat_count_t'(burst_beats)) burst_beats = burst_beats_t'(ar_left_q);
    if (page_room < (PageWidth + 1)'(burst_beats)) burst_beats = burst_beats_t'(page_room);
  end

  // A burst is raised only when the buffer can take all its beats, so RREADY never drops.
  assign committed = (LevelWidth + 1)'(level) + (LevelWidth + 1)'(reserved_q);
  assign fits = committed + (LevelWidth + 1)'(burst_beats) <= (LevelWidth + 1)'(BufferDepth);
  assign stop = abort_i || error_now;
  assign raise = ar_active_q && !req_valid_q && !quiesce_i && !stop
                 && bursts_q < burst_count_t'(BURSTS) && fits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_active_q <= 1'b0;
      ar_addr_q   <= '0;
      ar_left_q   <= '0;
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else begin
      if (ar_valid_o && ar_ready_i) req_valid_q <= 1'b0;
      if (raise) begin
        req_valid_q <= 1'b1;
        req_q.addr  <= ar_addr_q;
        req_q.len   <= AxiLenWidth'(burst_beats - 1'b1);
        ar_addr_q   <= ar_addr_q + beat_addr_t'(burst_beats);
        ar_left_q   <= ar_left_q - beat_count_t'(burst_beats);
        if (ar_left_q == beat_count_t'(burst_beats)) ar_active_q <= 1'b0;
      end
      if (stop) ar_active_q <= 1'b0;
      if (start) begin
        ar_active_q <= beats != '0;
        ar_addr_q   <= slot_i.in_addr;
        ar_left_q   <= beats;
      end
    end
  end

  assign ar_valid_o = req_valid_q;
  assign ar_req_o   = req_q;

  // READ DATA

  // After a read error or an abort, the remaining beats of every burst still outstanding belong
  // to the dropped job, and they are counted off by their last beats.
  burst_count_t skip_q;

  assign keep        = r_valid_i && skip_q == '0 && !abort_i;
  assign error_now   = keep && r_beat_i.error;
  assign burst_end   = r_valid_i && r_beat_i.last;
  assign bursts_next = bursts_q + burst_count_t'(raise) - burst_count_t'(burst_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts_q   <= '0;
      reserved_q <= '0;
      skip_q     <= '0;
    end else begin
      bursts_q   <= bursts_next;
      reserved_q <= reserved_q + (raise ? level_t'(burst_beats) : '0) - level_t'(r_valid_i);
      if (stop) begin
        skip_q <= bursts_next;
      end else if (burst_end && skip_q != '0) begin
        skip_q <= skip_q - 1'b1;
      end
    end
  end

  // BEAT BUFFER

  entry_t head;
  logic   head_valid;
  logic   pop;
  logic   push_ready;
  logic   error_ready;
  logic   error_valid;
  level_t error_level;
  logic   unused_error;
  level_t discard_q;  // entries of a dropped job still to be removed
  logic   discarding;

  // The error flags sit in a FIFO of their own, so the data FIFO stays within the flop limit of
  // the RAM wrappers.
  gr_fifo #(
    .data_t(logic [AxiDataWidth-1:0]),
    .DEPTH (BufferDepth)
  ) u_buffer (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(keep),
    .push_ready_o(push_ready),
    .push_data_i (r_beat_i.data),
    .pop_valid_o (head_valid),
    .pop_ready_i (pop),
    .pop_data_o  (head.data),
    .level_o     (level)
  );

  gr_fifo #(
    .data_t(logic),
    .DEPTH (BufferDepth)
  ) u_error (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(keep),
    .push_ready_o(error_ready),
    .push_data_i (r_beat_i.error),
    .pop_valid_o (error_valid),
    .pop_ready_i (pop),
    .pop_data_o  (head.error),
    .level_o     (error_level)
  );

  assign unused_error = ^{error_ready, error_valid, error_level};

  assign discarding   = discard_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= '0;
    end else if (abort_i) begin
      discard_q <= level - level_t'(pop);
    end else if (discarding) begin
      discard_q <= discard_q - 1'b1;
    end
  end

  // CURRENT JOB

  // One job at a time is enough. A job ends here by the cycle in which the loader takes its last
  // value, and the loader raises its next request only after that.
  logic        current_valid_q;
  stream_job_t current_q;
  amount_t     left_q;  // bytes of the current job still to send
  logic        first_q;  // next beat starts the burst
  logic        extra_q;  // closing beat of a long job owed
  logic        upper_q;  // next beat takes the upper half of the head entry
  logic        job_end;

  assign job_room = !current_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
      current_q       <= '0;
    end else if (abort_i || job_end) begin
      current_valid_q <= 1'b0;
    end else if (start) begin
      current_valid_q <= 1'b1;
      current_q       <= start_job;
    end
  end

  // STREAM BEATS

  logic                     out_valid_q;
  logic                     out_free;
  logic                     emit;
  logic                     send_data;
  logic                     send_error;
  logic                     send_empty;
  logic                     final_beat;
  logic [AxisDataWidth-1:0] half_data;
  logic [AxisDataWidth-1:0] beat_data;
  logic                     beat_start;
  logic                     beat_last;
  logic                     beat_error;
  logic                     beat_short;

  assign out_free = !out_valid_q || m_axis_tready_i;
  assign send_empty = current_q.amount == '0 || extra_q;
  assign send_error = !send_empty && head_valid && head.error;
  assign send_data = !send_empty && head_valid && !head.error;
  assign emit = out_free && current_valid_q && !discarding && !abort_i
                && (send_empty || head_valid);
  assign final_beat = left_q <= amount_t'(LaneBytes);

  assign half_data = head.data[AxisDataWidth*upper_q+:AxisDataWidth];

  always_comb begin
    beat_data  = '0;
    beat_start = first_q;
    beat_last  = 1'b1;
    beat_error = 1'b0;
    beat_short = 1'b0;
    if (send_empty) begin
      // A zero length sends one empty beat, and a long job a closing beat after value K-1.
      beat_short = current_q.amount == '0;
    end else if (send_error) begin
      beat_error = 1'b1;
    end else begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (!final_beat || amount_t'(lane) < left_q) begin
          beat_data[SoftWidth*lane+:SoftWidth] = half_data[SoftWidth*lane+:SoftWidth];
        end
      end
      beat_last  = final_beat && !current_q.input_long;
      beat_short = final_beat && current_q.input_short;
    end
  end

  // Entries leave at their upper half, or at the end of the job's data.
  assign pop = discarding || (emit && (send_error || (send_data && (upper_q || final_beat))));
  assign job_end = emit && (send_empty || send_error || (final_beat && !current_q.input_long));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q  <= '0;
      first_q <= 1'b0;
      extra_q <= 1'b0;
      upper_q <= 1'b0;
    end else if (abort_i) begin
      upper_q <= 1'b0;
    end else if (start) begin
      left_q  <= start_job.amount;
      first_q <= 1'b1;
      extra_q <= 1'b0;
      upper_q <= 1'b0;
    end else if (emit) begin
      first_q <= 1'b0;
      if (send_data) begin
        left_q  <= left_q - amount_t'(LaneBytes);
        upper_q <= !upper_q && !final_beat;
        extra_q <= final_beat && current_q.input_long;
      end
    end
  end

  // OUTPUT REGISTER

  // A beat already offered stays until taken, even across an abort. The loader has dropped the
  // job by then and discards the beat without counting it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q     <= 1'b0;
      m_axis_tdata_o  <= '0;
      m_axis_tuser_o  <= '0;
      m_axis_tlast_o  <= 1'b0;
      m_axis_terror_o <= 1'b0;
      m_axis_tshort_o <= 1'b0;
    end else if (emit) begin
      out_valid_q     <= 1'b1;
      m_axis_tdata_o  <= beat_data;
      m_axis_tuser_o  <= {beat_start, tag_t'(current_q.slot)};
      m_axis_tlast_o  <= beat_last;
      m_axis_terror_o <= beat_error;
      m_axis_tshort_o <= beat_short;
    end else if (m_axis_tready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  assign m_axis_tvalid_o = out_valid_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_req_o
  ));

  a_stream_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable(
      {m_axis_tdata_o, m_axis_tuser_o, m_axis_tlast_o, m_axis_terror_o, m_axis_tshort_o}
  ));

  a_buffer_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) keep |-> push_ready)
  else $error("input beat with no room in the buffer");

  a_reserved_covers_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> reserved_q != '0)
  else $error("input beat that no burst reserved");

  a_bursts_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bursts_q <= burst_count_t'(BURSTS));

  a_skip_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skip_q <= bursts_q);

  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(level) + int'(reserved_q) <= BufferDepth);

  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !ar_active_q)
  else $error("input read started while the previous job still reads");

  a_one_load_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_req_valid_i && current_valid_q |-> request_slot == current_q.slot)
  else $error("load request for another job while one is read");

  a_discard_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) discard_q <= level);

  a_burst_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      raise |-> burst_beats != '0 && (PageWidth + 1)'(burst_beats) <= page_room);

  a_burst_end_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_end |-> bursts_q != '0)
  else $error("last input beat with no burst outstanding");

  a_reserved_with_bursts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (reserved_q == '0) == (bursts_q == '0)
      && int'(reserved_q) >= int'(bursts_q) && int'(reserved_q) <= int'(bursts_q) * MAX_BEATS);

  // Entries pushed since the last abort, and the beats kept and sent for the current job
  level_t      fresh_q;
  logic        failed_q;  // the current job met a read error
  beat_count_t kept_q;
  beat_count_t beats_q;
  amount_t     sent_q;  // stream data beats
  logic        old_entry;
  amount_t     sent_due;

  assign old_entry = level != fresh_q;
  assign sent_due  = amount_t'(((AmountWidth + 1)'(current_q.amount) + (AmountWidth + 1)'(7)) >> 3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q  <= '0;
      failed_q <= 1'b0;
      kept_q   <= '0;
      beats_q  <= '0;
      sent_q   <= '0;
    end else begin
      fresh_q <= abort_i ? '0 : fresh_q + level_t'(keep) - level_t'(pop && !old_entry);
      if (error_now) failed_q <= 1'b1;
      if (keep) kept_q <= kept_q + 1'b1;
      if (emit && send_data) sent_q <= sent_q + 1'b1;
      if (start) begin
        failed_q <= 1'b0;
        kept_q   <= '0;
        beats_q  <= beats;
        sent_q   <= '0;
      end
    end
  end

  a_keep_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      keep |-> current_valid_q && !failed_q && kept_q < beats_q)
  else $error("input beat kept for a dropped job or past the job's reads");

  a_discard_only_old :
  assert property (@(posedge clk_i) disable iff (!rst_ni) discard_q == level - fresh_q)
  else $error("discard count differs from the entries buffered before the abort");

  a_send_only_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit && (send_data || send_error) |-> !old_entry);

  a_job_ends_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_end |-> current_valid_q);

  a_job_data_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_end && !send_error |-> sent_q + amount_t'(send_data) == sent_due)
  else $error("input job ended before or after all its values");

  if (!CFG.has_dma || AxiDataWidth != 2 * AxisDataWidth || SoftWidth != 8) begin : g_config_check
    $error("an AXI beat must hold two stream beats of one-byte values");
  end
`endif

endmodule
