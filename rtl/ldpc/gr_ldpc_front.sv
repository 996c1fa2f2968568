// LDPC front end: context queue, job setup, frame pairing, input slots and in-order hand-off.
module gr_ldpc_front #(
  parameter  gr_ldpc_pkg::gr_ldpc_cfg_t CFG         = gr_ldpc_pkg::GR_LDPC_CFG,
  parameter  type                       ctx_t       = gr_ldpc_pkg::ctx_t,
  parameter  type                       slot_info_t = gr_ldpc_pkg::slot_info_t,
  parameter  type                       job_t       = gr_ldpc_pkg::job_t,
  parameter  type                       rec_t       = gr_ldpc_pkg::rec_t,
  localparam int unsigned               LevelWidth  = $clog2(CFG.ctx_depth + 1)
) (
  input  logic                                               clk_i,
  input  logic                                               rst_ni,
  input  logic                                               abort_i,
  // context push
  input  logic                                               push_valid_i,
  input  ctx_t                                               push_ctx_i,
  input  gr_ldpc_pkg::seq_t                                  push_seq_i,
  output logic                                               push_ready_o,
  input  gr_ldpc_pkg::tag_t                                  query_tag_i,
  output logic                                               query_pending_o,
  output logic              [                LevelWidth-1:0] level_o,
  // code slots
  input  slot_info_t        [    gr_ldpc_pkg::CodeSlots-1:0] slot_info_i,
  // soft input stream
  input  logic                                               s_axis_tvalid_i,
  output logic                                               s_axis_tready_o,
  input  logic              [gr_ldpc_pkg::AxisDataWidth-1:0] s_axis_tdata_i,
  input  logic              [       gr_ldpc_pkg::TagWidth:0] s_axis_tuser_i,
  input  logic                                               s_axis_tlast_i,
  output logic                                               discard_o,
  // records to the output stage
  output logic                                               rec_valid_o,
  input  logic                                               rec_ready_i,
  output rec_t                                               rec_o,
  // jobs to the core
  output logic                                               job_valid_o,
  input  logic                                               job_ready_i,
  output job_t                                               job_o,
  // input slot reads and releases
  input  logic                                               in_re_i,
  input  logic                                               in_slot_i,
  input  gr_ldpc_pkg::col_t                                  in_col_i,
  output gr_ldpc_pkg::llr_t [                 CFG.lanes-1:0] in_rdata_o,
  input  logic                                               in_release_i,
  input  logic                                               in_release_slot_i,
  output logic                                               loading_o
);

  import gr_ldpc_pkg::*;

  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned NumTags = 2 ** TagWidth;
  localparam int unsigned OrderDepth = 8;  // jobs between setup and the output stage
  localparam int unsigned OrderLevelWidth = $clog2(OrderDepth + 1);
  localparam int unsigned ValueWidth = $clog2(MaxColumns * MaxLanes + 1);
  localparam int unsigned CountWidth = $clog2(AxisLanes + 1);
  localparam int unsigned RamAddrWidth = (CFG.columns > 1) ? $clog2(CFG.columns) : 1;
  localparam int unsigned MaxScale = 16;

  typedef logic [ValueWidth-1:0] value_count_t;
  typedef logic [CountWidth-1:0] beat_count_t;
  typedef logic [LevelWidth-1:0] level_t;

  typedef struct packed {
    ctx_t ctx;
    seq_t seq;
  } entry_t;

  // A job on its way to the output stage, either a finished record or the input slot it loads in
  typedef struct packed {
    logic in_slot;
    logic slot;
    rec_t rec;
  } order_t;

  typedef enum logic [1:0] {
    SlotFree,
    SlotLoading,
    SlotLoaded,
    SlotCore
  } slot_state_e;

  typedef enum logic [1:0] {
    StreamIdle,
    StreamLoad,
    StreamDrain
  } stream_state_e;

  typedef struct packed {
    logic [AxisDataWidth-1:0] data;
    tag_t                     tag;
    logic                     start;
    logic                     last;
  } beat_t;

  // CONTEXT QUEUE

  entry_t push_entry;
  entry_t queue_entry;
  logic   queue_valid;
  logic   queue_pop;
  logic   queue_push_ready;
  level_t queue_level;
  level_t aborted_left_q;
  logic   queue_aborted;

  assign push_entry = '{ctx: push_ctx_i, seq: push_seq_i};

  gr_fifo #(
    .data_t(entry_t),
    .DEPTH (CFG.ctx_depth)
  ) u_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(push_valid_i),
    .push_ready_o(queue_push_ready),
    .push_data_i (push_entry),
    .pop_valid_o (queue_valid),
    .pop_ready_i (queue_pop),
    .pop_data_o  (queue_entry),
    .level_o     (queue_level)
  );

  // Entries queued when an abort arrives leave in order, each marked, and so does the entry
  // popped in the abort cycle. A push in the abort cycle is not counted, so it survives.
  assign queue_aborted = abort_i || aborted_left_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_left_q <= '0;
    end else if (abort_i) begin
      aborted_left_q <= queue_level - level_t'(queue_pop);
    end else if (queue_pop && aborted_left_q != '0) begin
      aborted_left_q <= aborted_left_q - 1'b1;
    end
  end

  // JOB SETUP

  slot_info_t   info;
  logic         legal;
  job_t         setup_job;
  value_count_t setup_values;

  assign info = slot_info_i[queue_entry.ctx.code];
  assign legal = info.state == SLOT_VALID && queue_entry.ctx.iterations != '0
      && queue_entry.ctx.iterations <= iter_t'(MaxIterations) && queue_entry.ctx.scale != '0
      && queue_entry.ctx.scale <= ScaleWidth'(MaxScale);

  always_comb begin
    setup_job         = '0;
    setup_job.ctx     = queue_entry.ctx;
    setup_job.seq     = queue_entry.seq;
    setup_job.desc    = info.desc;
    setup_job.entries = info.entries;
  end

  logic [NbWidth-1:0] sent_columns;

  assign sent_columns = info.desc.nb - NbWidth'(info.desc.p);
  assign setup_values = value_count_t'(sent_columns) * value_count_t'(info.desc.z);

  // HEAD JOB

  // The head holds one job from setup until its frame starts, or until it leaves as a record.
  logic         head_valid_q;
  logic         head_done_q;  // rejected or aborted, waits only for the order list
  job_t         head_q;
  job_flags_t   head_flags_q;
  value_count_t head_values_q;
  logic         head_pending;

  assign queue_pop    = queue_valid && !head_valid_q;
  assign head_pending = head_valid_q && !head_done_q;

  // ORDER LIST AND SLOTS

  slot_state_e [        InSlots-1:0] slot_state_q;
  logic        [        InSlots-1:0] slot_aborted_q;
  logic        [        InSlots-1:0] slot_short_q;
  logic        [        InSlots-1:0] slot_long_q;
  job_t        [        InSlots-1:0] slot_job_q;

  logic                              order_push;
  order_t                            order_in;
  logic                              order_ready;
  logic                              order_valid;
  order_t                            order_head;
  logic                              order_pop;
  logic        [OrderLevelWidth-1:0] order_level;

  logic                              any_free;
  logic                              pick;

  assign any_free = slot_state_q[0] == SlotFree || slot_state_q[1] == SlotFree;
  assign pick = slot_state_q[0] != SlotFree;

  // STREAM ACCEPTANCE

  stream_state_e stream_q;
  logic          held_valid_q;
  beat_t         held_q;
  value_count_t  remaining_q;
  logic          load_slot_q;

  logic          gb_busy;
  logic          gb_ready;
  logic          armed;
  beat_t         port_beat;
  beat_t         beat;
  logic          beat_valid;
  logic          port_take;

  assign armed = head_pending && any_free && order_ready && !gb_busy;

  always_comb begin
    s_axis_tready_o = 1'b0;
    if (!held_valid_q) begin
      unique case (stream_q)
        StreamIdle:  s_axis_tready_o = armed;
        StreamLoad:  s_axis_tready_o = gb_ready;
        StreamDrain: s_axis_tready_o = 1'b1;
        default:     s_axis_tready_o = 1'b0;
      endcase
    end
  end

  assign port_beat = '{
          data: s_axis_tdata_i,
          tag: s_axis_tuser_i[TagWidth-1:0],
          start: s_axis_tuser_i[TagWidth],
          last: s_axis_tlast_i
      };
  assign port_take = s_axis_tvalid_i && s_axis_tready_o;
  assign beat = held_valid_q ? held_q : port_beat;
  assign beat_valid = held_valid_q ? stream_q == StreamIdle && armed : port_take;

  // PAIRING AND FRAMING

  logic          [NumTags-1:0] pending_q;

  stream_state_e               stream_d;
  logic                        tag_match;
  logic                        retire;
  logic                        hold;
  logic                        drop_held;
  logic                        discard;
  logic                        framing;
  logic                        cut;
  logic                        set_short;
  logic                        set_long;
  value_count_t                remaining;
  logic                        gb_valid;
  beat_count_t                 gb_count;
  logic                        gb_end;

  always_comb begin
    stream_d  = stream_q;
    tag_match = 1'b0;
    retire    = 1'b0;
    hold      = 1'b0;
    drop_held = 1'b0;
    discard   = 1'b0;
    framing   = 1'b0;
    cut       = 1'b0;

    if (beat_valid) begin
      unique case (stream_q)
        StreamIdle: begin
          if (!beat.start) begin
            discard = beat.last;
          end else if (beat.tag == head_q.ctx.tag) begin
            tag_match = 1'b1;
            framing   = 1'b1;
            drop_held = 1'b1;
          end else if (pending_q[beat.tag]) begin
            retire = 1'b1;
            hold   = !held_valid_q;
          end else begin
            discard   = 1'b1;
            drop_held = 1'b1;
            if (!beat.last) stream_d = StreamDrain;
          end
        end
        // A new start of frame ends the frame that loads and waits for the next job.
        StreamLoad: begin
          if (beat.start) begin
            cut      = 1'b1;
            hold     = 1'b1;
            stream_d = StreamIdle;
          end else begin
            framing = 1'b1;
          end
        end
        StreamDrain: begin
          if (beat.start) begin
            hold     = 1'b1;
            stream_d = StreamIdle;
          end else if (beat.last) begin
            stream_d = StreamIdle;
          end
        end
        default: stream_d = StreamIdle;
      endcase
    end

    // The beat holding value F-1 ends the frame, and any later beat up to TLAST is excess.
    remaining = tag_match ? head_values_q : remaining_q;
    set_short = cut;
    set_long  = 1'b0;
    gb_count  = '0;
    gb_end    = cut;
    if (framing) begin
      if (remaining <= value_count_t'(AxisLanes)) begin
        gb_count = beat_count_t'(remaining);
        gb_end   = 1'b1;
        set_long = !beat.last;
        stream_d = beat.last ? StreamIdle : StreamDrain;
      end else begin
        gb_count = beat_count_t'(AxisLanes);
        if (beat.last) begin
          gb_end    = 1'b1;
          set_short = 1'b1;
          stream_d  = StreamIdle;
        end else begin
          stream_d = StreamLoad;
        end
      end
    end

    // The rest of an aborted frame is drained without being counted.
    if (abort_i && stream_d == StreamLoad) stream_d = StreamDrain;
  end

  logic start;
  logic frame_slot;

  assign start = tag_match && !abort_i;
  assign gb_valid = (framing || cut) && !abort_i;
  assign frame_slot = tag_match ? pick : load_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q     <= StreamIdle;
      held_valid_q <= 1'b0;
      held_q       <= '0;
      remaining_q  <= '0;
      load_slot_q  <= 1'b0;
    end else begin
      stream_q <= stream_d;
      if (hold) begin
        held_valid_q <= 1'b1;
        held_q       <= beat;
      end else if (drop_held) begin
        held_valid_q <= 1'b0;
      end
      if (framing) remaining_q <= remaining - value_count_t'(AxisLanes);
      if (start) load_slot_q <= pick;
    end
  end

  assign discard_o = discard;

  // PENDING TAGS

  // The abort clears the map before the push of its own cycle is added, so that push stays pending.
  logic [NumTags-1:0] pending_d;

  always_comb begin
    pending_d = pending_q;
    if (queue_pop && !queue_aborted && !legal) pending_d[queue_entry.ctx.tag] = 1'b0;
    if (start || (retire && !abort_i)) pending_d[head_q.ctx.tag] = 1'b0;
    if (abort_i) pending_d = '0;
    if (push_valid_i) pending_d[push_ctx_i.tag] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_d;
    end
  end

  assign query_pending_o = pending_q[query_tag_i];
  assign push_ready_o = queue_level + level_t'(head_pending) < level_t'(CFG.ctx_depth);
  assign level_o = queue_level + level_t'(head_pending);

  // HEAD REGISTER

  logic head_leave;

  assign head_leave = head_valid_q && head_done_q && order_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= 1'b0;
      head_done_q   <= 1'b0;
      head_q        <= '0;
      head_flags_q  <= '0;
      head_values_q <= '0;
    end else if (queue_pop) begin
      head_valid_q              <= 1'b1;
      head_done_q               <= queue_aborted || !legal;
      head_q                    <= setup_job;
      head_flags_q              <= '0;
      head_flags_q.aborted      <= queue_aborted;
      head_flags_q.config_error <= !queue_aborted && !legal;
      head_values_q             <= setup_values;
    end else if (head_leave || start || (retire && !abort_i)) begin
      head_valid_q <= 1'b0;
      head_done_q  <= 1'b0;
    end else if (abort_i && head_pending) begin
      head_done_q          <= 1'b1;
      head_flags_q.aborted <= 1'b1;
    end
  end

  // ORDER LIST

  job_flags_t missing_flags;

  always_comb begin
    missing_flags               = '0;
    missing_flags.input_missing = 1'b1;
  end

  assign order_push = head_leave || start || (retire && !abort_i);

  always_comb begin
    order_in          = '0;
    order_in.in_slot  = start;
    order_in.slot     = pick;
    order_in.rec.tag  = head_q.ctx.tag;
    order_in.rec.seq  = head_q.seq;
    order_in.rec.code = head_q.ctx.code;
    order_in.rec.z    = head_q.desc.z;
    order_in.rec.kb   = head_q.desc.nb - NbWidth'(head_q.desc.mb);
    if (head_leave) order_in.rec.flags = head_flags_q;
    else if (!start) order_in.rec.flags = missing_flags;
  end

  gr_fifo #(
    .data_t(order_t),
    .DEPTH (OrderDepth)
  ) u_order (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(order_push),
    .push_ready_o(order_ready),
    .push_data_i (order_in),
    .pop_valid_o (order_valid),
    .pop_ready_i (order_pop),
    .pop_data_o  (order_head),
    .level_o     (order_level)
  );

  // HAND-OFF

  // A loaded job goes to the core in the cycle its record goes to the output stage, so each
  // side's valid waits for the other's ready.
  logic       head_slot;
  logic       head_loaded;
  logic       head_dropped;
  job_flags_t slot_flags;
  logic       hand_off;

  assign head_slot = order_head.slot;
  assign head_loaded = order_valid && order_head.in_slot && !slot_aborted_q[head_slot]
      && slot_state_q[head_slot] == SlotLoaded && !abort_i;
  assign head_dropped = order_valid && order_head.in_slot && slot_aborted_q[head_slot];

  always_comb begin
    // A dropped job reports ABORTED alone, whatever its frame looked like.
    slot_flags             = '0;
    slot_flags.input_short = slot_short_q[head_slot] && !slot_aborted_q[head_slot];
    slot_flags.input_long  = slot_long_q[head_slot] && !slot_aborted_q[head_slot];
    slot_flags.aborted     = slot_aborted_q[head_slot];

    rec_o                  = order_head.rec;
    if (order_head.in_slot) begin
      rec_o.flags   = slot_flags;
      rec_o.decoded = !slot_aborted_q[head_slot];
    end
  end

  assign job_valid_o = head_loaded && rec_ready_i;
  assign job_o = slot_job_q[head_slot];
  assign rec_valid_o = order_valid && (!order_head.in_slot || head_dropped
      || (head_loaded && job_ready_i));
  assign order_pop = rec_valid_o && rec_ready_i;
  assign hand_off = job_valid_o && job_ready_i;

  // INPUT SLOTS

  logic gb_done;
  logic gb_wr_valid;
  logic gb_wr_slot;
  col_t gb_wr_col;
  llr_t [Lanes-1:0] gb_wr_data;

  for (genvar s = 0; s < InSlots; s++) begin : g_slot_state
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_state_q[s]   <= SlotFree;
        slot_aborted_q[s] <= 1'b0;
        slot_short_q[s]   <= 1'b0;
        slot_long_q[s]    <= 1'b0;
        slot_job_q[s]     <= '0;
      end else begin
        if (start && pick == 1'(s)) begin
          slot_state_q[s]       <= SlotLoading;
          slot_aborted_q[s]     <= 1'b0;
          slot_short_q[s]       <= 1'b0;
          slot_long_q[s]        <= 1'b0;
          slot_job_q[s]         <= head_q;
          slot_job_q[s].in_slot <= 1'(s);
        end
        if (gb_done && gb_wr_slot == 1'(s)) slot_state_q[s] <= SlotLoaded;
        if (hand_off && head_slot == 1'(s)) slot_state_q[s] <= SlotCore;
        if (in_release_i && in_release_slot_i == 1'(s)) slot_state_q[s] <= SlotFree;
        if (abort_i && (slot_state_q[s] == SlotLoading || slot_state_q[s] == SlotLoaded)) begin
          slot_aborted_q[s] <= 1'b1;
        end
        if (order_pop && head_dropped && head_slot == 1'(s)) begin
          slot_state_q[s]   <= SlotFree;
          slot_aborted_q[s] <= 1'b0;
        end
        if ((set_short || set_long) && frame_slot == 1'(s) && !abort_i) begin
          if (set_short) slot_short_q[s] <= 1'b1;
          if (set_long) slot_long_q[s] <= 1'b1;
        end
      end
    end
  end

  // COLUMN GEARBOX

  gr_ldpc_gearbox #(
    .CFG(CFG)
  ) u_gearbox (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .abort_i     (abort_i),
    .start_i     (start),
    .start_slot_i(pick),
    .start_z_i   (head_q.desc.z),
    .start_nb_i  (head_q.desc.nb),
    .start_p_i   (head_q.desc.p),
    .beat_valid_i(gb_valid),
    .beat_ready_o(gb_ready),
    .beat_data_i (beat.data),
    .beat_count_i(gb_count),
    .beat_end_i  (gb_end),
    .wr_valid_o  (gb_wr_valid),
    .wr_slot_o   (gb_wr_slot),
    .wr_col_o    (gb_wr_col),
    .wr_data_o   (gb_wr_data),
    .done_o      (gb_done),
    .busy_o      (gb_busy)
  );

  // SLOT MEMORIES

  logic [InSlots-1:0][Lanes*LlrWidth-1:0] slot_rdata;
  logic                                   read_slot_q;

  for (genvar s = 0; s < InSlots; s++) begin : g_slot_ram
    gr_ram_2p #(
      .DEPTH(CFG.columns),
      .WIDTH(Lanes * LlrWidth)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (gb_wr_valid && gb_wr_slot == 1'(s)),
      .waddr_i(RamAddrWidth'(gb_wr_col)),
      .wdata_i(gb_wr_data),
      .wmask_i('1),
      .re_i   (in_re_i && in_slot_i == 1'(s)),
      .raddr_i(RamAddrWidth'(in_col_i)),
      .rdata_o(slot_rdata[s])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q <= 1'b0;
    end else if (in_re_i) begin
      read_slot_q <= in_slot_i;
    end
  end

  assign in_rdata_o = slot_rdata[read_slot_q];
  assign loading_o  = gb_busy || stream_q == StreamLoad;

  // ASSERTIONS

`ifndef SYNTHESIS
  logic rec_seen_q;
  seq_t rec_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_seen_q <= 1'b0;
      rec_seq_q  <= '0;
    end else if (order_pop) begin
      rec_seen_q <= 1'b1;
      rec_seq_q  <= rec_o.seq;
    end
  end

  a_input_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axis_tvalid_i && !s_axis_tready_o |=> s_axis_tvalid_i && $stable(
      {s_axis_tdata_i, s_axis_tuser_i, s_axis_tlast_i}
  ))
  else $error("soft input changed before it was taken");

  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !s_axis_tready_o);

  a_job_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_o && !job_ready_i |=> abort_i || (job_valid_o && $stable(
      job_o
  )));

  a_record_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_o && !rec_ready_i && !rec_o.decoded |=> rec_valid_o && $stable(
      rec_o
  ));

  a_job_with_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_o && job_ready_i |-> rec_valid_o && rec_ready_i && rec_o.decoded);

  a_records_in_push_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      order_pop && rec_seen_q |-> rec_o.seq == rec_seq_q + 1'b1)
  else $error("record %0d follows record %0d", rec_o.seq, rec_seq_q);

  a_push_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_i |-> push_ready_o && queue_push_ready && !pending_q[push_ctx_i.tag]);

  a_level_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_o <= level_t'(CFG.ctx_depth));

  a_aborted_left_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aborted_left_q <= queue_level);

  a_order_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(order_level) <= OrderDepth);

  a_held_only_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_valid_q |-> stream_q == StreamIdle && held_q.start);

  a_gearbox_takes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gb_valid |-> gb_ready);

  a_write_to_loading_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gb_wr_valid |-> slot_state_q[gb_wr_slot] == SlotLoading)
  else $error("column write to input slot %0d, which is not loading", gb_wr_slot);

  a_start_into_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start |-> slot_state_q[pick] == SlotFree && order_ready);

  a_read_owned_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_re_i |-> slot_state_q[in_slot_i] == SlotCore && 32'(in_col_i) < CFG.columns)
  else $error("core reads input slot %0d, which it does not hold", in_slot_i);

  a_release_owned_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_release_i |-> slot_state_q[in_release_slot_i] == SlotCore);

  a_one_loading_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(slot_state_q[0] == SlotLoading && slot_state_q[1] == SlotLoading
        && !slot_aborted_q[0] && !slot_aborted_q[1]));

  a_frame_value_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_pending |-> head_values_q != '0 && 32'(head_q.desc.z) <= Lanes);
`endif

endmodule
