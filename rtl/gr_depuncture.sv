// Input loader: pairs soft input bursts with jobs and depunctures them into the input memory.
module gr_depuncture #(
  parameter gr_ctc_pkg::gr_ctc_cfg_t CFG      = gr_ctc_pkg::GR_CFG_UNIT,
  parameter type                     job_t    = gr_ctc_pkg::job_t,
  parameter type                     wr_req_t = gr_ctc_pkg::in_wr_req_t
) (
  input  logic                                              clk_i,
  input  logic                                              rst_ni,
  input  logic                                              abort_i,
  // records from job setup
  input  logic                                              job_valid_i,
  output logic                                              job_ready_o,
  input  job_t                                              job_i,
  // soft input stream
  input  logic                                              s_axis_tvalid_i,
  output logic                                              s_axis_tready_o,
  input  logic             [ gr_ctc_pkg::AxisDataWidth-1:0] s_axis_tdata_i,
  input  logic             [        gr_ctc_pkg::TagWidth:0] s_axis_tuser_i,
  input  logic                                              s_axis_tlast_i,
  input  logic                                              s_axis_terror_i,
  input  logic                                              s_axis_tshort_i,
  // load requests to the DMA
  output logic                                              load_req_valid_o,
  output gr_ctc_pkg::tag_t                                  load_req_tag_o,
  output logic             [gr_ctc_pkg::SoftCountWidth-1:0] load_req_count_o,
  // pending tags
  output gr_ctc_pkg::tag_t                                  query_tag_o,
  input  logic                                              query_pending_i,
  output logic                                              release_o,
  output gr_ctc_pkg::tag_t                                  release_tag_o,
  // input memory
  output logic                                              in_wr_valid_o,
  output wr_req_t                                           in_wr_req_o,
  input  logic                                              in_release_i,
  input  logic                                              in_release_buf_i,
  // records to the decoder core
  output logic                                              job_valid_o,
  input  logic                                              job_ready_i,
  output job_t                                              job_o,
  // events and state
  output logic                                              discard_o,
  output logic                                              loading_o
);

  import gr_ctc_pkg::*;

  localparam int unsigned Lanes = AxisSoftLanes;
  localparam int unsigned PairPositions = 12;  // two couples of six positions
  localparam int unsigned CouplePositions = 6;
  localparam int unsigned PatternBits = MaskWidth + PairPositions;
  localparam int unsigned ValueSlots = 24;
  localparam int unsigned RoomForBeat = ValueSlots - Lanes;
  localparam int unsigned SlotWidth = $clog2(ValueSlots + 1);
  localparam int unsigned NeedWidth = $clog2(PairPositions + 1);
  localparam int unsigned LaneCountWidth = $clog2(Lanes + 1);
  localparam int unsigned PhaseWidth = MaskLenWidth;

  typedef logic [PatternBits-1:0] pattern_t;
  typedef logic [PairPositions-1:0] sent_t;
  typedef logic [NeedWidth-1:0] need_t;
  typedef logic [SlotWidth-1:0] slot_count_t;
  typedef logic [PhaseWidth-1:0] phase_t;
  typedef logic [SoftCountWidth-1:0] soft_count_t;
  typedef logic [$clog2(Lanes)-1:0] lane_t;

  typedef enum logic [1:0] {
    StreamIdle,  // no burst in progress
    StreamLoad,  // burst loading into the load job
    StreamDrain  // rest of a burst discarded
  } stream_state_e;

  typedef struct packed {
    logic [AxisDataWidth-1:0] data;
    tag_t                     tag;
    logic                     start;
    logic                     last;
    logic                     error;
    logic                     input_short;
  } beat_t;

  // MASK PATTERN

  // The mask repeated from position 0, long enough for a 12-position window at any phase.
  function automatic pattern_t mask_pattern(logic [MaskWidth-1:0] mask,
                                            logic [MaskLenWidth-1:0] mask_len);
    pattern_t pattern;
    pattern = '0;
    for (int unsigned length = 1; length <= MaskWidth; length++) begin
      if (mask_len == MaskLenWidth'(length)) begin
        for (int unsigned position = 0; position < PatternBits; position++) begin
          pattern[position] = mask[position%length];
        end
      end
    end
    return pattern;
  endfunction

  function automatic phase_t pair_step(logic [MaskLenWidth-1:0] mask_len);
    phase_t step;
    step = '0;
    for (int unsigned length = 1; length <= MaskWidth; length++) begin
      if (mask_len == MaskLenWidth'(length)) step = phase_t'(PairPositions % length);
    end
    return step;
  endfunction

  // STATE

  stream_state_e                     stream_q;
  logic                              held_valid_q;
  beat_t                             held_q;

  logic                              head_valid_q;
  job_t                              head_q;

  logic                              load_valid_q;
  logic                              load_done_q;
  job_t                              load_q;
  logic                              ended_q;
  soft_count_t                       remaining_q;
  len_t                              couple_q;
  bank_t                             bank_q;
  couple_t                           offset_q;
  phase_t                            phase_q;
  phase_t                            step_q;
  pattern_t                          pattern_q;
  sent_t                             sent_q;
  need_t                             need_q;
  need_t         [PairPositions-1:0] index_q;

  soft_t         [   ValueSlots-1:0] values_q;
  slot_count_t                       occupancy_q;

  logic                              slot_valid_q;
  job_t                              slot_q;

  logic          [              1:0] busy_q;
  logic                              next_buf_q;

  logic                              wr_valid_q;
  wr_req_t                           wr_req_q;

  // BUFFER CHOICE

  logic                              any_free;
  logic                              pick_buf;

  assign any_free = busy_q != 2'b11;
  assign pick_buf = busy_q[next_buf_q] ? !next_buf_q : next_buf_q;

  // STREAM ACCEPTANCE

  logic  armed;
  logic  port_take;
  logic  beat_valid;
  beat_t port_beat;
  beat_t beat;

  assign armed = head_valid_q && !head_q.empty && head_q.soft_count != '0 && any_free
                 && !load_valid_q;

  // The DMA reads the head job's input while it is armed.
  assign load_req_valid_o = armed;
  assign load_req_tag_o = head_q.ctx.tag;
  assign load_req_count_o = head_q.soft_count;

  always_comb begin
    s_axis_tready_o = 1'b0;
    if (!held_valid_q) begin
      unique case (stream_q)
        StreamIdle:  s_axis_tready_o = armed;
        StreamLoad:  s_axis_tready_o = occupancy_q <= slot_count_t'(RoomForBeat);
        StreamDrain: s_axis_tready_o = 1'b1;
        default:     s_axis_tready_o = 1'b0;
      endcase
    end
  end

  assign port_beat = '{
          data: s_axis_tdata_i,
          tag: s_axis_tuser_i[TagWidth-1:0],
          start: s_axis_tuser_i[TagWidth],
          last: s_axis_tlast_i,
          error: s_axis_terror_i,
          input_short: s_axis_tshort_i
      };
  assign port_take = s_axis_tvalid_i && s_axis_tready_o;
  assign beat = held_valid_q ? held_q : port_beat;
  assign beat_valid = held_valid_q ? stream_q == StreamIdle && armed : port_take;
  assign query_tag_o = beat.tag;

  // PAIRING AND FRAMING

  stream_state_e                      stream_d;
  logic                               tag_match;
  logic                               retire;
  logic                               hold;
  logic                               drop_held;
  logic                               discard;
  logic                               framing;
  logic                               set_short;
  logic                               set_long;
  logic                               set_ended;
  logic                               load_error;
  soft_count_t                        remaining;
  soft_count_t                        remaining_next;
  logic          [LaneCountWidth-1:0] append_count;

  always_comb begin
    stream_d     = stream_q;
    tag_match    = 1'b0;
    retire       = 1'b0;
    hold         = 1'b0;
    drop_held    = 1'b0;
    discard      = 1'b0;
    framing      = 1'b0;
    set_short    = 1'b0;
    set_long     = 1'b0;
    set_ended    = 1'b0;
    load_error   = 1'b0;
    append_count = '0;

    if (beat_valid) begin
      unique case (stream_q)
        StreamIdle: begin
          if (!beat.start) begin
            discard = beat.last;
          end else if (beat.tag == head_q.ctx.tag) begin
            tag_match = 1'b1;
            framing   = 1'b1;
            drop_held = 1'b1;
          end else if (query_pending_i) begin
            retire = 1'b1;
            hold   = !held_valid_q;
          end else begin
            discard   = 1'b1;
            drop_held = 1'b1;
            if (!beat.last) stream_d = StreamDrain;
          end
        end
        StreamLoad: begin
          if (beat.start) begin
            set_short = 1'b1;
            set_ended = 1'b1;
            hold      = 1'b1;
            stream_d  = StreamIdle;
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

    // A read error ends the burst at its beat, and none of its values are loaded.
    if (framing && beat.error) begin
      framing    = 1'b0;
      load_error = 1'b1;
      stream_d   = StreamIdle;
    end

    // The beat that holds value K-1 ends the burst, and a later TLAST marks the excess.
    remaining = tag_match ? head_q.soft_count : remaining_q;
    if (framing) begin
      if (remaining <= soft_count_t'(Lanes)) begin
        append_count = LaneCountWidth'(remaining);
        set_ended    = 1'b1;
        set_short    = beat.last && beat.input_short;
        set_long     = !beat.last;
        stream_d     = beat.last ? StreamIdle : StreamDrain;
      end else begin
        append_count = LaneCountWidth'(Lanes);
        if (beat.last) begin
          set_short = 1'b1;
          set_ended = 1'b1;
          stream_d  = StreamIdle;
        end else begin
          stream_d = StreamLoad;
        end
      end
    end
    remaining_next = remaining - soft_count_t'(append_count);

    // An abort ends the burst of the load job, and the rest of it is discarded.
    if (abort_i && stream_d == StreamLoad) stream_d = StreamDrain;
  end

  // DEPUNCTURING PLAN

  logic                         start_bind;
  logic                         start_zero;
  logic                         start;
  logic                         step;
  logic                         last_pair;
  phase_t                       phase_sum;
  phase_t                       phase_next;
  pattern_t                     plan_pattern;
  phase_t                       plan_phase;
  sent_t                        plan_sent;
  need_t                        plan_need;
  need_t    [PairPositions-1:0] plan_index;

  assign start_bind = tag_match && !abort_i;
  assign start_zero = head_valid_q && !head_q.empty && head_q.soft_count == '0 && any_free
                      && !load_valid_q && !abort_i;
  assign start = start_bind || start_zero;

  assign step = load_valid_q && !load_done_q && (ended_q || occupancy_q >= slot_count_t'(need_q));
  assign last_pair = couple_q + len_t'(2) == load_q.ctx.n;

  assign phase_sum = phase_q + step_q;
  assign phase_next = phase_sum >= phase_t'(load_q.ctx.mask_len) ?
      phase_sum - phase_t'(load_q.ctx.mask_len) : phase_sum;

  assign plan_pattern = start ? mask_pattern(head_q.ctx.mask, head_q.ctx.mask_len) : pattern_q;
  assign plan_phase = start ? '0 : phase_next;

  always_comb begin
    plan_sent = sent_t'(plan_pattern >> plan_phase);
    plan_need = '0;
    for (int unsigned position = 0; position < PairPositions; position++) begin
      plan_index[position] = plan_need;
      plan_need = plan_need + need_t'(plan_sent[position]);
    end
  end

  // PAIR VALUES

  soft_t       [PairPositions-1:0] pair_values;
  slot_count_t                     consume;

  always_comb begin
    for (int unsigned position = 0; position < PairPositions; position++) begin
      pair_values[position] = '0;
      if (sent_q[position] && slot_count_t'(index_q[position]) < occupancy_q) begin
        pair_values[position] = values_q[index_q[position]];
      end
    end
    consume = '0;
    if (step) begin
      consume = (slot_count_t'(need_q) > occupancy_q) ? occupancy_q : slot_count_t'(need_q);
    end
  end

  // VALUE BUFFER

  soft_t       [ValueSlots-1:0] values_d;
  slot_count_t                  occupancy_d;
  slot_count_t                  append_base;

  always_comb begin
    append_base = occupancy_q - consume;
    for (int unsigned slot = 0; slot < ValueSlots; slot++) begin
      values_d[slot] = values_q[slot];
      if (slot_count_t'(slot) < append_base) begin
        values_d[slot] = values_q[slot_count_t'(slot)+consume];
      end else if (slot_count_t'(slot) - append_base < slot_count_t'(append_count)) begin
        values_d[slot] = beat.data[SoftWidth*lane_t'(slot_count_t'(slot)-append_base)+:SoftWidth];
      end
    end
    occupancy_d = append_base + slot_count_t'(append_count);
  end

  always_ff @(posedge clk_i) begin
    values_q <= values_d;
  end

  // RECORDS

  logic       head_take;
  logic       head_to_slot;
  logic       load_to_slot;
  logic       slot_take;
  logic       head_valid_d;
  job_t       head_d;
  logic       load_valid_d;
  logic       load_done_d;
  job_t       load_d;
  logic       slot_valid_d;
  job_t       slot_d;
  logic [1:0] busy_d;
  logic       ended_d;

  assign job_ready_o  = !head_valid_q;
  assign head_take    = job_valid_i && job_ready_o;
  assign head_to_slot = head_valid_q && head_q.empty && !load_valid_q && !slot_valid_q;
  assign load_to_slot = load_valid_q && load_done_q && !slot_valid_q;
  assign job_valid_o  = slot_valid_q && !abort_i;
  assign slot_take    = job_valid_o && job_ready_i;
  assign job_o        = slot_q;

  always_comb begin
    head_valid_d = head_valid_q;
    head_d       = head_q;
    load_valid_d = load_valid_q;
    load_done_d  = load_done_q;
    load_d       = load_q;
    slot_valid_d = slot_valid_q;
    slot_d       = slot_q;
    busy_d       = busy_q;
    ended_d      = ended_q || set_ended;

    // slot to core
    if (slot_take) slot_valid_d = 1'b0;
    if (load_to_slot) begin
      slot_valid_d = 1'b1;
      slot_d       = load_q;
      load_valid_d = 1'b0;
    end else if (head_to_slot) begin
      slot_valid_d = 1'b1;
      slot_d       = head_q;
      head_valid_d = 1'b0;
    end

    // head
    if (head_take) begin
      head_valid_d = 1'b1;
      head_d       = job_i;
    end
    if (retire && !abort_i) begin
      head_d.empty               = 1'b1;
      head_d.flags.input_missing = 1'b1;
    end

    // load job
    if (start) begin
      head_valid_d     = 1'b0;
      load_valid_d     = 1'b1;
      load_done_d      = 1'b0;
      load_d           = head_q;
      load_d.in_buf    = pick_buf;
      busy_d[pick_buf] = 1'b1;
      ended_d          = start_zero || set_ended;
    end
    if (set_short) load_d.flags.input_short = 1'b1;
    if (set_long) load_d.flags.input_long = 1'b1;
    if (step && last_pair) load_done_d = 1'b1;

    // read error
    if (load_error && !abort_i) begin
      busy_d[load_d.in_buf]    = 1'b0;
      load_d.empty             = 1'b1;
      load_d.flags.read_error  = 1'b1;
      load_d.flags.input_short = 1'b0;
      load_d.flags.input_long  = 1'b0;
      load_done_d              = 1'b1;
    end

    // buffers
    if (in_release_i) busy_d[in_release_buf_i] = 1'b0;

    // Every job still in the loader is dropped and frees its buffer. Records that are already
    // empty keep the flag they carry.
    if (abort_i) begin
      if (slot_valid_d && !slot_d.empty) begin
        busy_d[slot_d.in_buf] = 1'b0;
        slot_d.empty          = 1'b1;
        slot_d.flags.aborted  = 1'b1;
      end
      if (load_valid_d && !load_d.empty) begin
        busy_d[load_d.in_buf] = 1'b0;
        load_d.empty          = 1'b1;
        load_d.flags.aborted  = 1'b1;
      end
      if (!head_d.empty) begin
        head_d.empty         = 1'b1;
        head_d.flags.aborted = 1'b1;
      end
      load_done_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q     <= StreamIdle;
      held_valid_q <= 1'b0;
      held_q       <= '0;
      head_valid_q <= 1'b0;
      head_q       <= '0;
      load_valid_q <= 1'b0;
      load_done_q  <= 1'b0;
      load_q       <= '0;
      ended_q      <= 1'b0;
      remaining_q  <= '0;
      occupancy_q  <= '0;
      slot_valid_q <= 1'b0;
      slot_q       <= '0;
      busy_q       <= '0;
      next_buf_q   <= 1'b0;
    end else begin
      stream_q <= stream_d;
      if (hold) begin
        held_valid_q <= 1'b1;
        held_q       <= beat;
      end else if (drop_held) begin
        held_valid_q <= 1'b0;
      end
      head_valid_q <= head_valid_d;
      head_q       <= head_d;
      load_valid_q <= load_valid_d;
      load_done_q  <= load_done_d;
      load_q       <= load_d;
      ended_q      <= ended_d;
      if (framing) remaining_q <= remaining_next;
      occupancy_q  <= (abort_i || load_error) ? '0 : occupancy_d;
      slot_valid_q <= slot_valid_d;
      slot_q       <= slot_d;
      busy_q       <= busy_d;
      if (start) next_buf_q <= !pick_buf;
    end
  end

  // DEPUNCTURING COUNTERS

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      couple_q  <= '0;
      bank_q    <= '0;
      offset_q  <= '0;
      phase_q   <= '0;
      step_q    <= '0;
      pattern_q <= '0;
      sent_q    <= '0;
      need_q    <= '0;
      index_q   <= '0;
    end else if (start) begin
      couple_q  <= '0;
      bank_q    <= '0;
      offset_q  <= '0;
      phase_q   <= '0;
      step_q    <= pair_step(head_q.ctx.mask_len);
      pattern_q <= plan_pattern;
      sent_q    <= plan_sent;
      need_q    <= plan_need;
      index_q   <= plan_index;
    end else if (step) begin
      couple_q <= couple_q + len_t'(2);
      if (len_t'(offset_q) + len_t'(2) == load_q.win_len) begin
        offset_q <= '0;
        bank_q   <= bank_q + 1'b1;
      end else begin
        offset_q <= offset_q + couple_t'(2);
      end
      phase_q <= plan_phase;
      sent_q  <= plan_sent;
      need_q  <= plan_need;
      index_q <= plan_index;
    end
  end

  // MEMORY WRITE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= step && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      wr_req_q.buf_sel <= load_q.in_buf;
      wr_req_q.bank    <= bank_q;
      wr_req_q.offset  <= offset_q;
      wr_req_q.valid   <= 2'b11;
      wr_req_q.couple0 <= couple_in_t'(pair_values[CouplePositions-1:0]);
      wr_req_q.couple1 <= couple_in_t'(pair_values[PairPositions-1:CouplePositions]);
    end
  end

  assign in_wr_valid_o = wr_valid_q;
  assign in_wr_req_o   = wr_req_q;

  // EVENTS

  assign release_o     = (start || retire) && !abort_i;
  assign release_tag_o = head_q.ctx.tag;
  assign discard_o     = discard;
  assign loading_o     = load_valid_q || stream_q == StreamLoad;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_input_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axis_tvalid_i && !s_axis_tready_o |=> s_axis_tvalid_i && $stable(
      {s_axis_tdata_i, s_axis_tuser_i, s_axis_tlast_i, s_axis_terror_i, s_axis_tshort_i}
  ))
  else $error("soft input changed before it was taken");

  a_error_ends_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid && beat.error |-> beat.last
      && (tag_match || (stream_q == StreamLoad && !beat.start)))
  else $error("read error outside the burst of the load job");

  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_o && !job_ready_i |=> abort_i || (job_valid_o && $stable(
      job_o
  )));

  a_setup_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i && !job_ready_o |=> job_valid_i);

  a_occupancy_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy_q <= slot_count_t'(ValueSlots));

  a_buffer_empty_between_jobs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !load_valid_q |-> occupancy_q == '0);

  a_held_only_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_valid_q |-> stream_q == StreamIdle);

  a_held_is_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_valid_q |-> held_q.start);

  a_load_owns_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_valid_q && !load_q.empty |-> busy_q[load_q.in_buf]);

  a_slot_owns_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_valid_q && !slot_q.empty |-> busy_q[slot_q.in_buf]);

  a_release_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_release_i |-> busy_q[in_release_buf_i]);

  a_count_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step && last_pair && !abort_i |-> occupancy_d == '0 && (ended_q || remaining_q == '0))
  else $error("soft value count differs from the mask over the block");

  a_write_in_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step |-> len_t'(offset_q) < load_q.win_len && int'(bank_q) < CFG.windows);
`endif

endmodule
