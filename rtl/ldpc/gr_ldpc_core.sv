// Layered decoder core: scheduler, memories, rotation networks and check-node lanes.
module gr_ldpc_core
  import gr_ldpc_pkg::*;
#(
  parameter  gr_ldpc_cfg_t CFG            = GR_LDPC_CFG,
  parameter  type          job_t          = gr_ldpc_pkg::job_t,
  parameter  type          entry_t        = gr_ldpc_pkg::entry_t,
  parameter  type          done_t         = gr_ldpc_pkg::done_t,
  parameter  type          etag_t         = gr_ldpc_pkg::etag_t,
  localparam int unsigned  Lanes          = CFG.lanes,
  localparam int unsigned  EntryAddrWidth = CodeSlotWidth + EntryWidth
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         abort_i,
  // jobs
  input  logic                         job_valid_i,
  output logic                         job_ready_o,
  input  job_t                         job_i,
  // input slots
  output logic                         in_re_o,
  output logic                         in_slot_o,
  output col_t                         in_col_o,
  input  llr_t    [         Lanes-1:0] in_rdata_i,
  output logic                         in_release_o,
  output logic                         in_release_slot_o,
  // entry RAM
  output logic                         entry_re_o,
  output logic    [EntryAddrWidth-1:0] entry_raddr_o,
  input  entry_t                       entry_i,
  // finished frames
  output logic                         done_valid_o,
  output done_t                        done_o,
  // decision buffers
  input  logic                         hd_re_i,
  input  hd_buf_t                      hd_buf_i,
  input  col_t                         hd_col_i,
  output logic    [         Lanes-1:0] hd_rdata_o,
  input  logic                         hd_free_i,
  input  hd_buf_t                      hd_free_buf_i,
  output logic                         decoding_o
);

  typedef app_t [Lanes-1:0] app_vec_t;
  typedef msg_t [Lanes-1:0] msg_vec_t;

  typedef struct packed {
    etag_t tag;
    logic  changed;
  } back_side_t;

  // SCHEDULER

  logic                        issue_valid;
  etag_t                       issue_tag;
  logic                        issue_input;
  logic                        issue_in_slot;
  logic                        wr_valid;
  etag_t                       wr_tag;
  app_vec_t                    wr_app;
  msg_vec_t                    wr_msg;
  logic                        wr_changed;
  logic                        parity_valid;
  etag_t                       parity_tag;
  logic                        parity_fail;
  logic                        wb_valid;
  app_vec_t                    wb_app;
  back_side_t                  wb_side;
  tag_t       [FrameSlots-1:0] frame_tag;

  gr_ldpc_sched #(
    .CFG    (CFG),
    .job_t  (job_t),
    .entry_t(entry_t),
    .done_t (done_t),
    .etag_t (etag_t)
  ) u_sched (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .abort_i          (abort_i),
    .job_valid_i      (job_valid_i),
    .job_ready_o      (job_ready_o),
    .job_i            (job_i),
    .entry_re_o       (entry_re_o),
    .entry_raddr_o    (entry_raddr_o),
    .entry_i          (entry_i),
    .issue_valid_o    (issue_valid),
    .issue_tag_o      (issue_tag),
    .issue_input_o    (issue_input),
    .issue_in_slot_o  (issue_in_slot),
    .wr_valid_i       (wr_valid),
    .wr_tag_i         (wr_tag),
    .parity_valid_i   (parity_valid),
    .parity_tag_i     (parity_tag),
    .parity_fail_i    (parity_fail),
    .landed_i         (wb_valid),
    .landed_tag_i     (wb_side.tag),
    .landed_changed_i (wb_side.changed),
    .frame_tag_o      (frame_tag),
    .in_release_o     (in_release_o),
    .in_release_slot_o(in_release_slot_o),
    .done_valid_o     (done_valid_o),
    .done_o           (done_o),
    .hd_free_i        (hd_free_i),
    .hd_free_buf_i    (hd_free_buf_i),
    .decoding_o       (decoding_o)
  );

  // MEMORIES

  logic     app_re;
  logic     msg_re;
  app_vec_t app_rdata;
  msg_vec_t msg_rdata;
  logic     hd_we;

  // Messages start at zero, so the first iteration does not read them.
  assign app_re   = issue_valid && !issue_input;
  assign msg_re   = issue_valid && issue_tag.iteration != iter_t'(1);
  assign in_re_o  = issue_valid && issue_input;
  assign in_slot_o = issue_in_slot;
  assign in_col_o = issue_tag.column;
  assign hd_we    = wb_valid && wb_side.tag.info;

  logic [Lanes-1:0] wb_sign;

  for (genvar r = 0; r < Lanes; r++) begin : g_sign
    assign wb_sign[r] = wb_app[r][AppWidth-1];
  end

  gr_ldpc_mem #(
    .CFG(CFG)
  ) u_mem (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .app_re_i    (app_re),
    .app_rframe_i(issue_tag.frame),
    .app_rcol_i  (issue_tag.column),
    .app_rdata_o (app_rdata),
    .app_we_i    (wb_valid),
    .app_wframe_i(wb_side.tag.frame),
    .app_wcol_i  (wb_side.tag.column),
    .app_wdata_i (wb_app),
    .msg_re_i    (msg_re),
    .msg_rframe_i(issue_tag.frame),
    .msg_rentry_i(issue_tag.entry),
    .msg_rdata_o (msg_rdata),
    .msg_we_i    (wr_valid),
    .msg_wframe_i(wr_tag.frame),
    .msg_wentry_i(wr_tag.entry),
    .msg_wdata_i (wr_msg),
    .hd_we_i     (hd_we),
    .hd_wbuf_i   (wb_side.tag.hd_buf),
    .hd_wcol_i   (wb_side.tag.column),
    .hd_wdata_i  (wb_sign),
    .hd_re_i     (hd_re_i),
    .hd_rbuf_i   (hd_buf_i),
    .hd_rcol_i   (hd_col_i),
    .hd_rdata_o  (hd_rdata_o)
  );

  // READ SELECT

  logic     read_valid_q;
  etag_t    read_tag_q;
  logic     read_input_q;
  logic     read_zero_q;
  app_vec_t read_app;
  msg_vec_t read_msg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= issue_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_valid) begin
      read_tag_q   <= issue_tag;
      read_input_q <= issue_input;
      read_zero_q  <= !msg_re;
    end
  end

  // The input slot holds the stream's soft values, whose sign is the opposite of the APP's.
  for (genvar r = 0; r < Lanes; r++) begin : g_first_read
    assign read_app[r] = read_input_q ? -app_t'(in_rdata_i[r]) : app_rdata[r];
  end

  assign read_msg = read_zero_q ? '0 : msg_rdata;

  // ROTATION

  logic     rot_valid;
  app_vec_t rot_app;
  etag_t    rot_tag;

  gr_ldpc_qsn #(
    .Lanes (Lanes),
    .Width (AppWidth),
    .side_t(etag_t)
  ) u_rotate (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(read_valid_q),
    .z_i    (read_tag_q.z),
    .shift_i(read_tag_q.shift),
    .data_i (read_app),
    .side_i (read_tag_q),
    .valid_o(rot_valid),
    .data_o (rot_app),
    .side_o (rot_tag)
  );

  // Messages are kept in row order and wait beside the rotation.
  logic     [QsnStages-1:0] msg_delay_valid_q;
  msg_vec_t                 msg_delay_q       [QsnStages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_delay_valid_q <= '0;
    end else begin
      msg_delay_valid_q <= {msg_delay_valid_q[QsnStages-2:0], read_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) msg_delay_q[0] <= read_msg;
    for (int unsigned stage = 1; stage < QsnStages; stage++) begin
      if (msg_delay_valid_q[stage-1]) msg_delay_q[stage] <= msg_delay_q[stage-1];
    end
  end

  // CHECK-NODE LANES

  gr_ldpc_cnu #(
    .CFG   (CFG),
    .etag_t(etag_t)
  ) u_cnu (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .rd_valid_i    (rot_valid),
    .rd_tag_i      (rot_tag),
    .rd_app_i      (rot_app),
    .rd_msg_i      (msg_delay_q[QsnStages-1]),
    .wr_valid_o    (wr_valid),
    .wr_tag_o      (wr_tag),
    .wr_app_o      (wr_app),
    .wr_msg_o      (wr_msg),
    .wr_changed_o  (wr_changed),
    .parity_valid_o(parity_valid),
    .parity_tag_o  (parity_tag),
    .parity_fail_o (parity_fail)
  );

  // ROTATION BACK

  z_t         back_shift;
  back_side_t back_side;

  assign back_shift = (wr_tag.shift == '0) ? '0 : wr_tag.z - wr_tag.shift;
  assign back_side  = '{tag: wr_tag, changed: wr_changed};

  gr_ldpc_qsn #(
    .Lanes (Lanes),
    .Width (AppWidth),
    .side_t(back_side_t)
  ) u_rotate_back (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(wr_valid),
    .z_i    (wr_tag.z),
    .shift_i(back_shift),
    .data_i (wr_app),
    .side_i (back_side),
    .valid_o(wb_valid),
    .data_o (wb_app),
    .side_o (wb_side)
  );

  // OBSERVATION POINTS

  logic                      obs_wb_valid;
  tag_t                      obs_wb_tag;
  iter_t                     obs_wb_iteration;
  logic     [LayerWidth-1:0] obs_wb_layer;
  col_t                      obs_wb_column;
  app_vec_t                  obs_wb_value;

  assign obs_wb_valid     = wb_valid;
  assign obs_wb_tag       = frame_tag[wb_side.tag.frame];
  assign obs_wb_iteration = wb_side.tag.iteration;
  assign obs_wb_layer     = wb_side.tag.layer;
  assign obs_wb_column    = wb_side.tag.column;
  assign obs_wb_value     = wb_app;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_input_read_in_first_iteration :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_re_o |-> issue_tag.iteration == iter_t'(1));

  a_rotation_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rot_valid == msg_delay_valid_q[QsnStages-1]);

  a_write_back_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid |-> ##QsnStages wb_valid);

  if (QsnStages < 2) begin : g_stages_check
    $error("the message delay assumes at least two rotation stages");
  end
`endif

endmodule
