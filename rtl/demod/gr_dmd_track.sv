// Tracking demodulator: one symbol of one carrier a visit, carrier state in RAM.
module gr_dmd_track #(
  parameter gr_dmd_pkg::gr_dmd_cfg_t CFG           = gr_dmd_pkg::GR_DMD_CFG,
  parameter type                     trk_start_t   = gr_dmd_pkg::trk_start_t,
  parameter type                     trk_abort_t   = gr_dmd_pkg::trk_abort_t,
  parameter type                     written_t     = gr_dmd_pkg::written_t,
  parameter type                     ring_rd_req_t = gr_dmd_pkg::ring_rd_req_t,
  parameter type                     ring_word_t   = gr_dmd_pkg::ring_word_t,
  parameter type                     symbol_t      = gr_dmd_pkg::symbol_t
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  gr_dmd_pkg::settings_t settings_i,
  // bursts from the plan
  input  logic                  start_valid_i,
  output logic                  start_ready_o,
  input  trk_start_t            start_i,
  input  logic                  abort_valid_i,
  input  trk_abort_t            abort_i,
  // ring buffer
  input  logic                  written_valid_i,
  input  written_t              written_i,
  output logic                  rd_valid_o,
  output ring_rd_req_t          rd_o,
  input  ring_word_t            rd_data_i,
  // symbols to the demapper
  output logic                  sym_valid_o,
  input  logic                  sym_ready_i,
  output symbol_t               sym_o
);

  import gr_dmd_pkg::*;

  localparam int unsigned Carriers = CFG.carriers;
  localparam int unsigned WordWidth = CFG.counter_width - 1;
  localparam int unsigned MuWidth = 24;
  localparam int unsigned IntWidth = 16;
  localparam int unsigned PointWidth = 16;
  localparam int unsigned TrigWidth = 14;
  localparam int unsigned PhaseBits = 24;
  localparam int unsigned CountWidth = 14;  // symbols of a burst, preamble and data
  localparam int unsigned HistorySamples = 6;  // the last three ring words read
  localparam int unsigned WindowSize = 5;
  localparam int unsigned Stages = 8;  // pick to the last write-back
  localparam int unsigned PushStage = 7;
  localparam int unsigned QueueDepth = PushStage + 3;
  localparam int unsigned QueueLevelWidth = $clog2(QueueDepth + 1);
  localparam int unsigned InFlightWidth = $clog2(PushStage + 1);
  localparam int unsigned RamAddrWidth = (Carriers > 1) ? $clog2(Carriers) : 1;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic signed [TrigWidth-1:0] trig_t;
  typedef logic [WordWidth-1:0] word_t;

  typedef struct packed {
    logic signed [PointWidth-1:0] q;
    logic signed [PointWidth-1:0] i;
  } point_iq_t;

  // Carrier state in RAM, one word a carrier in each of three RAMs
  typedef struct packed {
    logic [MuWidth-1:0]         mu;
    logic signed [IntWidth-1:0] integrator;
    count_t                     count;       // symbol number k
    count_t                     last;        // P + D - 1
  } timing_ctx_t;

  typedef struct packed {
    iq_t [HistorySamples-1:0] samples;   // oldest in element 0
    point_iq_t                previous;
  } history_ctx_t;

  typedef struct packed {
    logic [GainWidth-1:0]        gain;
    logic [PhaseBits-1:0]        phase;
    logic signed [PhaseBits-1:0] freq;
    modulation_e                 modulation;
    scale_t                      llr_scale;
    tag_t                        tag;
    logic [PreambleSelWidth-1:0] preamble;
    segments_t                   segments;
  } carrier_ctx_t;

  // Visit in the pipeline
  typedef struct packed {
    logic              valid;
    logic              start;
    logic              fill;
    logic              symbol;
    logic              finish;   // ends the burst early
    carrier_t          carrier;
    logic              read;
    logic signed [2:0] depth;
    result_e           result;
  } visit_t;

  // SCHEDULER

  logic              start_take;
  logic              pick_valid;
  carrier_t          pick_carrier;
  logic              pick_fill;
  logic              pick_symbol;
  logic              pick_end;
  logic              pick_read;
  logic signed [2:0] pick_depth;
  word_t             pick_word;
  result_e           pick_result;
  logic              credit;
  logic              last_valid;
  logic              depth_valid;
  logic signed [2:0] depth_next;

  visit_t            visit_q      [1:Stages];

  gr_dmd_track_sched #(
    .CFG(CFG)
  ) u_sched (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .start_valid_i    (start_valid_i),
    .start_carrier_i  (start_i.carrier),
    .start_position_i (start_i.position),
    .start_take_o     (start_take),
    .abort_valid_i    (abort_valid_i),
    .abort_carrier_i  (abort_i.carrier),
    .abort_result_i   (abort_i.result),
    .written_valid_i  (written_valid_i),
    .written_carrier_i(written_i.carrier),
    .written_word_i   (written_i.word),
    .credit_i         (credit),
    .pick_valid_o     (pick_valid),
    .pick_carrier_o   (pick_carrier),
    .pick_fill_o      (pick_fill),
    .pick_symbol_o    (pick_symbol),
    .pick_end_o       (pick_end),
    .pick_read_o      (pick_read),
    .pick_depth_o     (pick_depth),
    .pick_word_o      (pick_word),
    .pick_result_o    (pick_result),
    .last_valid_i     (last_valid),
    .last_carrier_i   (visit_q[1].carrier),
    .depth_valid_i    (depth_valid),
    .depth_carrier_i  (visit_q[PushStage].carrier),
    .depth_i          (depth_next)
  );

  assign start_ready_o = start_take;

  // VISIT PIPELINE

  visit_t visit_pick;
  word_t  word_q;

  always_comb begin
    visit_pick = '0;
    visit_pick.valid = pick_valid || start_take;
    visit_pick.start = start_take;
    visit_pick.fill = pick_fill;
    visit_pick.symbol = pick_symbol;
    visit_pick.finish = pick_end;
    visit_pick.carrier = start_take ? start_i.carrier : pick_carrier;
    visit_pick.read = pick_read;
    visit_pick.depth = pick_depth;
    visit_pick.result = pick_result;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 1; stage <= Stages; stage++) visit_q[stage] <= '0;
    end else begin
      visit_q[1] <= visit_pick;
      for (int unsigned stage = 2; stage <= Stages; stage++) visit_q[stage] <= visit_q[stage-1];
    end
  end

  always_ff @(posedge clk_i) begin
    word_q <= pick_word;
  end

  logic unused_word;

  // The ring address is the word index modulo the ring's words.
  assign unused_word = ^word_q[WordWidth-1:8];

  // START REGISTER

  // Held for the eight cycles to the start's last write, as starts are eight cycles apart.
  trk_start_t start_q;

  always_ff @(posedge clk_i) begin
    if (start_take) start_q <= start_i;
  end

  logic unused_start;

  // The scheduler takes the start's carrier and position when the start is taken.
  assign unused_start = ^{start_q.carrier, start_q.position};

  // TIMING CONTEXT

  timing_ctx_t timing_rdata;
  timing_ctx_t timing_wdata;
  logic        timing_we;
  timing_ctx_t timing_q     [2:PushStage];

  gr_ram_2p #(
    .DEPTH(Carriers),
    .WIDTH($bits(timing_ctx_t))
  ) u_timing_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (timing_we),
    .waddr_i(visit_q[PushStage].carrier[RamAddrWidth-1:0]),
    .wdata_i(timing_wdata),
    .wmask_i('1),
    .re_i   (visit_pick.valid),
    .raddr_i(visit_pick.carrier[RamAddrWidth-1:0]),
    .rdata_o(timing_rdata)
  );

  always_ff @(posedge clk_i) begin
    timing_q[2] <= timing_rdata;
    for (int unsigned stage = 3; stage <= PushStage; stage++) timing_q[stage] <= timing_q[stage-1];
  end

  assign last_valid = visit_q[1].valid && visit_q[1].symbol &&
      timing_rdata.count == timing_rdata.last;

  // RING READ

  assign rd_valid_o = visit_q[1].valid && visit_q[1].read;
  assign rd_o = '{carrier: visit_q[1].carrier, addr: word_q[7:0]};

  // CARRIER CONTEXT

  carrier_ctx_t       carrier_rdata;
  carrier_ctx_t       carrier_wdata;
  carrier_ctx_t       carrier_wmask;
  logic               carrier_we;
  carrier_ctx_t       carrier_q     [   3:Stages];
  logic               data_symbol_q [3:PushStage];  // k >= P
  logic         [1:0] known_signs_q [3:PushStage];

  gr_ram_2p #(
    .DEPTH(Carriers),
    .WIDTH($bits(carrier_ctx_t))
  ) u_carrier_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (carrier_we),
    .waddr_i(visit_q[Stages].carrier[RamAddrWidth-1:0]),
    .wdata_i(carrier_wdata),
    .wmask_i(carrier_wmask),
    .re_i   (visit_q[1].valid),
    .raddr_i(visit_q[1].carrier[RamAddrWidth-1:0]),
    .rdata_o(carrier_rdata)
  );

  always_ff @(posedge clk_i) begin
    carrier_q[3] <= carrier_rdata;
    data_symbol_q[3] <= timing_q[2].count >= count_t'({carrier_rdata.segments, 3'b000});
    known_signs_q[3] <= settings_i.preamble_symbols[carrier_rdata.preamble][timing_q[2].count[5:0]];
    for (int unsigned stage = 4; stage <= Stages; stage++) carrier_q[stage] <= carrier_q[stage-1];
    for (int unsigned stage = 4; stage <= PushStage; stage++) begin
      data_symbol_q[stage] <= data_symbol_q[stage-1];
      known_signs_q[stage] <= known_signs_q[stage-1];
    end
  end

  // HISTORY CONTEXT

  history_ctx_t history_rdata;
  history_ctx_t history_wdata;
  logic         history_we;
  iq_t          samples_next  [HistorySamples];
  iq_t          window        [    WindowSize];
  iq_t          samples_q     [           4:5] [HistorySamples];
  point_iq_t    previous_q    [           4:5];
  logic         offset;

  gr_ram_2p #(
    .DEPTH(Carriers),
    .WIDTH($bits(history_ctx_t))
  ) u_history_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (history_we),
    .waddr_i(visit_q[5].carrier[RamAddrWidth-1:0]),
    .wdata_i(history_wdata),
    .wmask_i('1),
    .re_i   (visit_q[2].valid),
    .raddr_i(visit_q[2].carrier[RamAddrWidth-1:0]),
    .rdata_o(history_rdata)
  );

  // A read shifts the new word in. The symbol then sits at history element 3 (offset 1) or 2.
  always_comb begin
    for (int unsigned index = 0; index < HistorySamples; index++) begin
      samples_next[index] = history_rdata.samples[index];
    end
    if (visit_q[3].read) begin
      for (int unsigned index = 0; index < HistorySamples - 2; index++) begin
        samples_next[index] = history_rdata.samples[index+2];
      end
      samples_next[HistorySamples-2] = rd_data_i.even;
      samples_next[HistorySamples-1] = rd_data_i.odd;
    end
  end

  assign offset = (4'(visit_q[3].depth) + (visit_q[3].read ? 4'd2 : 4'd0)) != 4'd4;

  always_comb begin
    for (int unsigned index = 0; index < WindowSize; index++) begin
      window[index] = offset ? samples_next[index+1] : samples_next[index];
    end
  end

  always_ff @(posedge clk_i) begin
    samples_q[4]  <= samples_next;
    samples_q[5]  <= samples_q[4];
    previous_q[4] <= history_rdata.previous;
    previous_q[5] <= previous_q[4];
  end

  // INTERPOLATION

  point_iq_t symbol_point;
  point_iq_t mid_point;

  gr_dmd_track_interp u_interp (
    .clk_i     (clk_i),
    .mu_i      (timing_rdata.mu),
    .gain_i    (carrier_rdata.gain),
    .window_i  (window),
    .symbol_i_o(symbol_point.i),
    .symbol_q_o(symbol_point.q),
    .mid_i_o   (mid_point.i),
    .mid_q_o   (mid_point.q)
  );

  always_comb begin
    history_wdata = '0;
    if (!visit_q[5].start) begin
      for (int unsigned index = 0; index < HistorySamples; index++) begin
        history_wdata.samples[index] = samples_q[5][index];
      end
      history_wdata.previous = visit_q[5].symbol ? symbol_point : previous_q[5];
    end
  end

  assign history_we = visit_q[5].valid && !visit_q[5].finish;

  // NCO

  trig_t cosine_q[3:5];
  trig_t sine_q  [3:5];

  gr_dmd_track_nco u_nco (
    .clk_i   (clk_i),
    .phase_i (carrier_rdata.phase),
    .cosine_o(cosine_q[3]),
    .sine_o  (sine_q[3])
  );

  always_ff @(posedge clk_i) begin
    for (int unsigned stage = 4; stage <= 5; stage++) begin
      cosine_q[stage] <= cosine_q[stage-1];
      sine_q[stage]   <= sine_q[stage-1];
    end
  end

  // TIMING LOOP

  logic        [ MuWidth-1:0] mu_next;
  logic signed [IntWidth-1:0] integrator_next;
  logic signed [         1:0] carry;

  gr_dmd_track_timing u_timing (
    .clk_i       (clk_i),
    .symbol_i_i  (symbol_point.i),
    .symbol_q_i  (symbol_point.q),
    .mid_i_i     (mid_point.i),
    .mid_q_i     (mid_point.q),
    .previous_i_i(previous_q[5].i),
    .previous_q_i(previous_q[5].q),
    .first_i     (timing_q[6].count == '0),
    .kp_i        (settings_i.timing_kp),
    .ki_i        (settings_i.timing_ki),
    .mu_i        (timing_q[PushStage].mu),
    .integrator_i(timing_q[PushStage].integrator),
    .mu_o        (mu_next),
    .integrator_o(integrator_next),
    .carry_o     (carry)
  );

  always_comb begin
    timing_wdata = timing_q[PushStage];
    if (visit_q[PushStage].start) begin
      timing_wdata.mu = {start_q.fraction, 8'h00};
      timing_wdata.integrator = '0;
      timing_wdata.count = '0;
      timing_wdata.last = count_t'({start_q.segments, 3'b000}) + count_t'(start_q.data_symbols) -
          1'b1;
    end else begin
      timing_wdata.mu = mu_next;
      timing_wdata.integrator = integrator_next;
      timing_wdata.count = timing_q[PushStage].count + 1'b1;
    end
  end

  assign timing_we = visit_q[PushStage].valid &&
      (visit_q[PushStage].start || visit_q[PushStage].symbol);

  // A fill visit adds a word, a symbol visit adds its word if it read and advances by 2 + carry.
  assign depth_valid = visit_q[PushStage].valid &&
      (visit_q[PushStage].fill || visit_q[PushStage].symbol);
  assign depth_next = visit_q[PushStage].fill ? visit_q[PushStage].depth + 3'sd2 :
      visit_q[PushStage].depth + (visit_q[PushStage].read ? 3'sd2 : 3'sd0) - 3'sd2 - 3'(carry);

  // CARRIER LOOP

  symbol_iq_t                  symbol;
  logic        [PhaseBits-1:0] phase_next;
  logic signed [PhaseBits-1:0] freq_next;

  gr_dmd_track_carrier u_carrier (
    .clk_i        (clk_i),
    .point_i_i    (symbol_point.i),
    .point_q_i    (symbol_point.q),
    .cosine_i     (cosine_q[5]),
    .sine_i       (sine_q[5]),
    .soft_i       (settings_i.phase_soft),
    .symbol_o     (symbol),
    .known_i      (!data_symbol_q[PushStage]),
    .count_i      (timing_q[PushStage].count),
    .known_signs_i(known_signs_q[PushStage]),
    .modulation_i (carrier_q[PushStage].modulation),
    .limit_i      (settings_i.phase_limit),
    .kp_i         (settings_i.phase_kp),
    .ki_i         (settings_i.phase_ki),
    .phase_i      (carrier_q[Stages].phase),
    .freq_i       (carrier_q[Stages].freq),
    .phase_o      (phase_next),
    .freq_o       (freq_next)
  );

  always_comb begin
    carrier_wdata = carrier_q[Stages];
    carrier_wmask = '0;
    if (visit_q[Stages].start) begin
      carrier_wdata.gain = start_q.gain;
      carrier_wdata.phase = {start_q.phase, 8'h00};
      carrier_wdata.freq = {start_q.freq, 8'h00};
      carrier_wdata.modulation = start_q.modulation;
      carrier_wdata.llr_scale = start_q.llr_scale;
      carrier_wdata.tag = start_q.tag;
      carrier_wdata.preamble = start_q.preamble;
      carrier_wdata.segments = start_q.segments;
      carrier_wmask = '1;
    end else begin
      carrier_wdata.phase = phase_next;
      carrier_wdata.freq  = freq_next;
      carrier_wmask.phase = '1;
      carrier_wmask.freq  = '1;
    end
  end

  assign carrier_we = visit_q[Stages].valid && (visit_q[Stages].start || visit_q[Stages].symbol);

  // OUTPUT QUEUE

  logic                          push_valid;
  logic                          push_ready;
  symbol_t                       push_symbol;
  logic    [QueueLevelWidth-1:0] queue_level;
  logic    [  InFlightWidth-1:0] in_flight;

  assign push_valid = visit_q[PushStage].valid &&
      ((visit_q[PushStage].symbol && data_symbol_q[PushStage]) || visit_q[PushStage].finish);

  always_comb begin
    push_symbol = '0;
    push_symbol.carrier = visit_q[PushStage].carrier;
    push_symbol.modulation = carrier_q[PushStage].modulation;
    push_symbol.llr_scale = carrier_q[PushStage].llr_scale;
    push_symbol.tag = carrier_q[PushStage].tag;
    if (visit_q[PushStage].finish) begin
      push_symbol.kind   = SymEnd;
      push_symbol.result = visit_q[PushStage].result;
    end else begin
      push_symbol.kind = (timing_q[PushStage].count == timing_q[PushStage].last) ? SymLast : SymData;
      push_symbol.result = ResDetected;
      push_symbol.symbol = symbol;
    end
  end

  gr_fifo #(
    .data_t(symbol_t),
    .DEPTH (QueueDepth)
  ) u_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(push_valid),
    .push_ready_o(push_ready),
    .push_data_i (push_symbol),
    .pop_valid_o (sym_valid_o),
    .pop_ready_i (sym_ready_i),
    .pop_data_o  (sym_o),
    .level_o     (queue_level)
  );

  // Every visit in flight may still push, so a pick needs room for all of them and itself.
  always_comb begin
    in_flight = '0;
    for (int unsigned stage = 1; stage <= PushStage; stage++) begin
      in_flight += InFlightWidth'(visit_q[stage].valid && !visit_q[stage].start &&
                                 !visit_q[stage].fill);
    end
  end

  assign credit = 32'(queue_level) + 32'(in_flight) < QueueDepth;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid |-> push_ready);

  a_start_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_i && !start_ready_o |=> start_valid_i && $stable(
      start_i
  ));

  a_start_carrier :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_i |-> 32'(start_i.carrier) < Carriers);

  a_start_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_i |-> start_i.segments >= segments_t'(SegmentsMin) &&
                        start_i.segments <= segments_t'(SegmentsMax) &&
                        start_i.data_symbols >= data_len_t'(DataMin) &&
                        start_i.data_symbols <= data_len_t'(DataMax));

  a_abort_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_valid_i |-> abort_i.result inside {ResAborted, ResRateError});

  a_rd_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_o |-> visit_q[1].valid);

  a_sym_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sym_valid_o && !sym_ready_i |=> sym_valid_o && $stable(
      sym_o
  ));

  a_pick_kind_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {visit_pick.start, visit_pick.fill, visit_pick.symbol, visit_pick.finish}
  ));

  if (Stages - 1 > MfRateGap - 1) begin : g_stage_check
    $error("the carrier state must be written back within the rest after a pick");
  end
`endif

endmodule
