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
  localparam int unsigned Slots = MaxCarriers * SlotsPerCarrier;
  localparam int unsigned Entries = CFG.carriers * SlotsPerCarrier;  // entry memory words
  localparam int unsigned EntryAddrWidth = $clog2(Entries);
  localparam int unsigned ExtentWidth = 15;  // extent length in samples, at most 16,584
  localparam int unsigned RegionWidth = 8;  // region length in samples, at most 200
  localparam index_t IndexMask = (CFG.counter_width >= IndexWidth) ? '1 :
      index_t'((64'(1) << CFG.counter_width) - 1);
  localparam index_t WordMask = IndexMask >> 1;
  localparam index_t WordHalf = index_t'(64'(1) << (CFG.counter_width - 2));

  typedef enum logic [3:0] {
    SlotFree,
    SlotQueued,     // pushed, head or behind it
    SlotRequested,  // token in the request queue
    SlotStaged,     // next request of the engine
    SlotAcquiring,
    SlotFound,      // waits for the tracker
    SlotStarting,   // offered to the tracker
    SlotTracked,
    SlotClosed,     // TLAST close queued for its status
    SlotDone        // decided without output, status pending
  } slot_state_e;

  typedef logic [ExtentWidth-1:0] extent_t;
  typedef logic [RegionWidth-1:0] region_t;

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

  function automatic slot_t next_slot(slot_t slot);
    return (32'(slot) == CFG.plan_depth - 1) ? '0 : slot + 1'b1;
  endfunction

  // a is at or after b in half-range arithmetic of the given mask
  function automatic logic at_or_after(index_t a, index_t b, index_t mask, index_t half);
    index_t difference;
    difference = (a - b) & mask;
    return difference < half;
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

  // SLOT STATE

  slot_state_e [Slots-1:0] state_q;
  result_e [Slots-1:0] result_q;
  logic [Slots-1:0] found_q;  // status carries every estimate
  logic [Slots-1:0] metric_q;  // status carries the metric
  logic [Slots-1:0] legal_q;
  index_t [Slots-1:0] extent_start_q;
  extent_t [Slots-1:0] extent_length_q;
  region_t [Slots-1:0] region_length_q;

  logic [MaxCarriers-1:0][2:0] level_q;
  logic [MaxCarriers-1:0][2:0] queued_q;
  slot_t [MaxCarriers-1:0] post_q;
  slot_t [MaxCarriers-1:0] head_q;
  slot_t [MaxCarriers-1:0] tail_q;
  logic [MaxCarriers-1:0] checked_q;
  logic [MaxCarriers-1:0] region_done_q;

  function automatic int unsigned slot_index(carrier_t carrier, slot_t slot);
    return 32'(carrier) * SlotsPerCarrier + 32'(slot);
  endfunction

  // PUSH

  logic push_q;
  logic push_legal_q;
  logic orphan_valid;
  logic orphan_ready;
  plan_entry_t push_entry_q;
  segments_t push_segments_q;
  entry_plan_t push_plan_q;
  carrier_t push_carrier_q;
  index_t push_extent_start_q;
  extent_t push_extent_length_q;
  region_t push_region_length_q;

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

  // CARRIER CONDITIONS

  logic [MaxCarriers-1:0] abort;
  result_e [MaxCarriers-1:0] abort_result;
  logic [MaxCarriers-1:0] head_valid;
  logic [MaxCarriers-1:0] head_late;
  logic [MaxCarriers-1:0] head_fail;
  logic [MaxCarriers-1:0] head_pass;
  slot_state_e [MaxCarriers-1:0] oldest_state;
  logic [MaxCarriers-1:0][2:0] abort_requested;

  for (genvar carrier = 0; carrier < MaxCarriers; carrier++) begin : g_conditions
    if (carrier < CFG.carriers) begin : g_used
      localparam int unsigned Base = carrier * SlotsPerCarrier;
      int unsigned head_index;

      assign head_index = Base + 32'(head_q[carrier]);
      assign abort[carrier] = rate_error_i[carrier] || !settings_i.carrier_enable[carrier];
      assign abort_result[carrier] = rate_error_i[carrier] ? ResRateError : ResAborted;
      assign head_valid[carrier] = queued_q[carrier] != '0;

      // The head is LATE when its region's first input sample has already been counted.
      assign head_late[carrier] = index_after(
          sample_count_o[carrier], extent_start_q[head_index], CFG.counter_width
      );
      assign head_fail[carrier] = head_valid[carrier] && !checked_q[carrier] && !abort[carrier]
          && (!legal_q[head_index] || head_late[carrier]);
      assign head_pass[carrier] = head_valid[carrier] && !checked_q[carrier] && !abort[carrier]
          && legal_q[head_index] && !head_late[carrier];
      assign oldest_state[carrier] = (level_q[carrier] != '0) ?
          state_q[Base+32'(post_q[carrier])] : SlotFree;

      always_comb begin
        abort_requested[carrier] = '0;
        for (int unsigned slot = 0; slot < SlotsPerCarrier; slot++) begin
          if (abort[carrier] && state_q[Base+slot] == SlotRequested) begin
            abort_requested[carrier] = abort_requested[carrier] + 1'b1;
          end
        end
      end
    end else begin : g_unused
      assign abort[carrier]           = 1'b0;
      assign abort_result[carrier]    = ResAborted;
      assign head_valid[carrier]      = 1'b0;
      assign head_late[carrier]       = 1'b0;
      assign head_fail[carrier]       = 1'b0;
      assign head_pass[carrier]       = 1'b0;
      assign oldest_state[carrier]    = SlotFree;
      assign abort_requested[carrier] = '0;
    end
  end

  // REGION COMPLETE

  // The head's region is complete once the ring word of its last sample has been written.
  logic        written_q;
  carrier_t    written_carrier_q;
  index_t      written_word_q;
  logic        region_hit;
  index_t      region_end_word;
  int unsigned written_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
    end else begin
      written_q <= written_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (written_valid_i) begin
      written_carrier_q <= written_i.carrier;
      written_word_q    <= written_i.word & WordMask;
    end
  end

  assign written_index = slot_index(written_carrier_q, head_q[written_carrier_q]);
  assign region_end_word = ((extent_start_q[written_index]
      + index_t'(region_length_q[written_index]) - 1'b1) & IndexMask) >> 1;
  assign region_hit = written_q && head_valid[written_carrier_q] && checked_q[written_carrier_q]
      && !region_done_q[written_carrier_q] && !abort[written_carrier_q]
      && at_or_after(
      written_word_q, region_end_word, WordMask, WordHalf
  );

  // JOIN THE REQUEST QUEUE

  logic [MaxCarriers-1:0] join_request;
  logic [MaxCarriers-1:0] join_grant;
  logic join_ready;
  carrier_t join_carrier;

  assign join_request = region_done_q & head_valid & ~abort & {MaxCarriers{join_ready}};

  if (CFG.carriers > 1) begin : g_join_arb
    logic [CFG.carriers-1:0] grant;
    logic [$clog2(CFG.carriers)-1:0] grant_index;

    gr_rr_arb #(
      .N(CFG.carriers)
    ) u_join_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (join_request[CFG.carriers-1:0]),
      .gnt_o    (grant),
      .gnt_idx_o(grant_index)
    );

    assign join_grant   = MaxCarriers'(grant);
    assign join_carrier = carrier_t'(grant_index);
  end else begin : g_join_single
    assign join_grant   = join_request & MaxCarriers'(1);
    assign join_carrier = '0;
  end

  // ENTRY MEMORY

  // One port: the push writes first, then the acquisition result, and reads take the cycles
  // left. Reads never meet a pending write of the same entry, because an entry is read only in
  // states that follow its writes.
  logic                             mem_write_result;
  logic                             mem_read_free;
  logic                             mem_req;
  logic                             mem_we;
  logic        [EntryAddrWidth-1:0] mem_addr;
  entry_word_t                      mem_wdata;
  entry_word_t                      mem_wmask;
  entry_word_t                      mem_rdata;
  index_t                           read_centre;

  logic                             result_valid;
  acq_rsp_t                         result;

  logic                             status_read;
  carrier_t                         status_read_carrier;
  slot_t                            status_read_slot;
  logic                             start_pick;
  carrier_t                         start_carrier;
  logic                             stage_request;
  logic                             stage_grant;
  carrier_t                         stage_carrier;
  slot_t                            stage_slot;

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

  logic     staged_alive;
  carrier_t staged_carrier;
  slot_t    staged_slot;
  logic     take;
  logic     take_late;

  assign staged_alive = state_q[slot_index(
      staged_carrier, staged_slot
  )] == SlotStaged && !abort[staged_carrier];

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
    .join_valid_i      (join_grant != '0),
    .join_ready_o      (join_ready),
    .join_carrier_i    (join_carrier),
    .join_slot_i       (head_q[join_carrier]),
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

  logic                       start_taken;
  carrier_t                   start_taken_carrier;
  slot_t                      start_taken_slot;
  logic     [MaxCarriers-1:0] oldest_found;
  logic     [MaxCarriers-1:0] oldest_tracked;

  for (genvar carrier = 0; carrier < MaxCarriers; carrier++) begin : g_oldest
    assign oldest_found[carrier]   = oldest_state[carrier] == SlotFound;
    assign oldest_tracked[carrier] = oldest_state[carrier] == SlotTracked;
  end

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

  logic                       post_valid;
  carrier_t                   post_carrier;
  logic     [MaxCarriers-1:0] own_ready;
  result_e  [MaxCarriers-1:0] own_result;
  logic     [MaxCarriers-1:0] own_found;
  logic     [MaxCarriers-1:0] own_metric;

  for (genvar carrier = 0; carrier < MaxCarriers; carrier++) begin : g_own
    localparam int unsigned Base = carrier * SlotsPerCarrier;
    assign own_ready[carrier]  = oldest_state[carrier] == SlotDone;
    assign own_result[carrier] = result_q[Base+32'(post_q[carrier])];
    assign own_found[carrier]  = found_q[Base+32'(post_q[carrier])];
    assign own_metric[carrier] = metric_q[Base+32'(post_q[carrier])];
  end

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

  // SLOTS

  logic close_tlast;

  assign close_tlast = close_i.symbols != '0;

  for (genvar carrier = 0; carrier < MaxCarriers; carrier++) begin : g_carrier
    localparam int unsigned Base = carrier * SlotsPerCarrier;

    if (carrier < CFG.carriers) begin : g_used
      logic push_here;
      logic post_here;
      logic leave;
      logic close_here;

      assign push_here = push_q && push_carrier_q == carrier_t'(carrier);
      assign post_here = post_valid && post_carrier == carrier_t'(carrier);
      assign leave = head_fail[carrier] || join_grant[carrier];
      assign close_here = close_valid_i && close_i.carrier == carrier_t'(carrier);

      for (genvar slot = 0; slot < SlotsPerCarrier; slot++) begin : g_slot
        localparam slot_t Slot = slot_t'(slot);

        slot_state_e state;
        result_e     result_value;
        logic        found;
        logic        metric;
        logic        legal;
        index_t      extent_start;
        extent_t     extent_length;
        region_t     region_length;
        logic        head;
        logic        oldest;
        logic        staged;

        assign head   = head_q[carrier] == Slot;
        assign oldest = post_q[carrier] == Slot;
        assign staged = staged_carrier == carrier_t'(carrier) && staged_slot == Slot;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            state        <= SlotFree;
            result_value <= ResDetected;
            found        <= 1'b0;
            metric       <= 1'b0;
            legal        <= 1'b0;
          end else if (push_here && tail_q[carrier] == Slot) begin
            state  <= SlotQueued;
            legal  <= push_legal_q;
            found  <= 1'b0;
            metric <= 1'b0;
          end else if (abort[carrier] && (state == SlotQueued || state == SlotRequested
              || state == SlotStaged || state == SlotAcquiring || state == SlotFound)) begin
            state        <= SlotDone;
            result_value <= legal ? abort_result[carrier] : ResConfigError;
            found        <= state == SlotFound;
            metric       <= state == SlotFound;
          end else begin
            unique case (state)
              SlotQueued: begin
                if (head && head_fail[carrier]) begin
                  state        <= SlotDone;
                  result_value <= legal ? ResLate : ResConfigError;
                end else if (head && join_grant[carrier]) begin
                  state <= SlotRequested;
                end
              end
              SlotRequested: begin
                if (stage_grant && stage_carrier == carrier_t'(carrier) && stage_slot == Slot) begin
                  state <= SlotStaged;
                end
              end
              SlotStaged: begin
                if (staged && take) begin
                  state <= SlotAcquiring;
                end else if (staged && take_late) begin
                  state        <= SlotDone;
                  result_value <= ResLate;
                end
              end
              SlotAcquiring: begin
                if (mem_write_result && result.carrier == carrier_t'(carrier)
                    && result.slot == Slot) begin
                  state        <= result.detected ? SlotFound : SlotDone;
                  result_value <= ResMissed;
                  found        <= result.detected;
                  metric       <= 1'b1;
                end
              end
              SlotFound: begin
                if (start_pick && start_carrier == carrier_t'(carrier) && oldest) begin
                  state <= SlotStarting;
                end
              end
              SlotStarting: begin
                if (start_taken && start_taken_carrier == carrier_t'(carrier)) begin
                  state <= SlotTracked;
                end
              end
              SlotTracked: begin
                if (close_here && oldest) begin
                  state        <= close_tlast ? SlotClosed : SlotDone;
                  result_value <= close_i.result;
                end
              end
              SlotClosed, SlotDone: begin
                if (post_here && oldest) state <= SlotFree;
              end
              default: ;
            endcase
          end
        end

        always_ff @(posedge clk_i) begin
          if (push_here && tail_q[carrier] == Slot) begin
            extent_start  <= push_extent_start_q;
            extent_length <= push_extent_length_q;
            region_length <= push_region_length_q;
          end
        end

        assign state_q[Base+slot]         = state;
        assign result_q[Base+slot]        = result_value;
        assign found_q[Base+slot]         = found;
        assign metric_q[Base+slot]        = metric;
        assign legal_q[Base+slot]         = legal;
        assign extent_start_q[Base+slot]  = extent_start;
        assign extent_length_q[Base+slot] = extent_length;
        assign region_length_q[Base+slot] = region_length;
      end

      // QUEUE POINTERS

      logic  [2:0] level;
      logic  [2:0] queued;
      slot_t       post;
      slot_t       head;
      slot_t       tail;
      logic        checked;
      logic        region_done;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          level       <= '0;
          queued      <= '0;
          post        <= '0;
          head        <= '0;
          tail        <= '0;
          checked     <= 1'b0;
          region_done <= 1'b0;
        end else begin
          level <= level + 3'(push_here) - 3'(post_here);
          if (push_here) tail <= next_slot(tail);
          if (post_here) post <= next_slot(post);

          // Every queued entry ends at once while the carrier is aborted.
          if (abort[carrier]) begin
            head        <= tail;
            queued      <= 3'(push_here);
            checked     <= 1'b0;
            region_done <= 1'b0;
          end else begin
            if (leave) head <= next_slot(head);
            queued <= queued + 3'(push_here) - 3'(leave);
            if (leave) begin
              checked     <= 1'b0;
              region_done <= 1'b0;
            end else begin
              if (head_pass[carrier]) checked <= 1'b1;
              if (region_hit && written_carrier_q == carrier_t'(carrier)) region_done <= 1'b1;
            end
          end
        end
      end

      assign level_q[carrier]       = level;
      assign queued_q[carrier]      = queued;
      assign post_q[carrier]        = post;
      assign head_q[carrier]        = head;
      assign tail_q[carrier]        = tail;
      assign checked_q[carrier]     = checked;
      assign region_done_q[carrier] = region_done;

    end else begin : g_unused
      for (genvar slot = 0; slot < SlotsPerCarrier; slot++) begin : g_slot
        assign state_q[Base+slot]         = SlotFree;
        assign result_q[Base+slot]        = ResDetected;
        assign found_q[Base+slot]         = 1'b0;
        assign metric_q[Base+slot]        = 1'b0;
        assign legal_q[Base+slot]         = 1'b0;
        assign extent_start_q[Base+slot]  = '0;
        assign extent_length_q[Base+slot] = '0;
        assign region_length_q[Base+slot] = '0;
      end

      assign level_q[carrier]       = '0;
      assign queued_q[carrier]      = '0;
      assign post_q[carrier]        = '0;
      assign head_q[carrier]        = '0;
      assign tail_q[carrier]        = '0;
      assign checked_q[carrier]     = 1'b0;
      assign region_done_q[carrier] = 1'b0;
    end
  end

  assign plan_level_o = level_q;

  // NOISE FLOOR SAMPLES

  // A filtered sample is outside when no legal entry that holds a place in its carrier's queue
  // has it inside its extent.
  logic [SlotsPerCarrier-1:0] in_extent;

  always_comb begin
    for (int unsigned slot = 0; slot < SlotsPerCarrier; slot++) begin
      int unsigned index;
      index = slot_index(fsample_i.carrier, slot_t'(slot));
      in_extent[slot] = state_q[index] != SlotFree && legal_q[index]
          && ((fsample_i.index - extent_start_q[index]) & IndexMask)
          < index_t'(extent_length_q[index]);
    end
  end

  assign fsample_outside_o = fsample_valid_i && in_extent == '0;

  logic unused_sample;
  assign unused_sample = ^fsample_i.iq;

  if (CFG.carriers < MaxCarriers) begin : g_unused_carriers
    logic unused_carriers;
    assign unused_carriers = ^{
        rate_error_i[MaxCarriers-1:CFG.carriers],
        queued_q[MaxCarriers-1:CFG.carriers],
        head_late[MaxCarriers-1:CFG.carriers],
        head_fail[MaxCarriers-1:CFG.carriers],
        head_pass[MaxCarriers-1:CFG.carriers],
        join_request[MaxCarriers-1:CFG.carriers]
    };
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  for (genvar carrier = 0; carrier < CFG.carriers; carrier++) begin : g_checks
    a_level_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(level_q[carrier]) <= CFG.plan_depth);

    a_queued_within_level :
    assert property (@(posedge clk_i) disable iff (!rst_ni) queued_q[carrier] <= level_q[carrier]);

    a_push_into_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        push_q && push_carrier_q == carrier_t'(carrier) |->
        state_q[slot_index(
        carrier_t'(carrier), tail_q[carrier]
    )] == SlotFree);

    a_close_of_tracked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        close_valid_i && close_i.carrier == carrier_t'(carrier) |->
        oldest_state[carrier] == SlotTracked);

    a_post_of_decided :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        post_valid && post_carrier == carrier_t'(carrier) |->
        oldest_state[carrier] == SlotDone || oldest_state[carrier] == SlotClosed);

    a_one_tracked :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
        {
            state_q[carrier*SlotsPerCarrier+3] inside {SlotStarting, SlotTracked, SlotClosed},
            state_q[carrier*SlotsPerCarrier+2] inside {SlotStarting, SlotTracked, SlotClosed},
            state_q[carrier*SlotsPerCarrier+1] inside {SlotStarting, SlotTracked, SlotClosed},
            state_q[carrier*SlotsPerCarrier+0] inside {SlotStarting, SlotTracked, SlotClosed}
        }
    ) <= 1);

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

  a_result_of_acquiring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_write_result |-> state_q[slot_index(
      result.carrier, result.slot
  )] == SlotAcquiring);

  a_start_of_starting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_taken |-> state_q[slot_index(
      start_taken_carrier, start_taken_slot
  )] == SlotStarting);

  a_take_of_staged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acq_req_valid_o |-> state_q[slot_index(
      acq_req_o.carrier, acq_req_o.slot
  )] == SlotStaged);

  a_region_hit_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      region_hit |-> state_q[written_index] == SlotQueued);

  if (CFG.plan_depth < 1 || CFG.plan_depth > SlotsPerCarrier) begin : g_depth_check
    $error("plan_depth must be 1 .. %0d", SlotsPerCarrier);
  end
  if (CFG.counter_width < 16 || CFG.counter_width > IndexWidth) begin : g_width_check
    $error("counter_width must be 16 .. %0d", IndexWidth);
  end
`endif

endmodule
