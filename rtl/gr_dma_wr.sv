// DMA output writer: decoded stream to AXI write bursts at the job's output address.
module gr_dma_wr #(
  parameter gr_ctc_pkg::gr_ctc_cfg_t CFG = gr_ctc_pkg::GR_CFG_GATEWAY,
  parameter int unsigned MAX_BEATS = gr_ctc_pkg::AxiMaxBeats,
  parameter int unsigned CLOSED_BURSTS = 4,  // complete bursts waiting for their address
  parameter int unsigned OPEN_BURSTS = 8  // addresses issued without a response
) (
  input  logic                                                        clk_i,
  input  logic                                                        rst_ni,
  input  logic                                                        quiesce_i,
  // decoded stream
  input  logic                                                        s_axis_tvalid_i,
  output logic                                                        s_axis_tready_o,
  input  logic                      [  gr_ctc_pkg::AxisDataWidth-1:0] s_axis_tdata_i,
  input  logic                      [gr_ctc_pkg::AxisDataWidth/8-1:0] s_axis_tkeep_i,
  input  gr_ctc_pkg::tag_t                                            s_axis_tuser_i,
  input  logic                                                        s_axis_tlast_i,
  // slot table
  output gr_ctc_pkg::slot_t                                           slot_o,
  input  gr_ctc_pkg::dma_slot_t                                       slot_i,
  // write port
  output logic                                                        aw_valid_o,
  input  logic                                                        aw_ready_i,
  output gr_ctc_pkg::dma_addr_req_t                                   aw_req_o,
  output logic                                                        w_valid_o,
  input  logic                                                        w_ready_i,
  output gr_ctc_pkg::dma_wr_beat_t                                    w_beat_o,
  input  logic                                                        b_valid_i,
  input  logic                                                        b_error_i,
  // job completion
  output logic                                                        done_valid_o,
  output logic                                                        done_error_o,
  output logic                                                        busy_o
);

  import gr_ctc_pkg::*;

  localparam int unsigned HalfBeatWidth = AxisDataWidth;
  localparam int unsigned HalfBeatBytes = HalfBeatWidth / 8;
  localparam int unsigned BufferBeats = 2 * MAX_BEATS;  // two whole bursts
  localparam int unsigned ClosedBursts = CLOSED_BURSTS;
  localparam int unsigned OpenBursts = OPEN_BURSTS;
  localparam int unsigned BurstLenWidth = $clog2(MAX_BEATS);
  localparam int unsigned PageBits = 12;  // 4 KB

  typedef logic [BurstLenWidth-1:0] burst_len_t;
  typedef logic [AxiDataWidth-1:0] beat_data_t;
  typedef logic [AxiStrbWidth-1:0] beat_strb_t;

  typedef struct packed {
    beat_addr_t addr;
    burst_len_t len;        // beats minus one
    beat_strb_t last_strb;  // every earlier beat is whole
    logic       job_last;
  } burst_t;

  typedef struct packed {
    burst_len_t len;
    beat_strb_t last_strb;
  } w_burst_t;

  // BEAT PAIRING

  logic                           take;
  logic                           emit;
  logic                           low_valid_q;
  logic       [HalfBeatWidth-1:0] low_data_q;
  beat_data_t                     beat_data;
  beat_strb_t                     beat_strb;
  logic                           beat_ready;
  logic                           burst_ready;

  assign s_axis_tready_o = beat_ready && burst_ready;
  assign take            = s_axis_tvalid_i && s_axis_tready_o;
  assign emit            = take && (low_valid_q || s_axis_tlast_i);

  always_comb begin
    if (low_valid_q) begin
      beat_data = {s_axis_tdata_i, low_data_q};
      beat_strb = {s_axis_tkeep_i, {HalfBeatBytes{1'b1}}};
    end else begin
      beat_data = {{HalfBeatWidth{1'b0}}, s_axis_tdata_i};
      beat_strb = {{HalfBeatBytes{1'b0}}, s_axis_tkeep_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q <= 1'b0;
      low_data_q  <= '0;
    end else if (take) begin
      low_valid_q <= !low_valid_q && !s_axis_tlast_i;
      low_data_q  <= s_axis_tdata_i;
    end
  end

  // BURST BUILDING

  // The first beat of a job takes the output address of the slot named by its tag, and a burst
  // closes at 16 beats, at the last beat of a page or at the job's last beat.
  logic       job_open_q;
  beat_addr_t next_addr_q;
  beat_addr_t beat_addr;
  burst_len_t burst_count_q;
  beat_addr_t burst_addr_q;
  logic       burst_close;
  burst_t     burst_in;

  assign slot_o = slot_t'(s_axis_tuser_i);
  assign beat_addr = job_open_q ? next_addr_q : slot_i.out_addr;
  assign burst_close = s_axis_tlast_i || burst_count_q == burst_len_t'(MAX_BEATS - 1)
      || beat_addr[PageBits-1:4] == '1;

  always_comb begin
    burst_in.addr      = (burst_count_q == '0) ? beat_addr : burst_addr_q;
    burst_in.len       = burst_count_q;
    burst_in.last_strb = beat_strb;
    burst_in.job_last  = s_axis_tlast_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_open_q    <= 1'b0;
      next_addr_q   <= '0;
      burst_count_q <= '0;
      burst_addr_q  <= '0;
    end else if (emit) begin
      job_open_q  <= !s_axis_tlast_i;
      next_addr_q <= beat_addr + 1'b1;
      if (burst_close) begin
        burst_count_q <= '0;
      end else begin
        burst_count_q <= burst_count_q + 1'b1;
        if (burst_count_q == '0) burst_addr_q <= beat_addr;
      end
    end
  end

  // BEAT AND BURST BUFFERS

  logic                                    beat_valid;
  logic                                    beat_pop;
  beat_data_t                              beat_head;
  logic                                    burst_valid;
  logic                                    aw_take;
  burst_t                                  burst_head;

  logic       [ $clog2(BufferBeats+1)-1:0] beat_level;
  logic       [$clog2(ClosedBursts+1)-1:0] burst_level;

  gr_fifo #(
    .data_t(beat_data_t),
    .DEPTH (BufferBeats)
  ) u_beat_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(emit),
    .push_ready_o(beat_ready),
    .push_data_i (beat_data),
    .pop_valid_o (beat_valid),
    .pop_ready_i (beat_pop),
    .pop_data_o  (beat_head),
    .level_o     (beat_level)
  );

  gr_fifo #(
    .data_t(burst_t),
    .DEPTH (ClosedBursts)
  ) u_burst_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(emit && burst_close),
    .push_ready_o(burst_ready),
    .push_data_i (burst_in),
    .pop_valid_o (burst_valid),
    .pop_ready_i (aw_take),
    .pop_data_o  (burst_head),
    .level_o     (burst_level)
  );

  // ADDRESS ISSUE

  // Every beat of a closed burst is already buffered, so its data never waits for decoding.
  // QUIESCE withdraws the request. An address already on the bus is held there by the write
  // port, which still answers it with aw_ready_i, so the head stays put until then.
  logic w_burst_ready;
  logic open_ready;

  assign aw_valid_o = burst_valid && !quiesce_i && open_ready && w_burst_ready;
  assign aw_take    = aw_ready_i;

  always_comb begin
    aw_req_o      = '0;
    aw_req_o.addr = burst_head.addr;
    aw_req_o.len  = AxiLenWidth'(burst_head.len);
  end

  // WRITE DATA

  w_burst_t                              w_burst_in;
  w_burst_t                              w_burst;
  logic                                  w_burst_valid;
  logic                                  w_last;
  burst_len_t                            w_count_q;

  logic       [$clog2(OpenBursts+1)-1:0] w_burst_level;

  assign w_burst_in.len       = burst_head.len;
  assign w_burst_in.last_strb = burst_head.last_strb;

  gr_fifo #(
    .data_t(w_burst_t),
    .DEPTH (OpenBursts)
  ) u_w_burst_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(aw_take),
    .push_ready_o(w_burst_ready),
    .push_data_i (w_burst_in),
    .pop_valid_o (w_burst_valid),
    .pop_ready_i (beat_pop && w_last),
    .pop_data_o  (w_burst),
    .level_o     (w_burst_level)
  );

  assign w_last        = w_count_q == w_burst.len;
  assign w_valid_o     = w_burst_valid;
  assign w_beat_o.data = beat_head;
  assign w_beat_o.strb = w_last ? w_burst.last_strb : '1;
  assign w_beat_o.last = w_last;
  assign beat_pop      = w_valid_o && w_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_count_q <= '0;
    end else if (beat_pop) begin
      w_count_q <= w_last ? '0 : w_count_q + 1'b1;
    end
  end

  // WRITE RESPONSES

  logic open_valid;
  logic open_job_last;
  logic error_q;  // a response of the current job failed
  logic done_valid_q;
  logic done_error_q;

  logic [$clog2(OpenBursts+1)-1:0] open_level;

  gr_fifo #(
    .data_t(logic),
    .DEPTH (OpenBursts)
  ) u_open_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(aw_take),
    .push_ready_o(open_ready),
    .push_data_i (burst_head.job_last),
    .pop_valid_o (open_valid),
    .pop_ready_i (b_valid_i),
    .pop_data_o  (open_job_last),
    .level_o     (open_level)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q      <= 1'b0;
      done_valid_q <= 1'b0;
      done_error_q <= 1'b0;
    end else begin
      done_valid_q <= b_valid_i && open_job_last;
      if (b_valid_i) begin
        error_q      <= !open_job_last && (error_q || b_error_i);
        done_error_q <= error_q || b_error_i;
      end
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_error_o = done_error_q;

  assign busy_o = low_valid_q || job_open_q || beat_valid || burst_valid || open_valid
      || done_valid_q;

  logic unused_writer;
  assign unused_writer = ^{beat_level, burst_level, w_burst_level, open_level, slot_i.in_addr,
                           slot_i.in_len, slot_i.status_addr, slot_i.post};

  // ASSERTIONS

`ifndef SYNTHESIS
  a_inner_beats_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axis_tvalid_i && !s_axis_tlast_i |-> s_axis_tkeep_i == '1);

  a_keep_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axis_tvalid_i |-> s_axis_tkeep_i[0] && ((s_axis_tkeep_i + 1'b1) & s_axis_tkeep_i) == '0);

  a_stream_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axis_tvalid_i && !s_axis_tready_o |=> s_axis_tvalid_i && $stable(
      {s_axis_tdata_i, s_axis_tkeep_i, s_axis_tuser_i, s_axis_tlast_i}
  ));

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o && !aw_ready_i |=> (aw_valid_o || quiesce_i) && $stable(
      aw_req_o
  ));

  a_aw_ready_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_ready_i |-> burst_valid);

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_beat_o
  ));

  a_burst_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit && burst_close |-> {1'b0, burst_in.addr[PageBits-1:4]} + 9'(burst_in.len) < 9'd256);

  a_w_data_buffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_burst_valid |-> beat_valid);

  a_burst_buffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o |-> int'(beat_level) > int'(burst_head.len));

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> open_valid)
  else $error("output write response with no burst open");

  a_b_after_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> open_level > w_burst_level);

  // Jobs whose last burst has closed and that have not yet signalled their completion
  logic [DmaSlotWidth:0] jobs_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_open_q <= '0;
    end else begin
      jobs_open_q <= jobs_open_q + (DmaSlotWidth + 1)'(emit && s_axis_tlast_i)
          - (DmaSlotWidth + 1)'(done_valid_q);
    end
  end

  a_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_q |-> jobs_open_q != '0)
  else $error("output completion with no job closed");

  if (!CFG.has_dma) begin : g_build_check
    $error("the output writer belongs to a build with a DMA");
  end
`endif

endmodule
