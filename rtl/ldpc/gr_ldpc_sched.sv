// Entry scheduler of the core: two frame slots alternating layer by layer.
module gr_ldpc_sched
  import gr_ldpc_pkg::*;
#(
  parameter  gr_ldpc_cfg_t CFG            = GR_LDPC_CFG,
  parameter  type          job_t          = gr_ldpc_pkg::job_t,
  parameter  type          entry_t        = gr_ldpc_pkg::entry_t,
  parameter  type          done_t         = gr_ldpc_pkg::done_t,
  parameter  type          etag_t         = gr_ldpc_pkg::etag_t,
  localparam int unsigned  EntryAddrWidth = CodeSlotWidth + EntryWidth
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         abort_i,
  // jobs
  input  logic                         job_valid_i,
  output logic                         job_ready_o,
  input  job_t                         job_i,
  // entry RAM
  output logic                         entry_re_o,
  output logic    [EntryAddrWidth-1:0] entry_raddr_o,
  input  entry_t                       entry_i,
  // issue
  output logic                         issue_valid_o,
  output etag_t                        issue_tag_o,
  output logic                         issue_input_o,      // read the input slot
  output logic                         issue_in_slot_o,
  // returns from the datapath
  input  logic                         wr_valid_i,
  input  etag_t                        wr_tag_i,
  input  logic                         parity_valid_i,
  input  etag_t                        parity_tag_i,
  input  logic                         parity_fail_i,
  input  logic                         landed_i,
  input  etag_t                        landed_tag_i,
  input  logic                         landed_changed_i,
  output tag_t    [    FrameSlots-1:0] frame_tag_o,
  // input slots
  output logic                         in_release_o,
  output logic                         in_release_slot_o,
  // finished frames and decision buffers
  output logic                         done_valid_o,
  output done_t                        done_o,
  input  logic                         hd_free_i,
  input  hd_buf_t                      hd_free_buf_i,
  output logic                         decoding_o
);

  localparam int unsigned QueueDepth = 4;  // entries fetched ahead, each frame slot
  localparam int unsigned QueueLevelWidth = $clog2(QueueDepth + 1);
  localparam int unsigned CreditWidth = $clog2(CFG.qfifo_depth + 1);
  localparam int unsigned LayerCreditWidth = $clog2(CFG.layer_states + 1);

  typedef logic [CreditWidth-1:0] credit_t;
  typedef logic [LayerCreditWidth-1:0] layer_credit_t;

  // FRAME SLOTS

  logic       [FrameSlots-1:0]                      busy;
  logic       [FrameSlots-1:0]                      start;
  logic       [FrameSlots-1:0]                      fetch_req;
  logic       [FrameSlots-1:0][QueueLevelWidth-1:0] fetch_level;
  code_slot_t [FrameSlots-1:0]                      fetch_code;
  entry_idx_t [FrameSlots-1:0]                      fetch_index;
  logic       [FrameSlots-1:0]                      fetch_grant;
  logic       [FrameSlots-1:0]                      head_ready;
  logic       [FrameSlots-1:0]                      layer_open;
  etag_t      [FrameSlots-1:0]                      head_tag;
  logic       [FrameSlots-1:0]                      head_input;
  logic       [FrameSlots-1:0]                      in_slot;
  logic       [FrameSlots-1:0]                      issue;
  logic       [FrameSlots-1:0]                      landed;
  logic       [FrameSlots-1:0]                      fail;
  logic       [FrameSlots-1:0]                      release_req;
  logic       [FrameSlots-1:0]                      release_ack;
  logic       [FrameSlots-1:0]                      finish_req;
  logic       [FrameSlots-1:0]                      finish_ack;
  hd_buf_t    [FrameSlots-1:0]                      done_hd_buf;
  iter_t      [FrameSlots-1:0]                      done_iterations;
  logic       [FrameSlots-1:0]                      done_parity_ok;
  logic       [FrameSlots-1:0]                      done_early_stop;
  logic       [FrameSlots-1:0]                      done_aborted;

  logic                                             abort_q;
  logic                                             stop_layers;
  hd_buf_t                                          hd_next_q;
  logic       [ HdBuffers-1:0]                      hd_busy_q;

  assign stop_layers = abort_i || abort_q;

  for (genvar f = 0; f < FrameSlots; f++) begin : g_frame
    assign landed[f] = landed_i && landed_tag_i.frame == f[0];
    assign fail[f] = (landed[f] && landed_tag_i.counts && landed_changed_i)
        || (parity_valid_i && parity_tag_i.frame == f[0] && parity_tag_i.counts && parity_fail_i);

    gr_ldpc_frame #(
      .CFG       (CFG),
      .job_t     (job_t),
      .entry_t   (entry_t),
      .etag_t    (etag_t),
      .Index     (f[0]),
      .QueueDepth(QueueDepth)
    ) u_frame (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .stop_i           (stop_layers),
      .abort_i          (abort_q),
      .start_i          (start[f]),
      .job_i            (job_i),
      .hd_buf_i         (hd_next_q),
      .busy_o           (busy[f]),
      .tag_o            (frame_tag_o[f]),
      .fetch_req_o      (fetch_req[f]),
      .fetch_level_o    (fetch_level[f]),
      .fetch_code_o     (fetch_code[f]),
      .fetch_index_o    (fetch_index[f]),
      .fetch_grant_i    (fetch_grant[f]),
      .entry_i          (entry_i),
      .head_ready_o     (head_ready[f]),
      .layer_open_o     (layer_open[f]),
      .head_tag_o       (head_tag[f]),
      .head_input_o     (head_input[f]),
      .in_slot_o        (in_slot[f]),
      .issue_i          (issue[f]),
      .landed_i         (landed[f]),
      .landed_column_i  (landed_tag_i.column),
      .fail_i           (fail[f]),
      .release_req_o    (release_req[f]),
      .release_ack_i    (release_ack[f]),
      .finish_req_o     (finish_req[f]),
      .finish_ack_i     (finish_ack[f]),
      .done_hd_buf_o    (done_hd_buf[f]),
      .done_iterations_o(done_iterations[f]),
      .done_parity_ok_o (done_parity_ok[f]),
      .done_early_stop_o(done_early_stop[f]),
      .done_aborted_o   (done_aborted[f])
    );
  end

  // JOB INTAKE

  logic job_take;
  logic job_slot;

  assign job_slot    = busy[0];
  assign job_ready_o = busy != '1 && !hd_busy_q[hd_next_q] && !stop_layers;
  assign job_take    = job_valid_i && job_ready_o;
  assign start       = job_take ? (job_slot ? 2'b10 : 2'b01) : 2'b00;

  // Decision buffers go out in round-robin order, which the output stage follows.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hd_next_q <= '0;
      hd_busy_q <= '0;
    end else begin
      if (hd_free_i) hd_busy_q[hd_free_buf_i] <= 1'b0;
      if (job_take) begin
        hd_busy_q[hd_next_q] <= 1'b1;
        hd_next_q <= (hd_next_q == hd_buf_t'(HdBuffers - 1)) ? '0 : hd_next_q + 1'b1;
      end
    end
  end

  // An abort holds every slot until both frames have drained.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
    end else if (abort_i) begin
      abort_q <= busy != '0;
    end else if (busy == '0) begin
      abort_q <= 1'b0;
    end
  end

  // ENTRY FETCH

  // The slot with the emptier queue reads the entry RAM, and a tie goes to the frame that
  // issued last, which keeps its layer fed without a bubble.
  logic cur_q;  // frame of the last issue
  logic fetch_pick;

  always_comb begin
    fetch_pick = cur_q;
    if (fetch_req[0] && fetch_req[1]) begin
      if (fetch_level[0] != fetch_level[1]) fetch_pick = fetch_level[1] < fetch_level[0];
    end else begin
      fetch_pick = fetch_req[1];
    end
  end

  assign entry_re_o    = fetch_req != '0;
  assign fetch_grant   = entry_re_o ? (fetch_pick ? 2'b10 : 2'b01) : 2'b00;
  assign entry_raddr_o = {fetch_code[fetch_pick], fetch_index[fetch_pick]};

  // ISSUE

  // A started layer runs to its end. Between layers the other frame goes first when it can.
  // A layer takes one of the check-node lanes' layer states when its last entry issues, before
  // the lanes queue it, and gives it back with its last write.
  credit_t                        qfifo_used_q;
  layer_credit_t                  layers_used_q;
  logic                           qfifo_credit;
  logic                           layer_credit;
  logic          [FrameSlots-1:0] can_issue;
  logic                           issue_pick;

  assign qfifo_credit = qfifo_used_q < credit_t'(CFG.qfifo_depth);
  assign layer_credit = layers_used_q < layer_credit_t'(CFG.layer_states);

  for (genvar f = 0; f < FrameSlots; f++) begin : g_can_issue
    assign can_issue[f] = head_ready[f] && qfifo_credit && (!head_tag[f].last || layer_credit);
  end

  always_comb begin
    if (layer_open != '0) begin
      issue_pick = layer_open[1];
    end else if (can_issue[!cur_q]) begin
      issue_pick = !cur_q;
    end else begin
      issue_pick = cur_q;
    end
  end

  assign issue_valid_o   = can_issue[issue_pick];
  assign issue           = issue_valid_o ? (issue_pick ? 2'b10 : 2'b01) : 2'b00;
  assign issue_tag_o     = head_tag[issue_pick];
  assign issue_input_o   = head_input[issue_pick];
  assign issue_in_slot_o = in_slot[issue_pick];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q         <= 1'b0;
      qfifo_used_q  <= '0;
      layers_used_q <= '0;
    end else begin
      if (issue_valid_o) cur_q <= issue_pick;
      qfifo_used_q <= qfifo_used_q + credit_t'(issue_valid_o) - credit_t'(wr_valid_i);
      layers_used_q <= layers_used_q + layer_credit_t'(issue_valid_o && issue_tag_o.last)
          - layer_credit_t'(wr_valid_i && wr_tag_i.last);
    end
  end

  // RELEASES AND DONE

  logic  release_pick;
  logic  finish_pick;
  logic  in_release_q;
  logic  in_release_slot_q;
  logic  done_valid_q;
  done_t done_q;

  assign release_pick = !release_req[0];
  assign release_ack  = release_req[0] ? 2'b01 : release_req[1] ? 2'b10 : 2'b00;
  assign finish_pick  = !finish_req[0];
  assign finish_ack   = finish_req[0] ? 2'b01 : finish_req[1] ? 2'b10 : 2'b00;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_release_q      <= 1'b0;
      in_release_slot_q <= 1'b0;
      done_valid_q      <= 1'b0;
      done_q            <= '0;
    end else begin
      in_release_q <= release_req != '0;
      if (release_req != '0) in_release_slot_q <= in_slot[release_pick];

      done_valid_q <= finish_req != '0;
      if (finish_req != '0) begin
        done_q            <= '0;
        done_q.hd_buf     <= done_hd_buf[finish_pick];
        done_q.iterations <= done_iterations[finish_pick];
        done_q.parity_ok  <= done_parity_ok[finish_pick];
        done_q.early_stop <= done_early_stop[finish_pick];
        done_q.aborted    <= done_aborted[finish_pick];
      end
    end
  end

  assign in_release_o      = in_release_q;
  assign in_release_slot_o = in_release_slot_q;
  assign done_valid_o      = done_valid_q;
  assign done_o            = done_q;
  assign decoding_o        = busy != '0;

  logic unused_tags;
  assign unused_tags = ^{wr_tag_i, parity_tag_i, landed_tag_i};

  // ASSERTIONS

`ifndef SYNTHESIS
  typedef logic [31:0] count_t;

  count_t issued_q;  // since reset
  count_t written_q;
  count_t landed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q  <= '0;
      written_q <= '0;
      landed_q  <= '0;
    end else begin
      issued_q  <= issued_q + count_t'(issue_valid_o);
      written_q <= written_q + count_t'(wr_valid_i);
      landed_q  <= landed_q + count_t'(landed_i);
    end
  end

  a_qfifo_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(qfifo_used_q) <= CFG.qfifo_depth);

  a_qfifo_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |-> qfifo_used_q != '0);

  a_layers_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(layers_used_q) <= CFG.layer_states);

  a_layers_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_i && wr_tag_i.last |-> layers_used_q != '0);

  a_one_open_layer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) layer_open != '1);

  a_written_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issued_q == written_q + count_t'(qfifo_used_q));

  a_landed_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) landed_q <= written_q);

  a_landed_to_busy_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) landed_i |-> busy[landed_tag_i.frame]);

  a_no_start_in_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_take |-> !abort_q);

  a_hd_free_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hd_free_i |-> hd_busy_q[hd_free_buf_i]);

  a_hd_next_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(hd_next_q) < HdBuffers);

  if (FrameSlots != 2) begin : g_slots_check
    $error("the scheduler alternates between exactly two frame slots");
  end
`endif

endmodule
