// Context queue in a RAM FIFO with the pending-tag bitmap and abort marking.
module gr_ctx_queue #(
  parameter  gr_ctc_pkg::gr_ctc_cfg_t CFG        = gr_ctc_pkg::GR_CFG_UNIT,
  parameter  type                     ctx_t      = gr_ctc_pkg::ctx_t,
  localparam int unsigned             LevelWidth = $clog2(CFG.ctx_depth + 1)
) (
  input logic clk_i,
  input logic rst_ni,
  input logic abort_i,
  // push from the registers
  input logic push_valid_i,
  output logic push_ready_o,
  input ctx_t push_ctx_i,
  input gr_ctc_pkg::seq_t push_seq_i,
  output logic push_tag_pending_o,
  output logic [LevelWidth-1:0] level_o,
  // pop to job setup
  output logic ctx_valid_o,
  input logic ctx_ready_i,
  output ctx_t ctx_o,
  output gr_ctc_pkg::seq_t seq_o,
  output logic ctx_aborted_o,
  // tag releases
  input logic setup_release_i,
  input gr_ctc_pkg::tag_t setup_release_tag_i,
  input logic setup_handoff_i,  // setup hands a record to the loader
  input logic load_release_i,
  input gr_ctc_pkg::tag_t load_release_tag_i,
  // pending query from the loader
  input gr_ctc_pkg::tag_t query_tag_i,
  output logic query_pending_o
);

  import gr_ctc_pkg::*;

  localparam int unsigned NumTags = 2 ** TagWidth;
  localparam int unsigned SetupSlots = 4;  // records setup may hold at once
  localparam int unsigned SlotCountWidth = $clog2(SetupSlots + 1);

  typedef struct packed {
    ctx_t ctx;
    seq_t seq;
  } entry_t;

  // QUEUE

  entry_t                  push_entry;
  entry_t                  pop_entry;
  logic                    pop;
  logic   [LevelWidth-1:0] level;
  logic   [LevelWidth-1:0] aborted_left_q;

  assign push_entry = '{ctx: push_ctx_i, seq: push_seq_i};

  gr_fifo #(
    .data_t(entry_t),
    .DEPTH (CFG.ctx_depth)
  ) u_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(push_valid_i),
    .push_ready_o(push_ready_o),
    .push_data_i (push_entry),
    .pop_valid_o (ctx_valid_o),
    .pop_ready_i (ctx_ready_i),
    .pop_data_o  (pop_entry),
    .level_o     (level)
  );

  assign pop           = ctx_valid_o && ctx_ready_i;
  assign ctx_o         = pop_entry.ctx;
  assign seq_o         = pop_entry.seq;
  assign level_o       = level;

  // ABORT MARKING

  // Entries queued at an abort leave in order, each marked, and the entry popped in the abort
  // cycle itself is marked as well.
  assign ctx_aborted_o = abort_i || aborted_left_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_left_q <= '0;
    end else if (abort_i) begin
      aborted_left_q <= level - LevelWidth'(pop);
    end else if (pop && aborted_left_q != '0) begin
      aborted_left_q <= aborted_left_q - 1'b1;
    end
  end

  // SETUP RELEASE FILTER

  // An abort clears every pending bit at once, but setup still releases the tags of the records
  // it drains afterwards. Those late releases must not clear a tag that software has pushed again
  // since, so we track the records inside setup and drop the releases of the stale ones.
  tag_t [    SetupSlots-1:0] slot_tag_q;
  logic [    SetupSlots-1:0] slot_stale_q;
  logic [    SetupSlots-1:0] slot_released_q;
  logic [SlotCountWidth-1:0] slot_count_q;

  logic [    SetupSlots-1:0] slot_match;
  logic [    SetupSlots-1:0] slot_hit;
  logic                      setup_release_live;

  always_comb begin
    slot_match = '0;
    for (int unsigned slot = 0; slot < SetupSlots; slot++) begin
      slot_match[slot] = slot < slot_count_q && !slot_released_q[slot]
                         && slot_tag_q[slot] == setup_release_tag_i;
    end
    slot_hit = setup_release_i ? slot_match & (~slot_match + 1'b1) : '0;
    setup_release_live = (slot_hit & ~slot_stale_q) != '0;
  end

  tag_t [    SetupSlots-1:0] slot_tag_d;
  logic [    SetupSlots-1:0] slot_stale_d;
  logic [    SetupSlots-1:0] slot_released_d;
  logic [SlotCountWidth-1:0] slot_count_d;
  logic [SlotCountWidth-1:0] slot_fill;

  always_comb begin
    slot_tag_d      = slot_tag_q;
    slot_stale_d    = slot_stale_q | (abort_i ? '1 : '0);
    slot_released_d = slot_released_q | slot_hit;
    slot_fill       = slot_count_q;

    if (setup_handoff_i) begin
      slot_tag_d      = slot_tag_d >> TagWidth;
      slot_stale_d    = slot_stale_d >> 1;
      slot_released_d = slot_released_d >> 1;
      slot_fill       = slot_fill - 1'b1;
    end

    slot_count_d = slot_fill;
    if (pop) begin
      for (int unsigned slot = 0; slot < SetupSlots; slot++) begin
        if (slot_fill == SlotCountWidth'(slot)) begin
          slot_tag_d[slot]      = pop_entry.ctx.tag;
          slot_stale_d[slot]    = ctx_aborted_o;
          slot_released_d[slot] = 1'b0;
        end
      end
      slot_count_d = slot_fill + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_tag_q      <= '0;
      slot_stale_q    <= '0;
      slot_released_q <= '0;
      slot_count_q    <= '0;
    end else begin
      slot_tag_q      <= slot_tag_d;
      slot_stale_q    <= slot_stale_d;
      slot_released_q <= slot_released_d;
      slot_count_q    <= slot_count_d;
    end
  end

  // PENDING TAGS

  logic [NumTags-1:0] pending_q;

  logic [NumTags-1:0] pending_d;

  always_comb begin
    pending_d = pending_q;
    if (setup_release_live) pending_d[setup_release_tag_i] = 1'b0;
    if (load_release_i) pending_d[load_release_tag_i] = 1'b0;
    if (push_valid_i && push_ready_o) pending_d[push_ctx_i.tag] = 1'b1;
    if (abort_i) pending_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_d;
    end
  end

  assign push_tag_pending_o = pending_q[push_ctx_i.tag];
  assign query_pending_o    = pending_q[query_tag_i];

  // ASSERTIONS

`ifndef SYNTHESIS
  a_tag_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_i |-> !pending_q[push_ctx_i.tag])
  else $error("tag %0d pushed while pending", push_ctx_i.tag);

  a_no_push_in_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i |-> !push_valid_i);

  a_load_release_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_release_i && !abort_i |-> pending_q[load_release_tag_i])
  else $error("loader releases tag %0d, which is not pending", load_release_tag_i);

  a_setup_release_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup_release_i |-> slot_match != '0)
  else $error("setup releases tag %0d of no record it holds", setup_release_tag_i);

  a_setup_release_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      setup_release_live && !abort_i |-> pending_q[setup_release_tag_i]);

  a_setup_slots_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_count_q < SlotCountWidth'(SetupSlots) || !pop || setup_handoff_i);

  a_handoff_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup_handoff_i |-> slot_count_q != '0);

  a_aborted_left_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aborted_left_q <= level);
`endif

endmodule
