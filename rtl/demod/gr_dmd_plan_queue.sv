// Carrier queues of the plan: entry slots from push to status, head checks and region completion.
module gr_dmd_plan_queue #(
  parameter  gr_dmd_pkg::gr_dmd_cfg_t CFG         = gr_dmd_pkg::GR_DMD_CFG,
  parameter  type                     close_t     = gr_dmd_pkg::close_t,
  parameter  type                     sample_t    = gr_dmd_pkg::sample_t,
  parameter  type                     written_t   = gr_dmd_pkg::written_t,
  localparam int unsigned             ExtentWidth = 15,
  localparam int unsigned             RegionWidth = 8
) (
  input logic clk_i,
  input logic rst_ni,
  input gr_dmd_pkg::settings_t settings_i,
  input logic [gr_dmd_pkg::MaxCarriers-1:0] rate_error_i,
  input logic [gr_dmd_pkg::MaxCarriers-1:0][gr_dmd_pkg::IndexWidth-1:0] sample_count_i,
  // taken push of a carrier in the build
  input logic push_valid_i,
  input gr_dmd_pkg::carrier_t push_carrier_i,
  input logic push_legal_i,
  input gr_dmd_pkg::index_t push_extent_start_i,
  input logic [ExtentWidth-1:0] push_extent_length_i,
  input logic [RegionWidth-1:0] push_region_length_i,
  // ring writes and filtered samples
  input logic written_valid_i,
  input written_t written_i,
  input logic fsample_valid_i,
  input sample_t fsample_i,
  output logic fsample_outside_o,
  // heads whose region is complete join the request queue
  output logic join_valid_o,
  input logic join_ready_i,
  output gr_dmd_pkg::carrier_t join_carrier_o,
  output gr_dmd_pkg::slot_t join_slot_o,
  // acquisition requests and results
  input logic stage_grant_i,
  input gr_dmd_pkg::carrier_t stage_carrier_i,
  input gr_dmd_pkg::slot_t stage_slot_i,
  input gr_dmd_pkg::carrier_t staged_carrier_i,
  input gr_dmd_pkg::slot_t staged_slot_i,
  output logic staged_alive_o,
  input logic take_i,
  input logic take_late_i,
  input logic result_valid_i,
  input gr_dmd_pkg::carrier_t result_carrier_i,
  input gr_dmd_pkg::slot_t result_slot_i,
  input logic result_detected_i,
  // tracker starts and closes
  input logic start_pick_i,
  input gr_dmd_pkg::carrier_t start_carrier_i,
  input logic start_taken_i,
  input gr_dmd_pkg::carrier_t start_taken_carrier_i,
  input gr_dmd_pkg::slot_t start_taken_slot_i,
  input logic close_valid_i,
  input close_t close_i,
  // posted statuses
  input logic post_valid_i,
  input gr_dmd_pkg::carrier_t post_carrier_i,
  // carrier conditions and oldest entries
  output logic [gr_dmd_pkg::MaxCarriers-1:0] abort_o,
  output gr_dmd_pkg::result_e [gr_dmd_pkg::MaxCarriers-1:0] abort_result_o,
  output logic [gr_dmd_pkg::MaxCarriers-1:0][2:0] abort_requested_o,
  output logic [gr_dmd_pkg::MaxCarriers-1:0] oldest_found_o,
  output logic [gr_dmd_pkg::MaxCarriers-1:0] oldest_tracked_o,
  output logic [gr_dmd_pkg::MaxCarriers-1:0] oldest_done_o,
  output gr_dmd_pkg::result_e [gr_dmd_pkg::MaxCarriers-1:0] oldest_result_o,
  output logic [gr_dmd_pkg::MaxCarriers-1:0] oldest_found_estimates_o,
  output logic [gr_dmd_pkg::MaxCarriers-1:0] oldest_metric_o,
  // queue pointers
  output logic [gr_dmd_pkg::MaxCarriers-1:0][2:0] level_o,
  output gr_dmd_pkg::slot_t [gr_dmd_pkg::MaxCarriers-1:0] post_o,
  output gr_dmd_pkg::slot_t [gr_dmd_pkg::MaxCarriers-1:0] tail_o
);

  import gr_dmd_pkg::*;

  localparam int unsigned SlotsPerCarrier = 1 << SlotWidth;
  localparam int unsigned Slots = MaxCarriers * SlotsPerCarrier;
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

  function automatic slot_t next_slot(slot_t slot);
    return (32'(slot) == CFG.plan_depth - 1) ? '0 : slot + 1'b1;
  endfunction

  // a is at or after b in half-range arithmetic of the given mask
  function automatic logic at_or_after(index_t a, index_t b, index_t mask, index_t half);
    index_t difference;
    difference = (a - b) & mask;
    return difference < half;
  endfunction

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
          sample_count_i[carrier], extent_start_q[head_index], CFG.counter_width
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
  carrier_t join_carrier;

  assign join_request = region_done_q & head_valid & ~abort & {MaxCarriers{join_ready_i}};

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

  assign join_valid_o = join_grant != '0;
  assign join_carrier_o = join_carrier;
  assign join_slot_o = head_q[join_carrier];

  // ACQUISITION

  assign staged_alive_o = state_q[slot_index(
      staged_carrier_i, staged_slot_i
  )] == SlotStaged && !abort[staged_carrier_i];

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

      assign push_here = push_valid_i && push_carrier_i == carrier_t'(carrier);
      assign post_here = post_valid_i && post_carrier_i == carrier_t'(carrier);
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
        assign staged = staged_carrier_i == carrier_t'(carrier) && staged_slot_i == Slot;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            state        <= SlotFree;
            result_value <= ResDetected;
            found        <= 1'b0;
            metric       <= 1'b0;
            legal        <= 1'b0;
          end else if (push_here && tail_q[carrier] == Slot) begin
            state  <= SlotQueued;
            legal  <= push_legal_i;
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
                if (stage_grant_i && stage_carrier_i == carrier_t'(carrier) && stage_slot_i == Slot) begin
                  state <= SlotStaged;
                end
              end
              SlotStaged: begin
                if (staged && take_i) begin
                  state <= SlotAcquiring;
                end else if (staged && take_late_i) begin
                  state        <= SlotDone;
                  result_value <= ResLate;
                end
              end
              SlotAcquiring: begin
                if (result_valid_i && result_carrier_i == carrier_t'(carrier)
                    && result_slot_i == Slot) begin
                  state        <= result_detected_i ? SlotFound : SlotDone;
                  result_value <= ResMissed;
                  found        <= result_detected_i;
                  metric       <= 1'b1;
                end
              end
              SlotFound: begin
                if (start_pick_i && start_carrier_i == carrier_t'(carrier) && oldest) begin
                  state <= SlotStarting;
                end
              end
              SlotStarting: begin
                if (start_taken_i && start_taken_carrier_i == carrier_t'(carrier)) begin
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
            extent_start  <= push_extent_start_i;
            extent_length <= push_extent_length_i;
            region_length <= push_region_length_i;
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

  assign level_o = level_q;
  assign post_o  = post_q;
  assign tail_o  = tail_q;

  // OLDEST ENTRIES

  for (genvar carrier = 0; carrier < MaxCarriers; carrier++) begin : g_oldest
    localparam int unsigned Base = carrier * SlotsPerCarrier;
    assign oldest_found_o[carrier]           = oldest_state[carrier] == SlotFound;
    assign oldest_tracked_o[carrier]         = oldest_state[carrier] == SlotTracked;
    assign oldest_done_o[carrier]            = oldest_state[carrier] == SlotDone;
    assign oldest_result_o[carrier]          = result_q[Base+32'(post_q[carrier])];
    assign oldest_found_estimates_o[carrier] = found_q[Base+32'(post_q[carrier])];
    assign oldest_metric_o[carrier]          = metric_q[Base+32'(post_q[carrier])];
  end

  assign abort_o           = abort;
  assign abort_result_o    = abort_result;
  assign abort_requested_o = abort_requested;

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
        sample_count_i[MaxCarriers-1:CFG.carriers],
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
        push_valid_i && push_carrier_i == carrier_t'(carrier) |->
        state_q[slot_index(
        carrier_t'(carrier), tail_q[carrier]
    )] == SlotFree);

    a_close_of_tracked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        close_valid_i && close_i.carrier == carrier_t'(carrier) |->
        oldest_state[carrier] == SlotTracked);

    a_post_of_decided :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        post_valid_i && post_carrier_i == carrier_t'(carrier) |->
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
  end

  a_result_of_acquiring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_i |-> state_q[slot_index(
      result_carrier_i, result_slot_i
  )] == SlotAcquiring);

  a_start_of_starting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_taken_i |-> state_q[slot_index(
      start_taken_carrier_i, start_taken_slot_i
  )] == SlotStarting);

  a_take_of_staged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> state_q[slot_index(
      staged_carrier_i, staged_slot_i
  )] == SlotStaged);

  a_region_hit_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      region_hit |-> state_q[written_index] == SlotQueued);

  if (CFG.plan_depth < 1 || CFG.plan_depth > SlotsPerCarrier) begin : g_depth_check
    $error("plan_depth must be 1 .. %0d", SlotsPerCarrier);
  end
`endif

endmodule
