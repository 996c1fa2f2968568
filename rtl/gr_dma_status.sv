// DMA status writer: status beat per job after its output, then the post and the slot release.
module gr_dma_status #(
  parameter gr_ctc_pkg::gr_ctc_cfg_t CFG = gr_ctc_pkg::GR_CFG_GATEWAY,
  parameter int unsigned STATUS_WRITES = 4  // from the address to the slot release
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      quiesce_i,
  // status words from the output stage
  input  logic                      status_valid_i,
  output logic                      status_ready_o,
  input  gr_ctc_pkg::status_t       status_i,
  // job completion from the output writer
  input  logic                      done_valid_i,
  input  logic                      done_error_i,
  // slot table
  output gr_ctc_pkg::slot_t         slot_o,
  input  gr_ctc_pkg::dma_slot_t     slot_i,
  // write port
  output logic                      aw_valid_o,
  input  logic                      aw_ready_i,
  output gr_ctc_pkg::dma_addr_req_t aw_req_o,
  output logic                      w_valid_o,
  input  logic                      w_ready_i,
  output gr_ctc_pkg::dma_wr_beat_t  w_beat_o,
  input  logic                      b_valid_i,
  input  logic                      b_error_i,
  // status FIFO and slot release
  output logic                      post_valid_o,
  input  logic                      post_ready_i,
  output gr_ctc_pkg::status_t       post_o,
  output logic                      free_o,
  output logic                      busy_o
);

  import gr_ctc_pkg::*;

  localparam int unsigned IntakeDepth = 2;
  localparam int unsigned StatusWrites = STATUS_WRITES;
  localparam int unsigned StatusBits = $bits(status_t);

  typedef struct packed {
    status_t word;
    logic    post;
  } result_t;

  // INTAKE

  status_t intake;
  logic    intake_valid;
  logic    decoded;
  logic    done_valid;
  logic    done_error;
  logic    done_ready;
  logic    aw_take;

  logic [$clog2(IntakeDepth+1)-1:0] intake_level;
  logic [$clog2(DmaSlots+1)-1:0] done_level;

  gr_fifo #(
    .data_t(status_t),
    .DEPTH (IntakeDepth)
  ) u_intake_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(status_valid_i),
    .push_ready_o(status_ready_o),
    .push_data_i (status_i),
    .pop_valid_o (intake_valid),
    .pop_ready_i (aw_take),
    .pop_data_o  (intake),
    .level_o     (intake_level)
  );

  // Completions arrive without backpressure, at most one per slot, in job order.
  gr_fifo #(
    .data_t(logic),
    .DEPTH (DmaSlots)
  ) u_done_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(done_valid_i),
    .push_ready_o(done_ready),
    .push_data_i (done_error_i),
    .pop_valid_o (done_valid),
    .pop_ready_i (aw_take && decoded),
    .pop_data_o  (done_error),
    .level_o     (done_level)
  );

  // ADDRESS ISSUE

  // A decoded job (halves not zero) waits for the answer to its last output write, so a
  // status found in memory means the output is there too.
  logic    ready_to_issue;
  logic    result_ready;
  logic    release_slot;
  result_t result_in;

  assign decoded        = intake.halves != '0;
  assign ready_to_issue = intake_valid && (!decoded || done_valid);
  assign aw_valid_o     = ready_to_issue && !quiesce_i && result_ready;
  assign aw_take        = aw_ready_i;
  assign slot_o         = slot_t'(intake.tag);

  always_comb begin
    aw_req_o      = '0;
    aw_req_o.addr = slot_i.status_addr;
    aw_req_o.len  = '0;
  end

  always_comb begin
    result_in.word             = intake;
    result_in.word.write_error = intake.write_error || (decoded && done_error);
    result_in.post             = slot_i.post;
  end

  // WRITE DATA

  status_t w_word;
  logic    w_fifo_ready;

  logic [$clog2(StatusWrites+1)-1:0] w_level;

  gr_fifo #(
    .data_t(status_t),
    .DEPTH (StatusWrites)
  ) u_w_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(aw_take),
    .push_ready_o(w_fifo_ready),
    .push_data_i (result_in.word),
    .pop_valid_o (w_valid_o),
    .pop_ready_i (w_ready_i),
    .pop_data_o  (w_word),
    .level_o     (w_level)
  );

  always_comb begin
    w_beat_o                      = '0;
    w_beat_o.data[StatusBits-1:0] = w_word;
    w_beat_o.strb                 = '1;
    w_beat_o.last                 = 1'b1;
  end

  // RESPONSES AND POST

  result_t result;
  logic    result_valid;
  logic    answered;
  logic    answer_error;
  logic    answer_ready;

  logic [$clog2(StatusWrites+1)-1:0] result_level;
  logic [$clog2(StatusWrites+1)-1:0] answer_level;

  gr_fifo #(
    .data_t(result_t),
    .DEPTH (StatusWrites)
  ) u_result_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(aw_take),
    .push_ready_o(result_ready),
    .push_data_i (result_in),
    .pop_valid_o (result_valid),
    .pop_ready_i (release_slot),
    .pop_data_o  (result),
    .level_o     (result_level)
  );

  gr_fifo #(
    .data_t(logic),
    .DEPTH (StatusWrites)
  ) u_answer_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(b_valid_i),
    .push_ready_o(answer_ready),
    .push_data_i (b_error_i),
    .pop_valid_o (answered),
    .pop_ready_i (release_slot),
    .pop_data_o  (answer_error),
    .level_o     (answer_level)
  );

  always_comb begin
    post_o             = result.word;
    post_o.write_error = result.word.write_error || answer_error;
  end

  assign post_valid_o = answered && result.post;
  assign release_slot = answered && (!result.post || post_ready_i);

  logic free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= 1'b0;
    end else begin
      free_q <= release_slot;
    end
  end

  assign free_o = free_q;
  assign busy_o = intake_valid || result_valid || free_q;

  logic unused_status;
  assign unused_status = ^{intake_level, done_level, w_level, result_level, answer_level,
                           w_fifo_ready, slot_i.in_addr, slot_i.in_len,
                           slot_i.out_addr};

  // ASSERTIONS

`ifndef SYNTHESIS
  a_status_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_valid_i && !status_ready_o |=> status_valid_i && $stable(
      status_i
  ));

  a_done_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_i |-> done_ready)
  else $error("more completions than slots");

  // QUIESCE withdraws the request, and the write port holds an address already on the bus.
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o && !aw_ready_i |=> (aw_valid_o || quiesce_i) && $stable(
      aw_req_o
  ));

  a_aw_ready_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_ready_i |-> ready_to_issue);

  a_post_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      post_valid_o && !post_ready_i |=> post_valid_o && $stable(
      post_o
  ));

  // The data FIFO holds a subset of the results, so room in one is room in the other.
  a_issue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_take |-> w_fifo_ready && result_ready);

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_i |-> answer_ready && answer_level < result_level - w_level)
  else $error("status write response before its data or with none outstanding");

  a_answers_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer_level <= result_level && w_level <= result_level - answer_level);

  a_decoded_after_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_take && decoded |-> done_valid);

  if (!CFG.has_dma) begin : g_build_check
    $error("the status writer belongs to a build with a DMA");
  end
`endif

endmodule
