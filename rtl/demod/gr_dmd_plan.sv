// Burst plan: per-carrier entry queues, burst life from push to status, time base.
module gr_dmd_plan #(
  parameter  gr_dmd_pkg::gr_dmd_cfg_t CFG          = gr_dmd_pkg::GR_DMD_CFG,
  parameter  type                     plan_entry_t = gr_dmd_pkg::plan_entry_t,
  parameter  type                     acq_req_t    = gr_dmd_pkg::acq_req_t,
  parameter  type                     acq_rsp_t    = gr_dmd_pkg::acq_rsp_t,
  parameter  type                     trk_start_t  = gr_dmd_pkg::trk_start_t,
  parameter  type                     trk_abort_t  = gr_dmd_pkg::trk_abort_t,
  parameter  type                     close_t      = gr_dmd_pkg::close_t,
  parameter  type                     status_t     = gr_dmd_pkg::status_t,
  localparam int unsigned             LevelWidth   = $clog2(CFG.status_depth + 1)
) (
  input logic clk_i,
  input logic rst_ni,
  input gr_dmd_pkg::settings_t settings_i,
  input logic [gr_dmd_pkg::MaxCarriers-1:0] rate_error_i,
  // input samples and time base
  input logic in_valid_i,
  input gr_dmd_pkg::carrier_t in_carrier_i,
  input logic in_marker_i,
  output gr_dmd_pkg::index_t in_index_o,
  output logic [gr_dmd_pkg::MaxCarriers-1:0] superframe_o,
  output logic [gr_dmd_pkg::MaxCarriers-1:0][gr_dmd_pkg::IndexWidth-1:0] sf_count_o,
  output logic [gr_dmd_pkg::MaxCarriers-1:0][gr_dmd_pkg::IndexWidth-1:0] sample_count_o,
  // plan push
  input logic push_valid_i,
  output logic push_ready_o,
  input plan_entry_t push_entry_i,
  output logic [gr_dmd_pkg::MaxCarriers-1:0][2:0] plan_level_o,
  // filtered samples and ring writes
  input logic fsample_valid_i,
  input gr_dmd_pkg::sample_t fsample_i,
  output logic fsample_outside_o,
  input logic written_valid_i,
  input gr_dmd_pkg::written_t written_i,
  // acquisition
  output logic acq_req_valid_o,
  input logic acq_req_ready_i,
  output acq_req_t acq_req_o,
  input logic acq_rsp_valid_i,
  input acq_rsp_t acq_rsp_i,
  output logic [6:0] acq_queue_level_o,
  // tracker
  output logic trk_start_valid_o,
  input logic trk_start_ready_i,
  output trk_start_t trk_start_o,
  output logic trk_abort_valid_o,
  output trk_abort_t trk_abort_o,
  // closes and statuses
  input logic close_valid_i,
  input close_t close_i,
  output logic close_allow_o,
  output logic status_valid_o,
  input logic status_ready_i,
  output status_t status_o,
  input logic [LevelWidth-1:0] status_level_i
);

  import gr_dmd_pkg::*;

  localparam int unsigned SlotsPerCarrier = 1 << SlotWidth;
  localparam int unsigned Entries = CFG.carriers * SlotsPerCarrier;  // entry memory words
  localparam int unsigned EntryAddrWidth = $clog2(Entries);
  localparam int unsigned ExtentWidth = 15;  // extent length in samples, at most 16,584
  localparam int unsigned RegionWidth = 8;  // region length in samples, at most 200
  localparam index_t IndexMask = (CFG.counter_width >= IndexWidth) ? '1 :
      index_t'((64'(1) << CFG.counter_width) - 1);

  // Entry memory word: the plan entry, then the acquisition result
  typedef struct packed {
    index_t start;
    logic [HalfWindowWidth-1:0] half_window;
    logic [PreambleSelWidth-1:0] preamble;
    segments_t segments;
    modulation_e modulation;
    data_len_t data_symbols;
    scale_t llr_scale;
    tag_t tag;
  } entry_plan_t;

  typedef struct packed {
    entry_plan_t plan;
    acq_rsp_t    acq;
  } entry_word_t;

  localparam int unsigned EntryBits = $bits(entry_word_t);

  function automatic int unsigned slot_index(carrier_t carrier, slot_t slot);
    return 32'(carrier) * SlotsPerCarrier + 32'(slot);
  endfunction

  // TIME BASE

  gr_dmd_plan_time #(
    .CFG(CFG)
  ) u_time (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .in_valid_i    (in_valid_i),
    .in_carrier_i  (in_carrier_i),
    .in_marker_i   (in_marker_i),
    .in_index_o    (in_index_o),
    .superframe_o  (superframe_o),
    .sf_count_o    (sf_count_o),
    .sample_count_o(sample_count_o)
  );

  // UNIT CONNECTIONS

  logic                               join_valid;
  logic                               join_ready;
  carrier_t                           join_carrier;
  slot_t                              join_slot;
  logic                               staged_alive;
  carrier_t                           staged_carrier;
  slot_t                              staged_slot;
  logic                               take;
  logic                               take_late;
  logic                               mem_write_result;
  logic                               result_valid;
  acq_rsp_t                           result;
  logic                               start_pick;
  carrier_t                           start_carrier;
  logic                               start_taken;
  carrier_t                           start_taken_carrier;
  slot_t                              start_taken_slot;
  logic                               post_valid;
  carrier_t                           post_carrier;
  logic        [MaxCarriers-1:0]      abort;
  result_e     [MaxCarriers-1:0]      abort_result;
  logic        [MaxCarriers-1:0][2:0] abort_requested;
  logic        [MaxCarriers-1:0]      oldest_found;
  logic        [MaxCarriers-1:0]      oldest_tracked;
  logic        [MaxCarriers-1:0]      own_ready;
  result_e     [MaxCarriers-1:0]      own_result;
  logic        [MaxCarriers-1:0]      own_found;
  logic        [MaxCarriers-1:0]      own_metric;
  logic        [MaxCarriers-1:0][2:0] level_q;
  slot_t       [MaxCarriers-1:0]      post_q;
  slot_t       [MaxCarriers-1:0]      tail_q;
  logic                               status_read;
  carrier_t                           status_read_carrier;
  slot_t                              status_read_slot;
  logic                               stage_request;
  logic                               stage_grant;
  carrier_t                           stage_carrier;
  slot_t                              stage_slot;

  // PUSH

  logic                               push_q;
  logic                               push_legal_q;
  logic                               orphan_valid;
  logic                               orphan_ready;
  plan_entry_t                        push_entry_q;
  segments_t                          push_segments_q;
  entry_plan_t                        push_plan_q;
  carrier_t                           push_carrier_q;
  index_t                             push_extent_start_q;
  logic        [ExtentWidth-1:0]      push_extent_length_q;
  logic        [RegionWidth-1:0]      push_region_length_q;

  gr_dmd_plan_push #(
    .CFG         (CFG),
    .plan_entry_t(plan_entry_t)
  ) u_push (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .settings_i      (settings_i),
    .level_i         (level_q),
    .orphan_ready_i  (orphan_ready),
    .push_valid_i    (push_valid_i),
    .push_ready_o    (push_ready_o),
    .push_entry_i    (push_entry_i),
    .orphan_valid_o  (orphan_valid),
    .entry_valid_o   (push_q),
    .entry_o         (push_entry_q),
    .entry_segments_o(push_segments_q),
    .entry_legal_o   (push_legal_q),
    .extent_start_o  (push_extent_start_q),
    .extent_length_o (push_extent_length_q),
    .region_length_o (push_region_length_q)
  );

  assign push_carrier_q = push_entry_q.carrier;
  assign push_plan_q = '{
          start: push_entry_q.start,
          half_window: push_entry_q.half_window,
          preamble: push_entry_q.preamble,
          segments: push_segments_q,
          modulation: push_entry_q.modulation,
          data_symbols: push_entry_q.data_symbols,
          llr_scale: push_entry_q.llr_scale,
          tag: push_entry_q.tag
      };

  // CARRIER QUEUES

  gr_dmd_plan_queue #(
    .CFG    (CFG),
    .close_t(close_t)
  ) u_queue (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .settings_i              (settings_i),
    .rate_error_i            (rate_error_i),
    .sample_count_i          (sample_count_o),
    .push_valid_i            (push_q),
    .push_carrier_i          (push_carrier_q),
    .push_legal_i            (push_legal_q),
    .push_extent_start_i     (push_extent_start_q),
    .push_extent_length_i    (push_extent_length_q),
    .push_region_length_i    (push_region_length_q),
    .written_valid_i         (written_valid_i),
    .written_i               (written_i),
    .fsample_valid_i         (fsample_valid_i),
    .fsample_i               (fsample_i),
    .fsample_outside_o       (fsample_outside_o),
    .join_valid_o            (join_valid),
    .join_ready_i            (join_ready),
    .join_carrier_o          (join_carrier),
    .join_slot_o             (join_slot),
    .stage_grant_i           (stage_grant),
    .stage_carrier_i         (stage_carrier),
    .stage_slot_i            (stage_slot),
    .staged_carrier_i        (staged_carrier),
    .staged_slot_i           (staged_slot),
    .staged_alive_o          (staged_alive),
    .take_i                  (take),
    .take_late_i             (take_late),
    .result_valid_i          (mem_write_result),
    .result_carrier_i        (result.carrier),
    .result_slot_i           (result.slot),
    .result_detected_i       (result.detected),
    .start_pick_i            (start_pick),
    .start_carrier_i         (start_carrier),
    .start_taken_i           (start_taken),
    .start_taken_carrier_i   (start_taken_carrier),
    .start_taken_slot_i      (start_taken_slot),
    .close_valid_i           (close_valid_i),
    .close_i                 (close_i),
    .post_valid_i            (post_valid),
    .post_carrier_i          (post_carrier),
    .abort_o                 (abort),
    .abort_result_o          (abort_result),
    .abort_requested_o       (abort_requested),
    .oldest_found_o          (oldest_found),
    .oldest_tracked_o        (oldest_tracked),
    .oldest_done_o           (own_ready),
    .oldest_result_o         (own_result),
    .oldest_found_estimates_o(own_found),
    .oldest_metric_o         (own_metric),
    .level_o                 (level_q),
    .post_o                  (post_q),
    .tail_o                  (tail_q)
  );

  assign plan_level_o = level_q;

  // ENTRY MEMORY

  // One port: the push writes first, then the acquisition result, and reads take the cycles
  // left. Reads never meet a pending write of the same entry, because an entry is read only in
  // states that follow its writes.
  logic                             mem_read_free;
  logic                             mem_req;
  logic                             mem_we;
  logic        [EntryAddrWidth-1:0] mem_addr;
  entry_word_t                      mem_wdata;
  entry_word_t                      mem_wmask;
  entry_word_t                      mem_rdata;
  index_t                           read_centre;

  assign mem_write_result = result_valid && !push_q;
  assign mem_read_free = !push_q && !mem_write_result;
  assign stage_grant = stage_request && mem_read_free && !status_read && !start_pick;
  assign mem_req = !mem_read_free || status_read || start_pick || stage_grant;
  assign mem_we = !mem_read_free;

  always_comb begin
    mem_wdata = '0;
    mem_wmask = '0;
    if (push_q) begin
      mem_addr = EntryAddrWidth'(slot_index(push_carrier_q, tail_q[push_carrier_q]));
      mem_wdata.plan = push_plan_q;
      mem_wmask.plan = '1;
    end else if (mem_write_result) begin
      mem_addr = EntryAddrWidth'(slot_index(result.carrier, result.slot));
      mem_wdata.acq = result;
      mem_wmask.acq = '1;
    end else if (status_read) begin
      mem_addr = EntryAddrWidth'(slot_index(status_read_carrier, status_read_slot));
    end else if (start_pick) begin
      mem_addr = EntryAddrWidth'(slot_index(start_carrier, post_q[start_carrier]));
    end else begin
      mem_addr = EntryAddrWidth'(slot_index(stage_carrier, stage_slot));
    end
  end

  gr_ram_1p #(
    .DEPTH(Entries),
    .WIDTH(EntryBits)
  ) u_entries (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (mem_req),
    .we_i   (mem_we),
    .addr_i (mem_addr),
    .wdata_i(mem_wdata),
    .wmask_i(mem_wmask),
    .rdata_o(mem_rdata)
  );






  assign read_centre = (mem_rdata.plan.start + index_t'(MfDelay)) & IndexMask;

  // ACQUISITION REQUESTS

  gr_dmd_plan_req #(
    .CFG      (CFG),
    .acq_req_t(acq_req_t),
    .acq_rsp_t(acq_rsp_t)
  ) u_req (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .abort_i           (abort),
    .abort_requested_i (abort_requested),
    .sample_count_i    (sample_count_o),
    .join_valid_i      (join_valid),
    .join_ready_o      (join_ready),
    .join_carrier_i    (join_carrier),
    .join_slot_i       (join_slot),
    .read_request_o    (stage_request),
    .read_grant_i      (stage_grant),
    .read_carrier_o    (stage_carrier),
    .read_slot_o       (stage_slot),
    .read_start_i      (mem_rdata.plan.start),
    .read_half_window_i(mem_rdata.plan.half_window),
    .read_preamble_i   (mem_rdata.plan.preamble),
    .read_segments_i   (mem_rdata.plan.segments),
    .staged_carrier_o  (staged_carrier),
    .staged_slot_o     (staged_slot),
    .staged_alive_i    (staged_alive),
    .take_o            (take),
    .late_o            (take_late),
    .acq_req_valid_o   (acq_req_valid_o),
    .acq_req_ready_i   (acq_req_ready_i),
    .acq_req_o         (acq_req_o),
    .acq_rsp_valid_i   (acq_rsp_valid_i),
    .acq_rsp_i         (acq_rsp_i),
    .result_ready_i    (!push_q),
    .result_valid_o    (result_valid),
    .result_o          (result),
    .queue_level_o     (acq_queue_level_o)
  );

  // TRACKER

  gr_dmd_plan_track #(
    .CFG        (CFG),
    .trk_start_t(trk_start_t),
    .trk_abort_t(trk_abort_t)
  ) u_track (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .found_i            (oldest_found),
    .tracked_i          (oldest_tracked),
    .post_slot_i        (post_q),
    .abort_i            (abort),
    .abort_result_i     (abort_result),
    .read_free_i        (mem_read_free && !status_read),
    .read_o             (start_pick),
    .read_carrier_o     (start_carrier),
    .read_acq_i         (mem_rdata.acq),
    .read_preamble_i    (mem_rdata.plan.preamble),
    .read_segments_i    (mem_rdata.plan.segments),
    .read_modulation_i  (mem_rdata.plan.modulation),
    .read_llr_scale_i   (mem_rdata.plan.llr_scale),
    .read_tag_i         (mem_rdata.plan.tag),
    .read_data_symbols_i(mem_rdata.plan.data_symbols),
    .taken_o            (start_taken),
    .taken_carrier_o    (start_taken_carrier),
    .taken_slot_o       (start_taken_slot),
    .close_valid_i      (close_valid_i),
    .close_carrier_i    (close_i.carrier),
    .trk_start_valid_o  (trk_start_valid_o),
    .trk_start_ready_i  (trk_start_ready_i),
    .trk_start_o        (trk_start_o),
    .trk_abort_valid_o  (trk_abort_valid_o),
    .trk_abort_o        (trk_abort_o)
  );

  // STATUS PATH

  gr_dmd_plan_status #(
    .CFG     (CFG),
    .close_t (close_t),
    .status_t(status_t)
  ) u_status (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .close_valid_i   (close_valid_i),
    .close_i         (close_i),
    .close_allow_o   (close_allow_o),
    .own_ready_i     (own_ready),
    .own_result_i    (own_result),
    .own_found_i     (own_found),
    .own_metric_i    (own_metric),
    .post_slot_i     (post_q),
    .orphan_valid_i  (orphan_valid),
    .orphan_ready_o  (orphan_ready),
    .orphan_carrier_i(push_entry_i.carrier),
    .orphan_tag_i    (push_entry_i.tag),
    .read_free_i     (mem_read_free),
    .read_o          (status_read),
    .read_carrier_o  (status_read_carrier),
    .read_slot_o     (status_read_slot),
    .read_tag_i      (mem_rdata.plan.tag),
    .read_centre_i   (read_centre),
    .read_acq_i      (mem_rdata.acq),
    .status_valid_o  (status_valid_o),
    .status_ready_i  (status_ready_i),
    .status_o        (status_o),
    .status_level_i  (status_level_i),
    .post_valid_o    (post_valid),
    .post_carrier_o  (post_carrier)
  );

  // ASSERTIONS

`ifndef SYNTHESIS
  for (genvar carrier = 0; carrier < CFG.carriers; carrier++) begin : g_checks
    a_abort_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        trk_abort_valid_o && trk_abort_o.carrier == carrier_t'(carrier) |=>
        !(trk_abort_valid_o && trk_abort_o.carrier == carrier_t'(carrier)));
  end

  // Every taken push holds a place, an orphan place or a status on its way until its status is
  // posted, so no entry is lost or posted twice.
  int unsigned outstanding_q;
  int unsigned held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 0;
    end else begin
      outstanding_q <= outstanding_q + 32'(push_valid_i && push_ready_o)
          - 32'(status_valid_o && status_ready_i);
    end
  end

  always_comb begin
    held = 32'(push_q) + 32'(u_status.orphan_level) + 32'(u_status.orphan_on_way);
    for (int unsigned carrier = 0; carrier < MaxCarriers; carrier++) begin
      held += 32'(level_q[carrier]);
    end
  end

  a_one_status_per_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q == held);

  // Reference order of the statuses: the tags of each carrier's taken pushes, oldest first,
  // with every orphan in one more queue, and per carrier the started burst and its close.
  localparam int unsigned Orders = MaxCarriers + 1;
  localparam int unsigned OrderDepth = 8;

  typedef logic [$clog2(OrderDepth)-1:0] order_t;
  typedef logic [$clog2(Orders)-1:0] order_index_t;

  tag_t order_tag_q[Orders][OrderDepth];
  order_t order_in_q[Orders];
  order_t order_out_q[Orders];
  logic [MaxCarriers-1:0] owed_q;  // started, status not yet posted
  logic [MaxCarriers-1:0] closed_q;  // its close taken
  result_e close_result_q[MaxCarriers];
  data_len_t close_symbols_q[MaxCarriers];
  logic push_take;
  logic status_take;
  logic start_take;
  order_index_t push_order;
  order_index_t status_order;
  order_index_t start_order;
  logic status_owed;
  tag_t status_expected;
  tag_t start_expected;

  assign push_take = push_valid_i && push_ready_o;
  assign status_take = status_valid_o && status_ready_i;
  assign start_take = trk_start_valid_o && trk_start_ready_i;
  assign push_order = (32'(push_entry_i.carrier) < CFG.carriers) ?
      order_index_t'(push_entry_i.carrier) : order_index_t'(MaxCarriers);
  assign status_order = (32'(status_o.carrier) < CFG.carriers) ?
      order_index_t'(status_o.carrier) : order_index_t'(MaxCarriers);
  assign start_order = order_index_t'(trk_start_o.carrier);
  assign status_owed = 32'(status_order) < MaxCarriers && owed_q[status_o.carrier];
  assign status_expected = order_tag_q[status_order][order_out_q[status_order]];
  assign start_expected = order_tag_q[start_order][order_out_q[start_order]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned order = 0; order < Orders; order++) begin
        order_in_q[order]  <= '0;
        order_out_q[order] <= '0;
      end
      owed_q   <= '0;
      closed_q <= '0;
    end else begin
      if (push_take) order_in_q[push_order] <= order_in_q[push_order] + 1'b1;
      if (status_take) begin
        order_out_q[status_order] <= order_out_q[status_order] + 1'b1;
        if (32'(status_order) < MaxCarriers) begin
          owed_q[status_o.carrier]   <= 1'b0;
          closed_q[status_o.carrier] <= 1'b0;
        end
      end
      if (start_take) owed_q[trk_start_o.carrier] <= 1'b1;
      if (close_valid_i) closed_q[close_i.carrier] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_take) order_tag_q[push_order][order_in_q[push_order]] <= push_entry_i.tag;
    if (close_valid_i) begin
      close_result_q[close_i.carrier]  <= close_i.result;
      close_symbols_q[close_i.carrier] <= close_i.symbols;
    end
  end

  a_status_in_push_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_take |-> order_in_q[status_order] != order_out_q[status_order]
      && status_o.tag == status_expected);

  a_start_of_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_start_valid_o |-> !owed_q[trk_start_o.carrier]
      && order_in_q[start_order] != order_out_q[start_order]
      && trk_start_o.tag == start_expected);

  a_one_close_per_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close_valid_i |-> owed_q[close_i.carrier] && !closed_q[close_i.carrier]);

  a_status_of_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_take && status_owed |-> closed_q[status_o.carrier]
      && status_o.result == close_result_q[status_o.carrier]
      && status_o.symbols == close_symbols_q[status_o.carrier]);

  a_status_without_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_take && !status_owed |-> status_o.symbols == '0);

  if (CFG.counter_width < 16 || CFG.counter_width > IndexWidth) begin : g_width_check
    $error("counter_width must be 16 .. %0d", IndexWidth);
  end
`endif

endmodule
