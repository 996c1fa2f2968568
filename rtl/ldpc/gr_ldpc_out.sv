// LDPC output stage: push-order retirement, decision packing into beats and status words.
module gr_ldpc_out #(
  parameter gr_ldpc_pkg::gr_ldpc_cfg_t CFG      = gr_ldpc_pkg::GR_LDPC_CFG,
  parameter type                       rec_t    = gr_ldpc_pkg::rec_t,
  parameter type                       done_t   = gr_ldpc_pkg::done_t,
  parameter type                       status_t = gr_ldpc_pkg::status_t
) (
  input  logic                                                       clk_i,
  input  logic                                                       rst_ni,
  // records from the front end, in push order
  input  logic                                                       rec_valid_i,
  output logic                                                       rec_ready_o,
  input  rec_t                                                       rec_i,
  // finished frames from the core
  input  logic                                                       done_valid_i,
  input  done_t                                                      done_i,
  // decision buffers
  output logic                                                       hd_re_o,
  output gr_ldpc_pkg::hd_buf_t                                       hd_buf_o,
  output gr_ldpc_pkg::col_t                                          hd_col_o,
  input  logic                    [                   CFG.lanes-1:0] hd_rdata_i,
  output logic                                                       hd_free_o,
  output gr_ldpc_pkg::hd_buf_t                                       hd_free_buf_o,
  // decoded stream
  output logic                                                       m_axis_tvalid_o,
  input  logic                                                       m_axis_tready_i,
  output logic                    [  gr_ldpc_pkg::AxisDataWidth-1:0] m_axis_tdata_o,
  output logic                    [gr_ldpc_pkg::AxisDataWidth/8-1:0] m_axis_tkeep_o,
  output gr_ldpc_pkg::tag_t                                          m_axis_tuser_o,
  output logic                                                       m_axis_tlast_o,
  // status words
  output logic                                                       status_valid_o,
  input  logic                                                       status_ready_i,
  output status_t                                                    status_o,
  output logic                                                       use_dec_o,
  output gr_ldpc_pkg::code_slot_t                                    use_dec_slot_o,
  output logic                                                       busy_o
);

  import gr_ldpc_pkg::*;

  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned RecDepth = 4;
  localparam int unsigned BeatBytes = AxisDataWidth / 8;
  // Three beats and a column keep the reads ahead of the stream at one beat a cycle for Z = 96.
  localparam int unsigned AccWidth = 3 * AxisDataWidth + Lanes;
  localparam int unsigned AccCountWidth = $clog2(AccWidth + Lanes + 1);
  localparam int unsigned ByteCountWidth = $clog2(BeatBytes + 1);

  typedef logic [AccCountWidth-1:0] acc_count_t;
  typedef logic [ByteCountWidth-1:0] byte_count_t;

  // RECORD FIFO

  logic rec_head_valid;
  rec_t head;
  logic rec_pop;
  logic [$clog2(RecDepth+1)-1:0] rec_level;

  gr_fifo #(
    .data_t(rec_t),
    .DEPTH (RecDepth)
  ) u_records (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(rec_valid_i),
    .push_ready_o(rec_ready_o),
    .push_data_i (rec_i),
    .pop_valid_o (rec_head_valid),
    .pop_ready_i (rec_pop),
    .pop_data_o  (head),
    .level_o     (rec_level)
  );

  // FINISHED FRAMES

  // Frames finish in any order, so each buffer keeps its result until its record is at the head.
  logic    [HdBuffers-1:0] done_valid_q;
  done_t   [HdBuffers-1:0] done_q;
  hd_buf_t                 hd_ptr_q;
  logic                    post;
  logic                    done_here;
  done_t                   result;

  assign done_here = done_valid_q[hd_ptr_q];
  assign result    = done_q[hd_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= '0;
      done_q       <= '0;
      hd_ptr_q     <= '0;
    end else begin
      if (post && head.decoded) begin
        done_valid_q[hd_ptr_q] <= 1'b0;
        hd_ptr_q <= (hd_ptr_q == hd_buf_t'(HdBuffers - 1)) ? '0 : hd_ptr_q + 1'b1;
      end
      if (done_valid_i) begin
        done_valid_q[done_i.hd_buf] <= 1'b1;
        done_q[done_i.hd_buf]       <= done_i;
      end
    end
  end

  // JOB SEQUENCE

  logic sending_q;  // beats of the head job in progress
  logic sent_q;  // its last beat has been taken
  logic send_start;
  logic last_taken;

  assign send_start = rec_head_valid && head.decoded && done_here && !result.aborted && !sending_q
      && !sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sending_q <= 1'b0;
      sent_q    <= 1'b0;
    end else begin
      if (send_start) sending_q <= 1'b1;
      if (last_taken) begin
        sending_q <= 1'b0;
        sent_q    <= 1'b1;
      end
      if (post) sent_q <= 1'b0;
    end
  end

  // DECISION READS

  logic                   reading_q;
  col_t                   rd_col_q;
  logic                   rsp_valid_q;
  logic       [Lanes-1:0] z_mask_q;
  acc_count_t             acc_bits_q;
  acc_count_t             merged_bits;
  acc_count_t             z_bits;
  logic                   move;

  // A read is issued as if no beat left in its cycle, which keeps TREADY out of the read enable.
  assign z_bits = acc_count_t'(head.z);
  assign merged_bits = acc_bits_q + (rsp_valid_q ? z_bits : '0);
  assign hd_re_o = reading_q && merged_bits + z_bits <= acc_count_t'(AccWidth);
  assign hd_buf_o = hd_ptr_q;
  assign hd_col_o = rd_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q   <= 1'b0;
      rd_col_q    <= '0;
      rsp_valid_q <= 1'b0;
      z_mask_q    <= '0;
    end else begin
      rsp_valid_q <= hd_re_o;
      if (send_start) begin
        reading_q <= 1'b1;
        rd_col_q  <= '0;
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          z_mask_q[lane] <= z_t'(lane) < head.z;
        end
      end else if (hd_re_o) begin
        rd_col_q <= rd_col_q + 1'b1;
        if (NbWidth'(rd_col_q) + 1'b1 == head.kb) reading_q <= 1'b0;
      end
    end
  end

  // PACKING

  // A column is appended above the bits held, and a beat leaves from the bottom afterwards, so
  // TREADY selects only the final shift. Bits above the count are always zero, which gives the
  // zero pad of the last beat.
  logic        [AccWidth-1:0] acc_q;
  logic        [AccWidth-1:0] merged;
  logic                       all_appended;
  logic                       acc_ready;
  logic                       acc_last;
  byte_count_t                last_bytes;

  assign all_appended = !reading_q && !rsp_valid_q;
  assign acc_last = all_appended && acc_bits_q <= acc_count_t'(AxisDataWidth);
  assign acc_ready = sending_q && (acc_bits_q >= acc_count_t'(AxisDataWidth)
      || (all_appended && acc_bits_q != '0));
  assign move = acc_ready && (!m_axis_tvalid_o || m_axis_tready_i);

  always_comb begin
    merged = acc_q;
    if (rsp_valid_q) merged = acc_q | (AccWidth'(hd_rdata_i & z_mask_q) << acc_bits_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q      <= '0;
      acc_bits_q <= '0;
    end else if (move) begin
      acc_q      <= merged >> AxisDataWidth;
      acc_bits_q <= acc_last ? '0 : merged_bits - acc_count_t'(AxisDataWidth);
    end else begin
      acc_q      <= merged;
      acc_bits_q <= merged_bits;
    end
  end

  // BEAT REGISTER

  assign last_bytes = byte_count_t'((acc_bits_q + acc_count_t'(7)) >> 3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_axis_tvalid_o <= 1'b0;
      m_axis_tdata_o  <= '0;
      m_axis_tkeep_o  <= '0;
      m_axis_tlast_o  <= 1'b0;
    end else if (move) begin
      m_axis_tvalid_o <= 1'b1;
      m_axis_tdata_o  <= acc_q[AxisDataWidth-1:0];
      m_axis_tlast_o  <= acc_last;
      for (int unsigned index = 0; index < BeatBytes; index++) begin
        m_axis_tkeep_o[index] <= !acc_last || byte_count_t'(index) < last_bytes;
      end
    end else if (m_axis_tready_i) begin
      m_axis_tvalid_o <= 1'b0;
    end
  end

  assign m_axis_tuser_o = head.tag;
  assign last_taken = m_axis_tvalid_o && m_axis_tready_i && m_axis_tlast_o;

  // STATUS WORD

  always_comb begin
    status_o               = '0;
    status_o.tag           = head.tag;
    status_o.seq           = head.seq;
    status_o.config_error  = head.flags.config_error;
    status_o.input_short   = head.flags.input_short;
    status_o.input_long    = head.flags.input_long;
    status_o.aborted       = head.flags.aborted;
    status_o.input_missing = head.flags.input_missing;
    if (head.decoded) begin
      if (result.aborted) begin
        status_o.aborted     = 1'b1;
        status_o.input_short = 1'b0;
        status_o.input_long  = 1'b0;
      end else begin
        status_o.iterations = result.iterations;
        status_o.parity_ok  = result.parity_ok;
        status_o.early_stop = result.early_stop;
      end
    end
  end

  assign status_valid_o = rec_head_valid
      && (!head.decoded || (done_here && (result.aborted || sent_q)));
  assign post = status_valid_o && status_ready_i;
  assign rec_pop = post;

  assign use_dec_o = post;
  assign use_dec_slot_o = head.code;
  assign hd_free_o = post && head.decoded;
  assign hd_free_buf_o = hd_ptr_q;
  assign busy_o = sending_q || sent_q || m_axis_tvalid_o || status_valid_o;

  // ASSERTIONS

`ifndef SYNTHESIS
  logic status_seen_q;
  seq_t status_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_seen_q <= 1'b0;
      status_seq_q  <= '0;
    end else if (post) begin
      status_seen_q <= 1'b1;
      status_seq_q  <= status_o.seq;
    end
  end

  a_no_valid_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !m_axis_tvalid_o);

  a_stream_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable(
      {m_axis_tdata_o, m_axis_tkeep_o, m_axis_tuser_o, m_axis_tlast_o}
  ));

  a_status_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_valid_o && !status_ready_i |=> status_valid_o && $stable(
      status_o
  ));

  a_record_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_i && !rec_ready_o && !rec_i.decoded |=> rec_valid_i && $stable(
      rec_i
  ));

  a_statuses_in_push_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      post && status_seen_q |-> status_o.seq == status_seq_q + 1'b1)
  else $error("status %0d follows status %0d", status_o.seq, status_seq_q);

  a_done_to_free_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_i |-> !done_valid_q[done_i.hd_buf] && 32'(done_i.hd_buf) < HdBuffers)
  else $error("frame done into decision buffer %0d, which holds one", done_i.hd_buf);

  a_result_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_here |-> result.hd_buf == hd_ptr_q);

  a_pointer_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(hd_ptr_q) < HdBuffers);

  a_acc_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_bits_q <= acc_count_t'(AccWidth));

  a_acc_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sending_q |-> acc_bits_q == '0);

  a_reads_in_send :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hd_re_o |-> sending_q && rd_col_q < col_t'(head.kb));

  a_beats_in_send :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axis_tvalid_o |-> sending_q);

  a_record_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rec_level) <= RecDepth);

  a_kept_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid_o && !m_axis_tlast_o |-> m_axis_tkeep_o == '1);
`endif

endmodule
