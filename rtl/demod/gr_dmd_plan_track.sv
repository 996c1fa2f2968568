// Tracker hand-off of the plan: found bursts to the tracker, and aborts of tracked bursts.
module gr_dmd_plan_track #(
  parameter gr_dmd_pkg::gr_dmd_cfg_t CFG         = gr_dmd_pkg::GR_DMD_CFG,
  parameter type                     trk_start_t = gr_dmd_pkg::trk_start_t,
  parameter type                     trk_abort_t = gr_dmd_pkg::trk_abort_t
) (
  input  logic                                                       clk_i,
  input  logic                                                       rst_ni,
  // oldest entry of each carrier
  input  logic                    [     gr_dmd_pkg::MaxCarriers-1:0] found_i,
  input  logic                    [     gr_dmd_pkg::MaxCarriers-1:0] tracked_i,
  input  gr_dmd_pkg::slot_t       [     gr_dmd_pkg::MaxCarriers-1:0] post_slot_i,
  input  logic                    [     gr_dmd_pkg::MaxCarriers-1:0] abort_i,
  input  gr_dmd_pkg::result_e     [     gr_dmd_pkg::MaxCarriers-1:0] abort_result_i,
  // entry memory read
  input  logic                                                       read_free_i,
  output logic                                                       read_o,
  output gr_dmd_pkg::carrier_t                                       read_carrier_o,
  input  gr_dmd_pkg::acq_rsp_t                                       read_acq_i,
  input  logic                    [gr_dmd_pkg::PreambleSelWidth-1:0] read_preamble_i,
  input  gr_dmd_pkg::segments_t                                      read_segments_i,
  input  gr_dmd_pkg::modulation_e                                    read_modulation_i,
  input  gr_dmd_pkg::scale_t                                         read_llr_scale_i,
  input  gr_dmd_pkg::tag_t                                           read_tag_i,
  input  gr_dmd_pkg::data_len_t                                      read_data_symbols_i,
  // the offered burst was taken
  output logic                                                       taken_o,
  output gr_dmd_pkg::carrier_t                                       taken_carrier_o,
  output gr_dmd_pkg::slot_t                                          taken_slot_o,
  // closes end the abort of a carrier's burst
  input  logic                                                       close_valid_i,
  input  gr_dmd_pkg::carrier_t                                       close_carrier_i,
  // tracker
  output logic                                                       trk_start_valid_o,
  input  logic                                                       trk_start_ready_i,
  output trk_start_t                                                 trk_start_o,
  output logic                                                       trk_abort_valid_o,
  output trk_abort_t                                                 trk_abort_o
);

  import gr_dmd_pkg::*;

  localparam index_t IndexMask = (CFG.counter_width >= IndexWidth) ? '1 :
      index_t'((64'(1) << CFG.counter_width) - 1);

  // START

  // A found burst starts once every earlier entry of its carrier has posted its status, which
  // also means that the carrier's previous burst has closed. An offered start is held until the
  // tracker takes it, even when its carrier is aborted meanwhile, and is aborted after that.
  logic       [MaxCarriers-1:0] start_request;
  logic                         reading_q;
  logic                         valid_q;
  carrier_t                     carrier_q;
  slot_t                        slot_q;
  trk_start_t                   start_q;
  carrier_t                     start_carrier;

  assign start_request = found_i & ~abort_i & {MaxCarriers{!reading_q && !valid_q && read_free_i}};

  if (CFG.carriers > 1) begin : g_start_arb
    logic [CFG.carriers-1:0] grant;
    logic [$clog2(CFG.carriers)-1:0] grant_index;
    logic unused_grant;

    gr_rr_arb #(
      .N(CFG.carriers)
    ) u_start_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (start_request[CFG.carriers-1:0]),
      .gnt_o    (grant),
      .gnt_idx_o(grant_index)
    );

    assign start_carrier = carrier_t'(grant_index);
    assign unused_grant  = ^grant;
  end else begin : g_start_single
    assign start_carrier = '0;
  end

  if (CFG.carriers < MaxCarriers) begin : g_unused_carriers
    logic unused_carriers;
    assign unused_carriers = ^start_request[MaxCarriers-1:CFG.carriers];
  end

  // The arbiter grants whenever it sees a request, so the read does not wait for its grant.
  assign read_o = start_request != '0;
  assign read_carrier_o = start_carrier;
  assign taken_o = valid_q && trk_start_ready_i;
  assign taken_carrier_o = carrier_q;
  assign taken_slot_o = slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q <= 1'b0;
      valid_q   <= 1'b0;
    end else begin
      reading_q <= read_o;
      if (reading_q) begin
        valid_q <= 1'b1;
      end else if (taken_o) begin
        valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_o) begin
      carrier_q <= start_carrier;
      slot_q    <= post_slot_i[start_carrier];
    end
    if (reading_q) begin
      start_q <= '{
          carrier: carrier_q,
          position: read_acq_i.position & IndexMask,
          fraction: read_acq_i.fraction,
          freq: read_acq_i.freq,
          phase: read_acq_i.phase,
          gain: read_acq_i.gain,
          preamble: read_preamble_i,
          segments: read_segments_i,
          modulation: read_modulation_i,
          llr_scale: read_llr_scale_i,
          tag: read_tag_i,
          data_symbols: read_data_symbols_i
      };
    end
  end

  assign trk_start_valid_o = valid_q;
  assign trk_start_o = start_q;

  logic unused_acq;
  assign unused_acq = ^{read_acq_i.carrier, read_acq_i.slot, read_acq_i.detected,
      read_acq_i.amplitude, read_acq_i.metric};

  // ABORT

  // One abort a tracked burst, lowest carrier first. A burst whose last symbol has left the
  // tracker ignores it and closes normally.
  logic       [MaxCarriers-1:0] sent_q;
  logic                         abort_pick;
  carrier_t                     abort_carrier;
  logic                         abort_q;
  trk_abort_t                   abort_payload_q;

  always_comb begin
    abort_pick = 1'b0;
    abort_carrier = '0;
    for (int unsigned carrier = MaxCarriers; carrier > 0; carrier--) begin
      if (abort_i[carrier-1] && tracked_i[carrier-1] && !sent_q[carrier-1]) begin
        abort_pick = 1'b1;
        abort_carrier = carrier_t'(carrier - 1);
      end
    end
  end

  for (genvar carrier = 0; carrier < MaxCarriers; carrier++) begin : g_sent
    if (carrier < CFG.carriers) begin : g_used
      logic sent;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          sent <= 1'b0;
        end else if (close_valid_i && close_carrier_i == carrier_t'(carrier)) begin
          sent <= 1'b0;
        end else if (abort_pick && abort_carrier == carrier_t'(carrier)) begin
          sent <= 1'b1;
        end
      end

      assign sent_q[carrier] = sent;
    end else begin : g_unused
      assign sent_q[carrier] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= abort_pick;
    end
  end

  always_ff @(posedge clk_i) begin
    if (abort_pick) begin
      abort_payload_q <= '{carrier: abort_carrier, result: abort_result_i[abort_carrier]};
    end
  end

  assign trk_abort_valid_o = abort_q;
  assign trk_abort_o = abort_payload_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_start_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_start_valid_o && !trk_start_ready_i |=> trk_start_valid_o && $stable(
      trk_start_o
  ));

  a_read_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_o |-> read_free_i);

  a_start_in_build :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_start_valid_o |-> 32'(trk_start_o.carrier) < CFG.carriers);

  a_abort_of_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_pick |-> tracked_i[abort_carrier] && abort_i[abort_carrier]);

  a_abort_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_abort_valid_o |-> trk_abort_o.result inside {ResAborted, ResRateError});
`endif

endmodule
