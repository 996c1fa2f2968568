// Formal harness of the plan and its status path at two carriers of two entries each.
module fv_dmd_plan
  import gr_dmd_pkg::*;
#(
  parameter  int unsigned CARRIERS     = 2,
  parameter  int unsigned PLAN_DEPTH   = 2,
  parameter  int unsigned STATUS_DEPTH = 4,
  localparam int unsigned Sources      = CARRIERS + 1,  // the last one stands for every orphan
  localparam int unsigned SourceWidth  = $clog2(Sources),
  localparam int unsigned LevelWidth   = $clog2(STATUS_DEPTH + 1)
) (
  input logic        clk_i,
  input logic [1:0]  rate_error_i,
  input logic [1:0]  enable_i,
  input segments_t   segments_i,
  input logic        in_valid_i,
  input carrier_t    in_carrier_i,
  input logic        in_marker_i,
  input logic        push_valid_i,
  input plan_entry_t push_entry_i,
  input logic        fsample_valid_i,
  input sample_t     fsample_i,
  input logic        written_valid_i,
  input written_t    written_i,
  input logic        acq_req_ready_i,
  input logic        acq_rsp_valid_i,
  input logic        acq_detected_i,
  input logic        trk_start_ready_i,
  input logic        close_valid_i,
  input close_t      close_i,
  input logic        status_pop_i
);

  localparam gr_dmd_cfg_t Cfg = '{
      carriers: CARRIERS,
      counter_width: 16,
      plan_depth: PLAN_DEPTH,
      ring_samples: 512,
      status_depth: STATUS_DEPTH,
      out_depth: 32
  };
  localparam int unsigned SeqWidth = 2;  // push order of a source, modulo 4

  typedef logic [SourceWidth-1:0] source_t;
  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [LevelWidth-1:0] level_t;

  // The tag of an entry is its source and its place in the source's push order.
  function automatic tag_t tag_of(source_t source, seq_t seq);
    return tag_t'({source, seq});
  endfunction

  function automatic source_t source_of(carrier_t carrier);
    return (32'(carrier) < CARRIERS) ? source_t'(carrier) : source_t'(CARRIERS);
  endfunction

  // RESET

  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // DESIGN

  settings_t                                           settings;
  logic      [MaxCarriers-1:0]                         rate_error;
  acq_rsp_t                                            acq_rsp;
  index_t                                              in_index;
  logic      [MaxCarriers-1:0]                         superframe;
  logic      [MaxCarriers-1:0][IndexWidth-1:0]         sf_count;
  logic      [MaxCarriers-1:0][IndexWidth-1:0]         sample_count;
  logic                                                push_ready;
  logic      [MaxCarriers-1:0][                   2:0] plan_level;
  logic                                                fsample_outside;
  logic                                                acq_req_valid;
  acq_req_t                                            acq_req;
  logic      [                   6:0]                  acq_queue_level;
  logic                                                trk_start_valid;
  trk_start_t                                          trk_start;
  logic                                                trk_abort_valid;
  trk_abort_t                                          trk_abort;
  logic                                                close_allow;
  logic                                                status_valid;
  logic                                                status_ready;
  status_t                                             status;
  level_t                                              status_level_q;

  // Only the enables and the segment counts reach the plan, the estimates are not checked.
  always_comb begin
    settings = '0;
    settings.carrier_enable = MaxCarriers'(enable_i);
    for (int unsigned preamble = 0; preamble < Preambles; preamble++) begin
      settings.preamble_segments[preamble] = segments_i;
    end
  end
  assign rate_error = MaxCarriers'(rate_error_i);

  gr_dmd_plan #(
    .CFG(Cfg)
  ) dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .settings_i       (settings),
    .rate_error_i     (rate_error),
    .in_valid_i       (in_valid_i),
    .in_carrier_i     (in_carrier_i),
    .in_marker_i      (in_marker_i),
    .in_index_o       (in_index),
    .superframe_o     (superframe),
    .sf_count_o       (sf_count),
    .sample_count_o   (sample_count),
    .push_valid_i     (push_valid_i),
    .push_ready_o     (push_ready),
    .push_entry_i     (push_entry_i),
    .plan_level_o     (plan_level),
    .fsample_valid_i  (fsample_valid_i),
    .fsample_i        (fsample_i),
    .fsample_outside_o(fsample_outside),
    .written_valid_i  (written_valid_i),
    .written_i        (written_i),
    .acq_req_valid_o  (acq_req_valid),
    .acq_req_ready_i  (acq_req_ready_i),
    .acq_req_o        (acq_req),
    .acq_rsp_valid_i  (acq_rsp_valid_i),
    .acq_rsp_i        (acq_rsp),
    .acq_queue_level_o(acq_queue_level),
    .trk_start_valid_o(trk_start_valid),
    .trk_start_ready_i(trk_start_ready_i),
    .trk_start_o      (trk_start),
    .trk_abort_valid_o(trk_abort_valid),
    .trk_abort_o      (trk_abort),
    .close_valid_i    (close_valid_i),
    .close_i          (close_i),
    .close_allow_o    (close_allow),
    .status_valid_o   (status_valid),
    .status_ready_i   (status_ready),
    .status_o         (status),
    .status_level_i   (status_level_q)
  );

  // ACQUISITION ENGINE

  // One search at a time: ready only while idle, and the result names the request.
  logic     busy_q;
  carrier_t busy_carrier_q;
  slot_t    busy_slot_q;

  always_comb begin
    acq_rsp          = '0;
    acq_rsp.carrier  = busy_carrier_q;
    acq_rsp.slot     = busy_slot_q;
    acq_rsp.detected = acq_detected_i;
  end

  always_comb begin
    if (rst_ni) begin
      if (busy_q) assume (!acq_req_ready_i);
      if (!busy_q) assume (!acq_rsp_valid_i);
    end
  end

  // STATUS FIFO

  logic status_push;
  logic status_pop;

  assign status_ready = status_level_q != level_t'(STATUS_DEPTH);
  assign status_push = status_valid && status_ready;
  assign status_pop = status_pop_i && status_level_q != '0;

  // TRACKER AND DEMAPPER

  // A burst is open from its start to its close. Its close comes once, with close_allow, and
  // a complete burst has delivered symbols.
  logic [CARRIERS-1:0] open_q;

  always_comb begin
    if (rst_ni) begin
      if (in_valid_i) assume (32'(in_carrier_i) < CARRIERS);
      if (written_valid_i) assume (32'(written_i.carrier) < CARRIERS);
      if (fsample_valid_i) assume (32'(fsample_i.carrier) < CARRIERS);
      if (push_valid_i) assume (32'(push_entry_i.carrier) < Sources);
      if (close_valid_i) begin
        assume (32'(close_i.carrier) < CARRIERS);
        assume (open_q[close_i.carrier[0]]);
        assume (close_allow);
        assume (close_i.result inside {ResDetected, ResOverrun, ResRateError, ResAborted});
        if (close_i.result == ResDetected) assume (close_i.symbols != '0);
      end
    end
  end

  // PUSH ORDER

  // Pushes carry their source's next tag. Each source keeps its pushed and posted counts, and
  // the last started burst of a carrier with its close.
  seq_t                  pushed_q      [Sources];
  seq_t                  posted_q      [Sources];
  logic [CARRIERS-1:0]   owed_q;  // started, status not yet posted
  logic [CARRIERS-1:0]   closed_q;  // closed, status not yet posted
  result_e               close_result_q[CARRIERS];
  data_len_t             close_symbols_q[CARRIERS];
  logic                  push_take;
  logic                  start_take;
  source_t               push_source;
  source_t               status_source;
  carrier_t              start_carrier;

  assign push_take = push_valid_i && push_ready;
  assign start_take = trk_start_valid && trk_start_ready_i;
  assign push_source = source_of(push_entry_i.carrier);
  assign status_source = source_of(status.carrier);
  assign start_carrier = trk_start.carrier;

  // A push comes from an APB access phase, so never in two cycles in a row.
  logic push_prev_q;

  always_ff @(posedge clk_i) push_prev_q <= rst_ni && push_valid_i;

  always_comb begin
    if (rst_ni && push_prev_q) assume (!push_valid_i);
    if (rst_ni && push_valid_i) begin
      assume (push_entry_i.tag == tag_of(push_source, pushed_q[push_source]));
      assume (push_entry_i.llr_scale == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q         <= 1'b0;
      status_level_q <= '0;
      open_q         <= '0;
      owed_q         <= '0;
      closed_q       <= '0;
      for (int unsigned source = 0; source < Sources; source++) begin
        pushed_q[source] <= '0;
        posted_q[source] <= '0;
      end
    end else begin
      if (acq_req_valid) begin
        busy_q         <= 1'b1;
        busy_carrier_q <= acq_req.carrier;
        busy_slot_q    <= acq_req.slot;
      end else if (acq_rsp_valid_i) begin
        busy_q <= 1'b0;
      end
      status_level_q <= status_level_q + level_t'(status_push) - level_t'(status_pop);
      if (push_take) pushed_q[push_source] <= pushed_q[push_source] + 1'b1;
      if (status_push) begin
        posted_q[status_source] <= posted_q[status_source] + 1'b1;
        if (32'(status.carrier) < CARRIERS) begin
          owed_q[status.carrier[0]]   <= 1'b0;
          closed_q[status.carrier[0]] <= 1'b0;
        end
      end
      if (start_take) begin
        open_q[start_carrier[0]] <= 1'b1;
        owed_q[start_carrier[0]] <= 1'b1;
      end
      if (close_valid_i) begin
        open_q[close_i.carrier[0]]          <= 1'b0;
        closed_q[close_i.carrier[0]]        <= 1'b1;
        close_result_q[close_i.carrier[0]]  <= close_i.result;
        close_symbols_q[close_i.carrier[0]] <= close_i.symbols;
      end
    end
  end

  // PROPERTIES

  logic close_allow_prev_q;
  logic tlast_prev_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      close_allow_prev_q <= 1'b0;
      tlast_prev_q       <= 1'b0;
    end else begin
      close_allow_prev_q <= close_allow;
      tlast_prev_q       <= close_valid_i && close_i.symbols != '0;
    end
  end

  seq_t held;

  assign held = pushed_q[status_source] - posted_q[status_source];

  always_comb begin
    if (rst_ni) begin
      // Every status finds room in the status FIFO.
      if (status_valid) assert (status_ready);

      // One status a taken entry, in the push order of its carrier: a status names a source
      // with an entry outstanding, and carries the tag of that source's oldest one.
      if (status_valid) begin
        assert (32'(status_source) < Sources);
        assert (held != '0);
        assert (status.tag == tag_of(status_source, posted_q[status_source]));
      end
      for (int unsigned source = 0; source < CARRIERS; source++) begin
        assert (32'(seq_t'(pushed_q[source] - posted_q[source])) <= PLAN_DEPTH);
      end

      // Starts: the carrier's oldest entry, with no burst of the carrier open or owed.
      if (trk_start_valid) begin
        assert (32'(start_carrier) < CARRIERS);
        assert (!open_q[start_carrier[0]]);
        assert (!owed_q[start_carrier[0]]);
        assert (pushed_q[start_carrier[0]] != posted_q[start_carrier[0]]);
        assert (trk_start.tag == tag_of(source_t'(start_carrier[0]), posted_q[start_carrier[0]]));
      end

      // Every started burst posts one status after its close, with the close's result and
      // count, and no other status carries symbols.
      if (status_valid && 32'(status.carrier) < CARRIERS) begin
        if (owed_q[status.carrier[0]]) begin
          assert (closed_q[status.carrier[0]]);
          assert (status.result == close_result_q[status.carrier[0]]);
          assert (status.symbols == close_symbols_q[status.carrier[0]]);
        end else begin
          assert (status.symbols == '0);
        end
      end
      if (status_valid && 32'(status.carrier) >= CARRIERS) begin
        assert (status.result == ResConfigError);
      end

      // A close always finds room, and close_allow falls only with a TLAST close.
      if (close_valid_i && close_i.symbols != '0) assert (dut.u_status.close_push_ready);
      if (close_allow_prev_q && !tlast_prev_q) assert (close_allow);
    end
  end

  // REACHABILITY

`ifdef FV_COVER
  always_comb begin
    if (rst_ni) begin
      cover (status_push && status.carrier == 4'd1 && status.result == ResDetected
          && status.tag == tag_of(source_t'(1), seq_t'(1)));
      cover (status_push && status.carrier == 4'd0 && status.result == ResAborted && owed_q[0]);
      cover (status_push && status.carrier == 4'd2 && status.tag == tag_of(source_t'(2), 2'd1));
      cover (status_push && status.result == ResMissed);
      cover (status_push && status.result == ResLate);
      cover (!close_allow && owed_q == 2'b11);
    end
  end
`endif

endmodule
