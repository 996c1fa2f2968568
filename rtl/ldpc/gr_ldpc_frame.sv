// One frame slot of the scheduler: entry queue, position, scoreboard and stop test of its frame.
module gr_ldpc_frame
  import gr_ldpc_pkg::*;
#(
  parameter  gr_ldpc_cfg_t CFG             = GR_LDPC_CFG,
  parameter  type          job_t           = gr_ldpc_pkg::job_t,
  parameter  type          entry_t         = gr_ldpc_pkg::entry_t,
  parameter  type          etag_t          = gr_ldpc_pkg::etag_t,
  parameter  bit           Index           = 1'b0,
  parameter  int unsigned  QueueDepth      = 4,
  localparam int unsigned  QueueLevelWidth = $clog2(QueueDepth + 1)
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic                             stop_i,             // open no new layer
  input  logic                             abort_i,
  // job
  input  logic                             start_i,
  input  job_t                             job_i,
  input  hd_buf_t                          hd_buf_i,
  output logic                             busy_o,
  output tag_t                             tag_o,
  // entry fetch
  output logic                             fetch_req_o,
  output logic       [QueueLevelWidth-1:0] fetch_level_o,
  output code_slot_t                       fetch_code_o,
  output entry_idx_t                       fetch_index_o,
  input  logic                             fetch_grant_i,
  input  entry_t                           entry_i,            // the cycle after the grant
  // issue
  output logic                             head_ready_o,
  output logic                             layer_open_o,
  output etag_t                            head_tag_o,
  output logic                             head_input_o,       // first read of its column
  output logic                             in_slot_o,
  input  logic                             issue_i,
  // write-backs and stop test
  input  logic                             landed_i,
  input  col_t                             landed_column_i,
  input  logic                             fail_i,
  // release and finish
  output logic                             release_req_o,
  input  logic                             release_ack_i,
  output logic                             finish_req_o,
  input  logic                             finish_ack_i,
  output hd_buf_t                          done_hd_buf_o,
  output iter_t                            done_iterations_o,
  output logic                             done_parity_ok_o,
  output logic                             done_early_stop_o,
  output logic                             done_aborted_o
);

  localparam int unsigned QueuePtrWidth = $clog2(QueueDepth);
  localparam int unsigned FlightWidth = $clog2(CFG.qfifo_depth + QsnStages + 1);

  typedef enum logic [1:0] {
    FrameIdle,
    FrameRun,
    FrameWait,
    FrameFinish
  } state_e;

  typedef struct packed {
    entry_t     entry;
    entry_idx_t index;
  } queued_t;

  typedef logic [QueuePtrWidth-1:0] queue_ptr_t;
  typedef logic [QueueLevelWidth-1:0] queue_level_t;
  typedef logic [FlightWidth-1:0] flight_t;
  typedef logic [MaxColumns-1:0] column_set_t;

  state_e                         state_q;
  state_e                         state_d;
  job_t                           job_q;
  hd_buf_t                        hd_buf_q;
  iter_t                          iteration_q;
  logic         [ LayerWidth-1:0] layer_q;
  logic         [DegreeWidth-1:0] position_q;
  flight_t                        in_flight_q;
  column_set_t                    scoreboard_q;
  column_set_t                    first_read_q;  // column written at least once
  logic                           fail_q;
  logic                           in_held_q;
  iter_t                          done_iterations_q;
  logic                           done_parity_ok_q;
  logic                           done_early_stop_q;
  logic                           done_aborted_q;

  // ENTRY QUEUE

  queued_t      [ QueueDepth-1:0] queue_q;
  queue_ptr_t                     queue_rd_q;
  queue_ptr_t                     queue_wr_q;
  queue_level_t                   queue_count_q;
  logic                           pending_q;  // entry RAM data arrives this cycle
  entry_idx_t                     pending_index_q;
  entry_idx_t                     fetch_index_q;
  entry_idx_t                     last_index;
  queued_t                        head;
  logic                           head_valid;
  logic                           active;

  assign last_index    = entry_idx_t'(job_q.entries - 1'b1);
  assign active        = state_q inside {FrameRun, FrameWait};
  assign head          = queue_q[queue_rd_q];
  assign head_valid    = queue_count_q != '0;
  assign fetch_level_o = queue_count_q + queue_level_t'(pending_q);
  assign fetch_req_o   = active && fetch_level_o < queue_level_t'(QueueDepth);
  assign fetch_code_o  = job_q.ctx.code;
  assign fetch_index_o = fetch_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_rd_q      <= '0;
      queue_wr_q      <= '0;
      queue_count_q   <= '0;
      pending_q       <= 1'b0;
      pending_index_q <= '0;
      fetch_index_q   <= '0;
    end else if (start_i) begin
      queue_rd_q    <= '0;
      queue_wr_q    <= '0;
      queue_count_q <= '0;
      pending_q     <= 1'b0;
      fetch_index_q <= '0;
    end else begin
      pending_q <= fetch_grant_i;
      if (fetch_grant_i) begin
        pending_index_q <= fetch_index_q;
        fetch_index_q   <= (fetch_index_q == last_index) ? '0 : fetch_index_q + 1'b1;
      end
      if (pending_q) queue_wr_q <= queue_wr_q + 1'b1;
      if (issue_i) queue_rd_q <= queue_rd_q + 1'b1;
      queue_count_q <= queue_count_q + queue_level_t'(pending_q) - queue_level_t'(issue_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pending_q) queue_q[queue_wr_q] <= '{entry: entry_i, index: pending_index_q};
  end

  // ISSUE

  logic iteration_end;
  logic last_iteration;
  logic counts;
  logic drained;

  assign iteration_end = head.entry.last && head.index == last_index;
  assign last_iteration = iteration_q == job_q.ctx.iterations;
  assign counts = job_q.ctx.early_stop || last_iteration;
  assign drained = in_flight_q == '0;
  assign layer_open_o = position_q != '0;

  // An abort lets the open layer run to its end, so that its minimum completes and every
  // issued entry is written back. A decision taken in the cycle of the abort stands.
  assign head_ready_o = state_q == FrameRun && head_valid && !scoreboard_q[head.entry.column]
      && !(stop_i && !layer_open_o);
  assign head_input_o = !first_read_q[head.entry.column];
  assign in_slot_o = job_q.in_slot;

  always_comb begin
    head_tag_o           = '0;
    head_tag_o.frame     = Index;
    head_tag_o.column    = head.entry.column;
    head_tag_o.shift     = head.entry.shift;
    head_tag_o.z         = job_q.desc.z;
    head_tag_o.entry     = head.index;
    head_tag_o.position  = position_q;
    head_tag_o.first     = !layer_open_o;
    head_tag_o.last      = head.entry.last;
    head_tag_o.info      = NbWidth'(head.entry.column) < job_q.desc.nb - NbWidth'(job_q.desc.mb);
    head_tag_o.counts    = counts;
    head_tag_o.hd_buf    = hd_buf_q;
    head_tag_o.scale     = job_q.ctx.scale;
    head_tag_o.offset    = job_q.ctx.offset;
    head_tag_o.iteration = iteration_q;
    head_tag_o.layer     = layer_q;
  end

  // ITERATIONS AND STOP TEST

  logic finish_normal;
  logic finish_aborted;
  logic next_iteration;

  always_comb begin
    state_d        = state_q;
    finish_normal  = 1'b0;
    finish_aborted = 1'b0;
    next_iteration = 1'b0;

    unique case (state_q)
      FrameIdle: begin
        if (start_i) state_d = FrameRun;
      end
      FrameRun: begin
        if (issue_i && iteration_end) begin
          if (counts) begin
            state_d = FrameWait;
          end else begin
            next_iteration = 1'b1;
          end
        end else if (abort_i && !layer_open_o && drained) begin
          finish_aborted = 1'b1;
        end
      end
      FrameWait: begin
        if (drained) begin
          if (abort_i) begin
            finish_aborted = 1'b1;
          end else if ((job_q.ctx.early_stop && !fail_q) || last_iteration) begin
            finish_normal = 1'b1;
          end else begin
            next_iteration = 1'b1;
            state_d        = FrameRun;
          end
        end
      end
      FrameFinish: begin
        if (finish_ack_i) state_d = FrameIdle;
      end
      default: state_d = FrameIdle;
    endcase

    if (finish_normal || finish_aborted) state_d = FrameFinish;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= FrameIdle;
      job_q             <= '0;
      hd_buf_q          <= '0;
      iteration_q       <= '0;
      layer_q           <= '0;
      position_q        <= '0;
      fail_q            <= 1'b0;
      done_iterations_q <= '0;
      done_parity_ok_q  <= 1'b0;
      done_early_stop_q <= 1'b0;
      done_aborted_q    <= 1'b0;
    end else begin
      state_q <= state_d;

      if (start_i) begin
        job_q       <= job_i;
        hd_buf_q    <= hd_buf_i;
        iteration_q <= iter_t'(1);
        layer_q     <= '0;
        position_q  <= '0;
      end

      if (issue_i) begin
        position_q <= head.entry.last ? '0 : position_q + 1'b1;
        if (head.entry.last) layer_q <= iteration_end ? '0 : layer_q + 1'b1;
      end

      if (next_iteration) iteration_q <= iteration_q + 1'b1;

      if (start_i || (next_iteration && state_q == FrameWait)) begin
        fail_q <= 1'b0;
      end else if (fail_i) begin
        fail_q <= 1'b1;
      end

      if (finish_normal) begin
        done_iterations_q <= iteration_q;
        done_parity_ok_q  <= !fail_q;
        done_early_stop_q <= job_q.ctx.early_stop && !fail_q && !last_iteration;
        done_aborted_q    <= 1'b0;
      end else if (finish_aborted) begin
        done_iterations_q <= '0;
        done_parity_ok_q  <= 1'b0;
        done_early_stop_q <= 1'b0;
        done_aborted_q    <= 1'b1;
      end
    end
  end

  // SCOREBOARD AND FIRST READS

  logic all_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q  <= '0;
      scoreboard_q <= '0;
      first_read_q <= '0;
    end else if (start_i) begin
      in_flight_q  <= '0;
      scoreboard_q <= '0;
      first_read_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + flight_t'(issue_i) - flight_t'(landed_i);
      for (int unsigned c = 0; c < MaxColumns; c++) begin
        if (issue_i && head.entry.column == col_t'(c)) scoreboard_q[c] <= 1'b1;
        if (landed_i && landed_column_i == col_t'(c)) begin
          scoreboard_q[c] <= 1'b0;
          first_read_q[c] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    all_read = 1'b1;
    for (int unsigned c = 0; c < MaxColumns; c++) begin
      if (NbWidth'(c) < job_q.desc.nb && !first_read_q[c]) all_read = 1'b0;
    end
  end

  // RELEASE AND FINISH

  // The input slot goes back once every column has been written, or at the finish of a frame
  // that never got that far. The frame slot waits for it, so that the release is not lost.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_held_q <= 1'b0;
    end else if (start_i) begin
      in_held_q <= 1'b1;
    end else if (release_ack_i) begin
      in_held_q <= 1'b0;
    end
  end

  assign release_req_o     = in_held_q && (all_read || state_q == FrameFinish);
  assign finish_req_o      = state_q == FrameFinish && !in_held_q;
  assign busy_o            = state_q != FrameIdle;
  assign tag_o             = job_q.ctx.tag;
  assign done_hd_buf_o     = hd_buf_q;
  assign done_iterations_o = done_iterations_q;
  assign done_parity_ok_o  = done_parity_ok_q;
  assign done_early_stop_o = done_early_stop_q;
  assign done_aborted_o    = done_aborted_q;

  logic unused_job;
  assign unused_job = ^{job_q.seq, job_q.desc.p};

  // ASSERTIONS

`ifndef SYNTHESIS
  typedef logic [EntryCountWidth+IterWidth-1:0] total_t;

  total_t issued_q;  // since the start of the frame
  total_t landed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      landed_q <= '0;
    end else if (start_i) begin
      issued_q <= '0;
      landed_q <= '0;
    end else begin
      issued_q <= issued_q + total_t'(issue_i);
      landed_q <= landed_q + total_t'(landed_i);
    end
  end

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == FrameIdle);

  a_start_no_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !pending_q);

  a_issue_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> head_ready_o);

  a_no_read_of_marked_column :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_i |-> !scoreboard_q[head.entry.column]);

  a_landed_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      landed_i |-> scoreboard_q[landed_column_i]);

  a_in_flight_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) landed_i |-> in_flight_q != '0);

  // Nothing lands after the stop decision or in a released slot.
  a_no_write_after_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      landed_i || fail_i |-> state_q inside {FrameRun, FrameWait});

  // Every flag of an iteration arrives before its last write-back lands.
  a_flags_before_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == FrameWait && drained |-> !fail_i);

  a_scoreboard_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'($countones(
      scoreboard_q
  )) == 32'(in_flight_q));

  a_written_back_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issued_q == landed_q + total_t'(in_flight_q));

  a_finished_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == FrameFinish |-> drained && issued_q == landed_q);

  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_level_o <= queue_level_t'(QueueDepth));

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_grant_i |-> fetch_req_o);

  a_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_ack_i |-> release_req_o);

  a_finish_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish_ack_i |-> finish_req_o);

  a_iteration_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_o |-> iteration_q >= iter_t'(1) && iteration_q <= job_q.ctx.iterations);

  if (2 ** QueuePtrWidth != QueueDepth) begin : g_depth_check
    $error("the entry queue depth must be a power of two");
  end
`endif

endmodule
