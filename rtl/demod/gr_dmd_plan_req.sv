// Acquisition request queue of the plan in arrival order, the LATE check at the take and results.
module gr_dmd_plan_req #(
  parameter gr_dmd_pkg::gr_dmd_cfg_t CFG       = gr_dmd_pkg::GR_DMD_CFG,
  parameter type                     acq_req_t = gr_dmd_pkg::acq_req_t,
  parameter type                     acq_rsp_t = gr_dmd_pkg::acq_rsp_t
) (
  input logic clk_i,
  input logic rst_ni,
  input logic [gr_dmd_pkg::MaxCarriers-1:0] abort_i,
  input logic [gr_dmd_pkg::MaxCarriers-1:0][2:0] abort_requested_i,
  input logic [gr_dmd_pkg::MaxCarriers-1:0][gr_dmd_pkg::IndexWidth-1:0] sample_count_i,
  // a head whose region is complete joins the queue
  input logic join_valid_i,
  output logic join_ready_o,
  input gr_dmd_pkg::carrier_t join_carrier_i,
  input gr_dmd_pkg::slot_t join_slot_i,
  // entry memory read of the next request
  output logic read_request_o,
  input logic read_grant_i,
  output gr_dmd_pkg::carrier_t read_carrier_o,
  output gr_dmd_pkg::slot_t read_slot_o,
  input gr_dmd_pkg::index_t read_start_i,
  input logic [gr_dmd_pkg::HalfWindowWidth-1:0] read_half_window_i,
  input logic [gr_dmd_pkg::PreambleSelWidth-1:0] read_preamble_i,
  input gr_dmd_pkg::segments_t read_segments_i,
  // staged request and its entry's fate
  output gr_dmd_pkg::carrier_t staged_carrier_o,
  output gr_dmd_pkg::slot_t staged_slot_o,
  input logic staged_alive_i,
  output logic take_o,
  output logic late_o,
  // acquisition engine
  output logic acq_req_valid_o,
  input logic acq_req_ready_i,
  output acq_req_t acq_req_o,
  input logic acq_rsp_valid_i,
  input acq_rsp_t acq_rsp_i,
  // result into the entry memory
  input logic result_ready_i,
  output logic result_valid_o,
  output gr_dmd_pkg::acq_rsp_t result_o,
  output logic [6:0] queue_level_o
);

  import gr_dmd_pkg::*;

  localparam int unsigned TokenDepth = CFG.carriers * CFG.plan_depth;
  localparam int unsigned TokenLevelWidth = $clog2(TokenDepth + 1);
  localparam int unsigned StaleWidth = TokenLevelWidth;
  localparam index_t LateSamples = 480;  // region start behind the counter at the take
  localparam index_t IndexMask = (CFG.counter_width >= IndexWidth) ? '1 :
      index_t'((64'(1) << CFG.counter_width) - 1);

  typedef struct packed {
    carrier_t carrier;
    slot_t    slot;
  } token_t;

  typedef logic [StaleWidth-1:0] stale_t;

  // TOKEN QUEUE

  logic                         token_valid;
  logic                         token_pop;
  token_t                       token;
  logic   [TokenLevelWidth-1:0] token_level;

  gr_fifo #(
    .data_t(token_t),
    .DEPTH (TokenDepth)
  ) u_token_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(join_valid_i),
    .push_ready_o(join_ready_o),
    .push_data_i ('{carrier: join_carrier_i, slot: join_slot_i}),
    .pop_valid_o (token_valid),
    .pop_ready_i (token_pop),
    .pop_data_o  (token),
    .level_o     (token_level)
  );

  // STALE TOKENS

  // Aborted entries leave their tokens in the queue. Each carrier counts them, and its oldest
  // tokens are the stale ones, so they are dropped at the head without reading the entry.
  stale_t [MaxCarriers-1:0] stale_q;
  logic                     token_stale;
  logic                     token_drop;

  assign token_stale = stale_q[token.carrier] != '0 || abort_i[token.carrier];
  assign token_drop  = token_valid && token_stale;

  for (genvar carrier = 0; carrier < MaxCarriers; carrier++) begin : g_stale
    if (carrier < CFG.carriers) begin : g_used
      logic dropped;

      assign dropped = token_drop && token.carrier == carrier_t'(carrier);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          stale_q[carrier] <= '0;
        end else begin
          stale_q[carrier] <= stale_q[carrier] + stale_t'(abort_requested_i[carrier])
              - stale_t'(dropped);
        end
      end
    end else begin : g_unused
      assign stale_q[carrier] = '0;
    end
  end

  // STAGING

  logic     reading_q;
  logic     staged_q;
  carrier_t staged_carrier_q;
  slot_t    staged_slot_q;
  acq_req_t staged_req_q;
  index_t   staged_region_q;  // first filtered index of the region
  logic     stage_free;
  logic     late;
  index_t   behind;

  assign stage_free = !reading_q && !staged_q;
  assign read_request_o = token_valid && !token_stale && stage_free;
  assign read_carrier_o = token.carrier;
  assign read_slot_o = token.slot;
  assign token_pop = token_drop || (read_request_o && read_grant_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q <= 1'b0;
      staged_q  <= 1'b0;
    end else begin
      reading_q <= read_request_o && read_grant_i;
      if (reading_q) begin
        staged_q <= 1'b1;
      end else if (staged_q && (!staged_alive_i || acq_req_ready_i)) begin
        staged_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_request_o && read_grant_i) begin
      staged_carrier_q <= token.carrier;
      staged_slot_q    <= token.slot;
    end
    if (reading_q) begin
      staged_req_q <= '{
          carrier: staged_carrier_q,
          slot: staged_slot_q,
          centre: (read_start_i + index_t'(MfDelay)) & IndexMask,
          half_window: read_half_window_i,
          preamble: read_preamble_i,
          segments: read_segments_i
      };
      staged_region_q <= (read_start_i + index_t'(MfDelay) - index_t'(RegionMargin)
          - index_t'({read_half_window_i, 1'b0})) & IndexMask;
    end
  end

  // TAKE

  assign behind = (sample_count_i[staged_carrier_q] - staged_region_q) & IndexMask;
  assign late = behind >= LateSamples;

  assign staged_carrier_o = staged_carrier_q;
  assign staged_slot_o = staged_slot_q;
  assign acq_req_valid_o = staged_q && staged_alive_i && acq_req_ready_i && !late;
  assign acq_req_o = staged_req_q;
  assign take_o = acq_req_valid_o;
  assign late_o = staged_q && staged_alive_i && acq_req_ready_i && late;

  // REQUEST IN FLIGHT

  logic     flight_q;
  logic     flight_cancel_q;
  carrier_t flight_carrier_q;
  slot_t    flight_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q        <= 1'b0;
      flight_cancel_q <= 1'b0;
    end else begin
      if (acq_rsp_valid_i) flight_q <= 1'b0;
      if (flight_q && abort_i[flight_carrier_q]) flight_cancel_q <= 1'b1;
      if (take_o) begin
        flight_q        <= 1'b1;
        flight_cancel_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_o) begin
      flight_carrier_q <= staged_carrier_q;
      flight_slot_q    <= staged_slot_q;
    end
  end

  // RESULT

  // An aborted entry may have completed and been replaced while the engine still worked on it,
  // so its result is dropped by the sticky cancel and never matched by slot alone.
  logic     result_q;
  logic     result_cancel_q;
  acq_rsp_t result_rsp_q;
  logic     result_drop;

  assign result_drop = result_q && (result_cancel_q || abort_i[result_rsp_q.carrier]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q        <= 1'b0;
      result_cancel_q <= 1'b0;
    end else if (acq_rsp_valid_i) begin
      result_q        <= 1'b1;
      result_cancel_q <= flight_cancel_q || abort_i[acq_rsp_i.carrier];
    end else if (result_drop || (result_q && result_ready_i)) begin
      result_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acq_rsp_valid_i) result_rsp_q <= acq_rsp_i;
  end

  assign result_valid_o = result_q && !result_drop;
  assign result_o = result_rsp_q;
  assign queue_level_o = 7'(token_level) + 7'(reading_q) + 7'(staged_q);

  if (CFG.carriers < MaxCarriers) begin : g_unused_carriers
    logic unused_carriers;
    assign unused_carriers = ^abort_requested_i[MaxCarriers-1:CFG.carriers];
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  a_token_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(token_level) <= TokenDepth);

  a_stale_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(stale_q[token.carrier]) <= 32'(token_level));

  a_join_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) join_valid_i |-> join_ready_o);

  a_request_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acq_req_valid_o |-> acq_req_ready_i);

  a_one_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_o |-> !flight_q || acq_rsp_valid_i);

  a_response_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acq_rsp_valid_i |-> flight_q && acq_rsp_i.carrier == flight_carrier_q
      && acq_rsp_i.slot == flight_slot_q);

  a_one_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acq_rsp_valid_i |-> !result_q);

  a_staged_in_build :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      staged_q |-> 32'(staged_carrier_q) < CFG.carriers);
`endif

endmodule
