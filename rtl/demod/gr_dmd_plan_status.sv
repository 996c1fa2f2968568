// Status path of the plan: close queue, entry and orphan statuses, status words and close_allow.
module gr_dmd_plan_status #(
  parameter  gr_dmd_pkg::gr_dmd_cfg_t CFG        = gr_dmd_pkg::GR_DMD_CFG,
  parameter  type                     close_t    = gr_dmd_pkg::close_t,
  parameter  type                     status_t   = gr_dmd_pkg::status_t,
  localparam int unsigned             LevelWidth = $clog2(CFG.status_depth + 1)
) (
  input  logic                                               clk_i,
  input  logic                                               rst_ni,
  // closes from the demapper
  input  logic                                               close_valid_i,
  input  close_t                                             close_i,
  output logic                                               close_allow_o,
  // oldest entry of each carrier, decided and without output
  input  logic                 [gr_dmd_pkg::MaxCarriers-1:0] own_ready_i,
  input  gr_dmd_pkg::result_e  [gr_dmd_pkg::MaxCarriers-1:0] own_result_i,
  input  logic                 [gr_dmd_pkg::MaxCarriers-1:0] own_found_i,
  input  logic                 [gr_dmd_pkg::MaxCarriers-1:0] own_metric_i,
  input  gr_dmd_pkg::slot_t    [gr_dmd_pkg::MaxCarriers-1:0] post_slot_i,
  // entries of carriers outside the build
  input  logic                                               orphan_valid_i,
  output logic                                               orphan_ready_o,
  input  gr_dmd_pkg::carrier_t                               orphan_carrier_i,
  input  gr_dmd_pkg::tag_t                                   orphan_tag_i,
  // entry memory read
  input  logic                                               read_free_i,
  output logic                                               read_o,
  output gr_dmd_pkg::carrier_t                               read_carrier_o,
  output gr_dmd_pkg::slot_t                                  read_slot_o,
  input  gr_dmd_pkg::tag_t                                   read_tag_i,
  input  gr_dmd_pkg::index_t                                 read_centre_i,
  input  gr_dmd_pkg::acq_rsp_t                               read_acq_i,
  // status FIFO
  output logic                                               status_valid_o,
  input  logic                                               status_ready_i,
  output status_t                                            status_o,
  input  logic                 [             LevelWidth-1:0] status_level_i,
  // the carrier's oldest entry has been posted
  output logic                                               post_valid_o,
  output gr_dmd_pkg::carrier_t                               post_carrier_o
);

  import gr_dmd_pkg::*;

  localparam int unsigned CloseDepth = 4;
  localparam int unsigned CloseLevelWidth = $clog2(CloseDepth + 1);
  localparam int unsigned OrphanLevelWidth = $clog2(CFG.plan_depth + 1);
  localparam int unsigned FreeWidth = LevelWidth + 2;

  typedef enum logic [1:0] {
    PickClose,
    PickOwn,
    PickOrphan
  } pick_e;

  typedef struct packed {
    carrier_t  carrier;
    result_e   result;
    data_len_t symbols;
  } closed_t;

  typedef struct packed {
    carrier_t carrier;
    tag_t     tag;
  } orphan_t;

  typedef logic signed [FreeWidth-1:0] free_t;

  // CLOSE QUEUE

  // Only closes with a TLAST beat queue here, so their statuses keep the order of the beats. A
  // close with data symbols always had a beat, because a beat holds at least two symbols.
  logic                          close_tlast;
  logic                          close_head_valid;
  logic                          close_pop;
  logic                          close_push_ready;
  closed_t                       close_head;
  logic    [CloseLevelWidth-1:0] close_level;

  assign close_tlast = close_valid_i && close_i.symbols != '0;

  gr_fifo #(
    .data_t(closed_t),
    .DEPTH (CloseDepth)
  ) u_close_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(close_tlast),
    .push_ready_o(close_push_ready),
    .push_data_i ('{carrier: close_i.carrier, result: close_i.result, symbols: close_i.symbols}),
    .pop_valid_o (close_head_valid),
    .pop_ready_i (close_pop),
    .pop_data_o  (close_head),
    .level_o     (close_level)
  );

  // ORPHAN QUEUE

  logic                           orphan_head_valid;
  logic                           orphan_pop;
  orphan_t                        orphan_head;
  logic    [OrphanLevelWidth-1:0] orphan_level;

  gr_fifo #(
    .data_t(orphan_t),
    .DEPTH (CFG.plan_depth)
  ) u_orphan_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(orphan_valid_i),
    .push_ready_o(orphan_ready_o),
    .push_data_i ('{carrier: orphan_carrier_i, tag: orphan_tag_i}),
    .pop_valid_o (orphan_head_valid),
    .pop_ready_i (orphan_pop),
    .pop_data_o  (orphan_head),
    .level_o     (orphan_level)
  );

  // FREE ENTRIES

  // A status in flight and every queued close hold an entry of the status FIFO. Statuses
  // without output leave one entry over, so close_allow never falls before a TLAST beat.
  logic  in_flight;
  free_t free;
  logic  own_room;

  assign free = free_t'(CFG.status_depth) - free_t'(status_level_i) - free_t'(in_flight)
      - free_t'(close_level);
  assign own_room = free >= 2;
  assign close_allow_o = free >= 1 && close_push_ready;

  // PICK

  logic                       pick_close;
  logic                       pick_own;
  logic                       pick_orphan;
  logic     [MaxCarriers-1:0] own_request;
  logic     [MaxCarriers-1:0] own_grant;
  carrier_t                   own_carrier;

  assign pick_close = !in_flight && close_head_valid && read_free_i;
  assign own_request = own_ready_i & {MaxCarriers{!in_flight && read_free_i && !close_head_valid
      && own_room}};

  if (CFG.carriers > 1) begin : g_own_arb
    logic [CFG.carriers-1:0] grant;
    logic [$clog2(CFG.carriers)-1:0] grant_index;

    gr_rr_arb #(
      .N(CFG.carriers)
    ) u_own_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (own_request[CFG.carriers-1:0]),
      .gnt_o    (grant),
      .gnt_idx_o(grant_index)
    );

    assign own_grant   = MaxCarriers'(grant);
    assign own_carrier = carrier_t'(grant_index);
  end else begin : g_own_single
    assign own_grant   = own_request & MaxCarriers'(1);
    assign own_carrier = '0;
  end

  if (CFG.carriers < MaxCarriers) begin : g_unused_carriers
    logic unused_carriers;
    assign unused_carriers = ^own_request[MaxCarriers-1:CFG.carriers];
  end

  // The arbiter grants whenever it sees a request, so the pick does not wait for its grant.
  assign pick_own = own_request != '0;
  assign pick_orphan = !in_flight && orphan_head_valid && own_room && !pick_close && !pick_own;
  assign close_pop = pick_close;
  assign orphan_pop = pick_orphan;

  assign read_o = pick_close || pick_own;
  assign read_carrier_o = pick_close ? close_head.carrier : own_carrier;
  assign read_slot_o = post_slot_i[read_carrier_o];

  // PICKED STATUS

  logic      picked_q;
  pick_e     picked_kind_q;
  carrier_t  picked_carrier_q;
  result_e   picked_result_q;
  data_len_t picked_symbols_q;
  logic      picked_found_q;
  logic      picked_metric_q;
  tag_t      picked_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_q <= 1'b0;
    end else begin
      picked_q <= pick_close || pick_own || pick_orphan;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_close) begin
      picked_kind_q    <= PickClose;
      picked_carrier_q <= close_head.carrier;
      picked_result_q  <= close_head.result;
      picked_symbols_q <= close_head.symbols;
      picked_found_q   <= 1'b1;
      picked_metric_q  <= 1'b1;
    end else if (pick_own) begin
      picked_kind_q    <= PickOwn;
      picked_carrier_q <= own_carrier;
      picked_result_q  <= own_result_i[own_carrier];
      picked_symbols_q <= '0;
      picked_found_q   <= own_found_i[own_carrier];
      picked_metric_q  <= own_metric_i[own_carrier];
    end else if (pick_orphan) begin
      picked_kind_q    <= PickOrphan;
      picked_carrier_q <= orphan_head.carrier;
      picked_result_q  <= ResConfigError;
      picked_symbols_q <= '0;
      picked_found_q   <= 1'b0;
      picked_metric_q  <= 1'b0;
      picked_tag_q     <= orphan_head.tag;
    end
  end

  // STATUS WORDS

  logic    status_valid_q;
  pick_e   status_kind_q;
  status_t status_q;
  status_t status_d;
  logic [7:0] offset;
  logic    unused_acq;

  // The timing field is the found position minus c in 2^-8 sample, rounded down. The offset is
  // within +-33 samples, so its low byte is enough.
  assign offset = read_acq_i.position[7:0] - read_centre_i[7:0];
  assign unused_acq = ^{read_acq_i.carrier, read_acq_i.slot, read_acq_i.detected, read_acq_i.gain,
      read_acq_i.position[IndexWidth-1:8], read_centre_i[IndexWidth-1:8],
      read_acq_i.fraction[FracWidth-9:0]};

  always_comb begin
    status_d = '0;
    status_d.tag = (picked_kind_q == PickOrphan) ? picked_tag_q : read_tag_i;
    status_d.carrier = picked_carrier_q;
    status_d.result = picked_result_q;
    status_d.symbols = picked_symbols_q;
    if (picked_found_q) begin
      status_d.timing = {offset, read_acq_i.fraction[FracWidth-1-:8]};
      status_d.freq = read_acq_i.freq;
      status_d.amplitude = read_acq_i.amplitude;
      status_d.phase = read_acq_i.phase;
    end
    if (picked_metric_q) status_d.metric = read_acq_i.metric;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_valid_q <= 1'b0;
    end else if (picked_q) begin
      status_valid_q <= 1'b1;
    end else if (status_ready_i) begin
      status_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (picked_q) begin
      status_q      <= status_d;
      status_kind_q <= picked_kind_q;
    end
  end

  assign in_flight = picked_q || status_valid_q;
  assign status_valid_o = status_valid_q;
  assign status_o = status_q;
  assign post_valid_o = status_valid_q && status_ready_i && status_kind_q != PickOrphan;
  assign post_carrier_o = status_q.carrier;

  // ASSERTIONS

`ifndef SYNTHESIS
  // An orphan status picked or waiting for the FIFO, for the plan's count of entries
  logic orphan_on_way;
  assign orphan_on_way = (picked_q && picked_kind_q == PickOrphan)
      || (status_valid_q && status_kind_q == PickOrphan);

  a_tlast_close_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_tlast |-> close_allow_o);

  a_close_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_tlast |-> close_push_ready);

  a_own_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_own |-> own_grant != '0);

  a_close_allow_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close_allow_o && !close_tlast |=> close_allow_o);

  a_free_not_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free >= 0);

  a_status_always_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_valid_o |-> status_ready_i);

  a_status_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_valid_o && !status_ready_i |=> status_valid_o && $stable(
      status_o
  ));

  a_one_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {pick_close, pick_own, pick_orphan}
  ));

  a_pick_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_close || pick_own || pick_orphan |-> !in_flight);

  a_read_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_o |-> read_free_i);

  a_orphan_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(orphan_level) <= CFG.plan_depth);

  a_own_in_build :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_own |-> 32'(own_carrier) < CFG.carriers);
`endif

endmodule
