// Half-iteration sequencing, barrier, stop test and buffer ownership of the decoder core.
module gr_iter_ctrl
  import gr_ctc_pkg::*;
#(
  parameter  gr_ctc_cfg_t CFG       = GR_CFG_UNIT,
  parameter  type         job_t     = gr_ctc_pkg::job_t,
  parameter  type         out_job_t = gr_ctc_pkg::out_job_t,
  parameter  type         win_cmd_t = gr_ctc_pkg::win_cmd_t,
  parameter  type         win_rsp_t = gr_ctc_pkg::win_rsp_t,
  localparam int unsigned Windows   = CFG.windows
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    abort_i,
  // job from the loader
  input  logic                    job_valid_i,
  output logic                    job_ready_o,
  input  job_t                    job_i,
  output job_t                    job_o,                       // record of the job in decode
  output half_t                   half_o,
  output logic                    busy_o,
  // windows
  output logic                    win_start_o      [Windows],
  output win_cmd_t                win_cmd_o        [Windows],
  output logic                    win_abort_o,
  input  logic                    win_done_i       [Windows],
  input  win_rsp_t                win_rsp_i        [Windows],
  output logic                    bnd_load_o,
  output logic                    bnd_dec_o,
  // extrinsic and decision memory
  input  logic                    ext_idle_i,
  output logic                    ext_flush_o,
  output logic                    dec_buf_o,
  // CRC fold
  output logic                    crc_start_o,
  input  logic                    crc_valid_i,
  input  logic     [CrcWidth-1:0] crc_remainder_i,
  // buffers
  output logic                    in_release_o,
  output logic                    in_release_buf_o,
  input  logic                    dec_release_i,
  input  logic                    dec_release_buf_i,
  // output stage
  output logic                    out_valid_o,
  input  logic                    out_ready_i,
  output out_job_t                out_o
);

  localparam int unsigned Buffers = 2;

  typedef enum logic [2:0] {
    StIdle,
    StBuffer,
    StStart,
    StRun,
    StBoundary,
    StTest,
    StFinish
  } state_e;

  state_e                 state_q;
  state_e                 state_d;
  job_t                   job_q;
  half_t                  half_q;
  half_t                  halves_q;
  logic                   early_stop_q;
  logic                   dec_buf_q;
  logic     [Buffers-1:0] dec_busy_q;
  logic                   in_release_q;
  logic                   in_release_buf_q;
  logic                   out_valid_q;
  out_job_t               out_q;

  logic     [Windows-1:0] active;
  logic     [Windows-1:0] done;
  logic     [Windows-1:0] mismatch;
  logic                   barrier;
  logic                   decoding;
  logic                   job_take;
  logic                   abort_job;
  logic                   buffer_free;
  logic                   buffer_pick;
  logic                   stop_test;
  logic                   crc_selected;
  logic                   last_half;
  logic                   test_pass;
  logic                   finish_natural;
  logic                   finish_early;
  logic                   next_half;
  logic                   out_load;
  half_t                  half_last;

  // JOB STATUS

  always_comb begin
    for (int unsigned w = 0; w < Windows; w++) begin
      active[w]   = w < 32'(job_q.win_eff);
      done[w]     = win_done_i[w] || !active[w];
      mismatch[w] = win_rsp_i[w].mismatch && active[w];
    end
  end

  assign decoding = state_q inside {StBuffer, StStart, StRun, StBoundary, StTest};
  assign barrier = done == '1 && ext_idle_i;
  assign half_last = half_t'({job_q.ctx.iterations, 1'b0}) - 1'b1;
  assign last_half = half_q == half_last;
  assign crc_selected = job_q.ctx.crc_mode != CRC_NONE;
  assign stop_test = job_q.ctx.early_stop && !half_q[0] && half_q >= half_t'(2);
  assign test_pass = mismatch == '0 && (!crc_selected || crc_remainder_i == '0);

  // A job still being decoded is dropped, one already finished goes on to the output stage.
  assign abort_job = abort_i && decoding;
  assign job_ready_o = state_q == StIdle && !abort_i;
  assign job_take = job_valid_i && job_ready_o;

  // Take the lower free buffer, so that a lone job always uses buffer 0.
  assign buffer_free = dec_busy_q != '1;
  assign buffer_pick = dec_busy_q[0];

  // HALF SEQUENCE

  always_comb begin
    state_d        = state_q;
    finish_natural = 1'b0;
    finish_early   = 1'b0;
    next_half      = 1'b0;
    crc_start_o    = 1'b0;

    unique case (state_q)
      StIdle: begin
        if (job_take) state_d = job_i.empty ? StFinish : StBuffer;
      end
      StBuffer: begin
        if (buffer_free && ext_idle_i) state_d = StStart;
      end
      StStart: begin
        state_d = StRun;
      end
      StRun: begin
        if (barrier) state_d = StBoundary;
      end
      StBoundary: begin
        if (stop_test && crc_selected) begin
          crc_start_o = 1'b1;
          state_d     = StTest;
        end else if (stop_test && test_pass) begin
          finish_early = 1'b1;
        end else if (last_half) begin
          finish_natural = 1'b1;
        end else begin
          next_half = 1'b1;
        end
      end
      StTest: begin
        if (crc_valid_i) begin
          finish_early = test_pass;
          next_half    = !test_pass;
        end
      end
      StFinish: begin
        if (out_load) state_d = StIdle;
      end
      default: state_d = StIdle;
    endcase

    if (finish_natural || finish_early) state_d = StFinish;
    if (next_half) state_d = StStart;
    if (abort_job) state_d = StFinish;
  end

  // An aborted job keeps its record until its last accepted writes have drained, because the
  // extrinsic memory checks them against the job's window count.
  assign out_load = state_q == StFinish && (!out_valid_q || out_ready_i) && ext_idle_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      job_q        <= '0;
      half_q       <= '0;
      halves_q     <= '0;
      early_stop_q <= 1'b0;
      dec_buf_q    <= 1'b0;
    end else begin
      state_q <= state_d;

      if (job_take) begin
        job_q        <= job_i;
        halves_q     <= '0;
        early_stop_q <= 1'b0;
      end

      if (state_q == StBuffer && state_d == StStart) begin
        dec_buf_q <= buffer_pick;
        half_q    <= '0;
      end

      if (next_half) half_q <= half_q + 1'b1;

      if (finish_natural || finish_early) begin
        halves_q     <= half_q + 1'b1;
        early_stop_q <= finish_early;
      end

      if (abort_job) begin
        job_q.empty         <= 1'b1;
        job_q.flags.aborted <= 1'b1;
        halves_q            <= '0;
        early_stop_q        <= 1'b0;
      end
    end
  end

  // BUFFERS

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_busy_q       <= '0;
      in_release_q     <= 1'b0;
      in_release_buf_q <= 1'b0;
    end else begin
      if (dec_release_i) dec_busy_q[dec_release_buf_i] <= 1'b0;
      if (state_q == StBuffer && state_d == StStart) dec_busy_q[buffer_pick] <= 1'b1;
      if (abort_job && state_q != StBuffer) dec_busy_q[dec_buf_q] <= 1'b0;

      in_release_q     <= finish_natural || finish_early || abort_job;
      in_release_buf_q <= job_q.in_buf;
    end
  end

  assign in_release_o = in_release_q;
  assign in_release_buf_o = in_release_buf_q;

  // OUTPUT HANDOFF

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else if (out_load) begin
      out_valid_q      <= 1'b1;
      out_q.job        <= job_q;
      out_q.dec_buf    <= dec_buf_q;
      out_q.halves     <= halves_q;
      out_q.early_stop <= early_stop_q;
    end else if (out_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;

  // WINDOW COMMANDS

  for (genvar w = 0; w < Windows; w++) begin : g_window
    logic last_window;
    assign last_window = 32'(w) + 1 == 32'(job_q.win_eff);

    always_comb begin
      win_cmd_o[w]               = '0;
      win_cmd_o[w].interleaved   = half_q[0];
      win_cmd_o[w].first_half    = half_q == '0;
      win_cmd_o[w].first_iter    = half_q < half_t'(2);
      win_cmd_o[w].log_map       = job_q.ctx.log_map;
      win_cmd_o[w].scale         = job_q.ctx.scale;
      win_cmd_o[w].crc_mode      = job_q.ctx.crc_mode;
      win_cmd_o[w].crc_init_ones = w == 0;
      win_cmd_o[w].win_len       = last_window ? job_q.last_len : job_q.win_len;
      win_cmd_o[w].first_sub     = last_window ? job_q.first_last : job_q.first_sub;
    end

    assign win_start_o[w] = state_q == StStart && active[w];
  end

  assign win_abort_o = abort_job;
  assign ext_flush_o = abort_job;
  assign bnd_load_o = state_q == StBoundary;
  assign bnd_dec_o = half_q[0];
  assign dec_buf_o = dec_buf_q;
  assign job_o = job_q;
  assign half_o = half_q;
  assign busy_o = decoding;

  // ASSERTIONS

`ifndef SYNTHESIS
  typedef logic [7:0] cycle_t;

  cycle_t   resolve_q;  // cycles since the barrier, while the next start waits
  logic     job_hold_q;  // job refused last cycle
  job_t     job_last_q;
  logic     out_hold_q;
  out_job_t out_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resolve_q  <= '0;
      job_hold_q <= 1'b0;
      out_hold_q <= 1'b0;
    end else begin
      resolve_q  <= (state_q inside {StBoundary, StTest}) ? resolve_q + 1'b1 : '0;
      job_hold_q <= job_valid_i && !job_ready_o && !abort_i;
      out_hold_q <= out_valid_o && !out_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    job_last_q <= job_i;
    out_last_q <= out_o;
  end

  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
      job_hold_q |-> job_valid_i && job_i == job_last_q);

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_hold_q |-> out_valid_o && out_o == out_last_q);

  a_release_held_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_release_i |-> dec_busy_q[dec_release_buf_i]);

  a_buffer_held_in_decode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {StStart, StRun, StBoundary, StTest} |-> dec_busy_q[dec_buf_q]);

  a_release_not_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_release_i && state_q inside {StStart, StRun, StBoundary, StTest}
      |-> dec_release_buf_i != dec_buf_q);

  a_half_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {StStart, StRun, StBoundary, StTest} |-> half_q <= half_last);

  a_windows_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decoding |-> job_q.win_eff >= win_count_t'(1) && 32'(job_q.win_eff) <= Windows);

  // The barrier must not see the done of the previous half.
  a_done_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
      state_q == StStart |=> done == ~active);

  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == StStart |-> ext_idle_i);

  a_stop_test_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {StBoundary, StTest} |-> 32'(resolve_q) + 1 < 32'(job_q.win_eff) + 4);

  // A fold over several windows takes more than a cycle, so a result right after its start
  // would be stale.
  a_crc_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      crc_start_o && job_q.win_eff > win_count_t'(1) |=> !crc_valid_i);
`endif

endmodule
