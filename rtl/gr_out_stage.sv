// Output stage: decision read in natural order, block CRC, decoded stream and job status.
module gr_out_stage #(
  parameter gr_ctc_pkg::gr_ctc_cfg_t CFG          = gr_ctc_pkg::GR_CFG_UNIT,
  parameter type                     job_t        = gr_ctc_pkg::job_t,
  parameter type                     out_job_t    = gr_ctc_pkg::out_job_t,
  parameter type                     dec_rd_req_t = gr_ctc_pkg::dec_rd_req_t,
  parameter type                     dec_rd_rsp_t = gr_ctc_pkg::dec_rd_rsp_t,
  parameter type                     status_t     = gr_ctc_pkg::status_t
) (
  input  logic                                               clk_i,
  input  logic                                               rst_ni,
  // jobs from the decoder core
  input  logic                                               out_valid_i,
  output logic                                               out_ready_o,
  input  out_job_t                                           out_i,
  // decision memory
  output logic                                               dec_rd_valid_o,
  output dec_rd_req_t                                        dec_rd_req_o,
  input  dec_rd_rsp_t                                        dec_rd_rsp_i,
  output logic                                               dec_release_o,
  output logic                                               dec_release_buf_o,
  // decoded stream
  output logic                                               m_axis_tvalid_o,
  input  logic                                               m_axis_tready_i,
  output logic             [  gr_ctc_pkg::AxisDataWidth-1:0] m_axis_tdata_o,
  output logic             [gr_ctc_pkg::AxisDataWidth/8-1:0] m_axis_tkeep_o,
  output gr_ctc_pkg::tag_t                                   m_axis_tuser_o,
  output logic                                               m_axis_tlast_o,
  // copy of the decoded beats for re-encoding
  output logic                                               enc_job_valid_o,
  input  logic                                               enc_job_ready_i,
  output job_t                                               enc_job_o,
  output logic                                               enc_bits_valid_o,
  input  logic                                               enc_bits_ready_i,
  output logic             [  gr_ctc_pkg::AxisDataWidth-1:0] enc_bits_data_o,
  output logic             [gr_ctc_pkg::AxisDataWidth/8-1:0] enc_bits_keep_o,
  output logic                                               enc_bits_last_o,
  // status words
  output logic                                               status_valid_o,
  input  logic                                               status_ready_i,
  output status_t                                            status_o,
  output logic                                               busy_o
);

  import gr_ctc_pkg::*;

  localparam int unsigned CouplesPerRead = 8;
  localparam int unsigned ChunkBits = 2 * CouplesPerRead;
  localparam int unsigned BeatBytes = AxisDataWidth / 8;
  localparam int unsigned AccBytes = BeatBytes + 1;  // a beat plus one carried byte
  localparam int unsigned AccByteWidth = $clog2(AccBytes + 1);
  localparam int unsigned ChunkDepth = 4;
  localparam int unsigned CreditWidth = $clog2(ChunkDepth + 1);
  localparam int unsigned CrcCountWidth = $clog2(ChunkBits + 1);

  typedef logic [AccByteWidth-1:0] acc_bytes_t;
  typedef logic [CreditWidth-1:0] credit_t;

  typedef enum logic [1:0] {
    OutIdle,
    OutSend,
    OutStatus
  } out_state_e;

  typedef struct packed {
    logic                 last;  // final chunk of the job
    logic                 half;  // four couples only
    logic [ChunkBits-1:0] bits;
  } chunk_t;

  out_state_e state_q;
  out_job_t job_q;

  // JOB INTAKE

  logic take;
  logic beat_done;
  logic status_done;

  assign out_ready_o = state_q == OutIdle;
  assign take        = out_valid_i && out_ready_o;
  assign status_done = status_valid_o && status_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= OutIdle;
      job_q   <= '0;
    end else begin
      unique case (state_q)
        OutIdle: begin
          if (take) begin
            job_q   <= out_i;
            state_q <= out_i.job.empty ? OutStatus : OutSend;
          end
        end
        OutSend:   if (beat_done) state_q <= OutStatus;
        OutStatus: if (status_done) state_q <= OutIdle;
        default:   state_q <= OutIdle;
      endcase
    end
  end

  assign busy_o = state_q != OutIdle;

  // READ REQUESTS

  logic                               reading_q;
  bank_t                              rd_bank_q;
  couple_t                            rd_offset_q;
  len_t                               bank_len;
  len_t                               rest;
  logic                               rd_half;
  logic                               rd_bank_end;
  logic                               rd_last;
  logic                               issue;
  credit_t                            inflight_q;
  logic    [$clog2(ChunkDepth+1)-1:0] chunk_level;

  logic    [        DecRdLatency-1:0] pipe_valid_q;
  logic    [        DecRdLatency-1:0] pipe_half_q;
  logic    [        DecRdLatency-1:0] pipe_last_q;
  logic                               rsp_valid;

  assign bank_len = (win_count_t'(rd_bank_q) + 1'b1 == job_q.job.win_eff) ? job_q.job.last_len
                                                                            : job_q.job.win_len;
  assign rest = bank_len - len_t'(rd_offset_q);
  assign rd_half = rest < len_t'(CouplesPerRead);
  assign rd_bank_end = rest <= len_t'(CouplesPerRead);
  assign rd_last = rd_bank_end && win_count_t'(rd_bank_q) + 1'b1 == job_q.job.win_eff;

  // Reads stop while the chunk FIFO could not take every response still in flight.
  assign issue = reading_q && credit_t'(inflight_q + credit_t'(chunk_level)) < credit_t'(ChunkDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q   <= 1'b0;
      rd_bank_q   <= '0;
      rd_offset_q <= '0;
    end else if (take && !out_i.job.empty) begin
      reading_q   <= 1'b1;
      rd_bank_q   <= '0;
      rd_offset_q <= '0;
    end else if (issue) begin
      if (rd_bank_end) begin
        rd_bank_q   <= rd_bank_q + 1'b1;
        rd_offset_q <= '0;
      end else begin
        rd_offset_q <= rd_offset_q + couple_t'(CouplesPerRead);
      end
      if (rd_last) reading_q <= 1'b0;
    end
  end

  assign dec_rd_valid_o = issue;
  always_comb begin
    dec_rd_req_o         = '0;
    dec_rd_req_o.buf_sel = job_q.dec_buf;
    dec_rd_req_o.bank    = rd_bank_q;
    dec_rd_req_o.offset  = rd_offset_q;
  end

  // RESPONSE PIPELINE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
      pipe_half_q  <= '0;
      pipe_last_q  <= '0;
      inflight_q   <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[DecRdLatency-2:0], issue};
      pipe_half_q  <= {pipe_half_q[DecRdLatency-2:0], rd_half};
      pipe_last_q  <= {pipe_last_q[DecRdLatency-2:0], rd_last};
      inflight_q   <= inflight_q + credit_t'(issue) - credit_t'(rsp_valid);
    end
  end

  assign rsp_valid         = pipe_valid_q[DecRdLatency-1];
  assign dec_release_o     = rsp_valid && pipe_last_q[DecRdLatency-1];
  assign dec_release_buf_o = job_q.dec_buf;

  // CHUNK FIFO

  chunk_t chunk_in;
  chunk_t chunk;
  logic   chunk_valid;
  logic   chunk_pop;
  logic   chunk_push_ready;

  always_comb begin
    chunk_in.last = pipe_last_q[DecRdLatency-1];
    chunk_in.half = pipe_half_q[DecRdLatency-1];
    chunk_in.bits = dec_rd_rsp_i.bits;
    if (chunk_in.half) chunk_in.bits[ChunkBits-1:ChunkBits/2] = '0;
  end

  gr_fifo #(
    .data_t(chunk_t),
    .DEPTH (ChunkDepth)
  ) u_chunk_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(rsp_valid),
    .push_ready_o(chunk_push_ready),
    .push_data_i (chunk_in),
    .pop_valid_o (chunk_valid),
    .pop_ready_i (chunk_pop),
    .pop_data_o  (chunk),
    .level_o     (chunk_level)
  );

  // PACKING

  logic       [8*AccBytes-1:0] acc_q;
  acc_bytes_t                  acc_bytes_q;
  logic                        acc_last_q;
  logic                        beat_dec_q;  // beat not yet taken by the decoded stream
  logic                        beat_enc_q;  // beat not yet taken by the encoder
  logic                        dec_take;
  logic                        enc_take;
  logic                        beat_free;
  logic                        move;
  logic                        acc_ready;
  logic       [8*AccBytes-1:0] acc_kept;
  acc_bytes_t                  kept_bytes;
  logic                        kept_last;

  assign acc_ready = acc_bytes_q >= acc_bytes_t'(BeatBytes) || (acc_last_q && acc_bytes_q != '0);
  assign dec_take = m_axis_tvalid_o && m_axis_tready_i;
  assign enc_take = enc_bits_valid_o && enc_bits_ready_i;
  assign beat_free = (!beat_dec_q || dec_take) && (!beat_enc_q || enc_take);
  assign move = acc_ready && beat_free;
  assign beat_done = (beat_dec_q || beat_enc_q) && beat_free && m_axis_tlast_o;

  always_comb begin
    acc_kept   = acc_q;
    kept_bytes = acc_bytes_q;
    kept_last  = acc_last_q;
    if (move) begin
      acc_kept = acc_q >> AxisDataWidth;
      if (acc_bytes_q > acc_bytes_t'(BeatBytes)) begin
        kept_bytes = acc_bytes_q - acc_bytes_t'(BeatBytes);
      end else begin
        kept_bytes = '0;
        kept_last  = 1'b0;
      end
    end
  end

  assign chunk_pop = chunk_valid && !kept_last && kept_bytes < acc_bytes_t'(BeatBytes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q       <= '0;
      acc_bytes_q <= '0;
      acc_last_q  <= 1'b0;
    end else begin
      acc_q       <= acc_kept;
      acc_bytes_q <= kept_bytes;
      acc_last_q  <= kept_last;
      if (chunk_pop) begin
        acc_q <= acc_kept | ((8 * AccBytes)'(chunk.bits) << (8 * kept_bytes));
        acc_bytes_q <= kept_bytes + (chunk.half ? acc_bytes_t'(1) : acc_bytes_t'(2));
        acc_last_q <= chunk.last;
      end
    end
  end

  // BEAT REGISTER

  // Each beat goes to the decoded stream and, for a job that re-encodes, to the encoder, and the
  // register is refilled once both have taken it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_dec_q     <= 1'b0;
      beat_enc_q     <= 1'b0;
      m_axis_tdata_o <= '0;
      m_axis_tkeep_o <= '0;
      m_axis_tlast_o <= 1'b0;
    end else if (move) begin
      beat_dec_q <= 1'b1;
      beat_enc_q <= job_q.job.ctx.reencode;
      m_axis_tdata_o <= acc_q[AxisDataWidth-1:0];
      m_axis_tlast_o <= acc_last_q && acc_bytes_q <= acc_bytes_t'(BeatBytes);
      m_axis_tkeep_o <= (acc_bytes_q >= acc_bytes_t'(BeatBytes)) ? '1 :
          BeatBytes'((1 << acc_bytes_q) - 1);
    end else begin
      if (dec_take) beat_dec_q <= 1'b0;
      if (enc_take) beat_enc_q <= 1'b0;
    end
  end

  assign m_axis_tvalid_o = beat_dec_q;
  assign m_axis_tuser_o  = job_q.job.ctx.tag;

  // ENCODER HANDOFF

  logic enc_job_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_job_pending_q <= 1'b0;
    end else if (take) begin
      enc_job_pending_q <= !out_i.job.empty && out_i.job.ctx.reencode;
    end else if (enc_job_valid_o && enc_job_ready_i) begin
      enc_job_pending_q <= 1'b0;
    end
  end

  assign enc_job_valid_o  = enc_job_pending_q;
  assign enc_job_o        = job_q.job;
  assign enc_bits_valid_o = beat_enc_q && !enc_job_pending_q;
  assign enc_bits_data_o  = m_axis_tdata_o;
  assign enc_bits_keep_o  = m_axis_tkeep_o;
  assign enc_bits_last_o  = m_axis_tlast_o;

  // BLOCK CRC

  logic                crc_zero;
  logic [CrcWidth-1:0] unused_crc;

  gr_crc #(
    .DATA_WIDTH(ChunkBits)
  ) u_crc (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .init_i (take),
    .mode_i (take ? out_i.job.ctx.crc_mode : job_q.job.ctx.crc_mode),
    .valid_i(chunk_pop),
    .data_i (chunk.bits),
    .count_i(chunk.half ? CrcCountWidth'(ChunkBits / 2) : CrcCountWidth'(ChunkBits)),
    .crc_o  (unused_crc),
    .zero_o (crc_zero)
  );

  // STATUS WORD

  always_comb begin
    status_o = '0;
    status_o.tag = job_q.job.ctx.tag;
    status_o.seq = job_q.job.seq;
    status_o.halves = job_q.halves;
    status_o.crc_pass      = !job_q.job.empty && crc_zero
                             && (job_q.job.ctx.crc_mode == CRC_16 || job_q.job.ctx.crc_mode == CRC_32);
    status_o.early_stop = job_q.early_stop;
    status_o.config_error = job_q.job.flags.config_error;
    status_o.input_short = job_q.job.flags.input_short;
    status_o.input_long = job_q.job.flags.input_long;
    status_o.aborted = job_q.job.flags.aborted;
    status_o.input_missing = job_q.job.flags.input_missing;
    status_o.read_error = job_q.job.flags.read_error;
    status_o.write_error = job_q.job.flags.write_error;
  end

  assign status_valid_o = state_q == OutStatus;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_stream_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable(
      {m_axis_tdata_o, m_axis_tkeep_o, m_axis_tuser_o, m_axis_tlast_o}
  ));

  a_enc_bits_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enc_bits_valid_o && !enc_bits_ready_i |=> enc_bits_valid_o && $stable(
      {enc_bits_data_o, enc_bits_keep_o, enc_bits_last_o}
  ));

  a_enc_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enc_job_valid_o && !enc_job_ready_i |=> enc_job_valid_o && $stable(
      enc_job_o
  ));

  a_enc_only_reencode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enc_job_valid_o || enc_bits_valid_o |-> job_q.job.ctx.reencode && !job_q.job.empty);

  a_status_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_valid_o && !status_ready_i |=> status_valid_o && $stable(
      status_o
  ));

  a_chunk_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid |-> chunk_push_ready)
  else $error("decision response with no room in the chunk FIFO");

  a_read_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue |-> rd_offset_q[2:0] == '0 && (rest == len_t'(4) || rest >= len_t'(CouplesPerRead)));

  a_acc_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_bytes_q <= acc_bytes_t'(AccBytes));

  a_reads_in_send :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> state_q == OutSend);

  a_core_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_i && !out_ready_o |=> out_valid_i);

  a_bank_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> int'(rd_bank_q) < CFG.windows);
`endif

endmodule
