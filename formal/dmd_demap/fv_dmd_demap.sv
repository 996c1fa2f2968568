// Formal harness of the demapper at two carriers between a free symbol source and a free sink.
module fv_dmd_demap
  import gr_dmd_pkg::*;
#(
  parameter  int unsigned CARRIERS   = 2,
  parameter  int unsigned OUT_DEPTH  = 4,
  localparam int unsigned CarrierIdx = (CARRIERS > 1) ? $clog2(CARRIERS) : 1,
  localparam int unsigned LevelWidth = $clog2(OUT_DEPTH + 1)
) (
  input logic    clk_i,
  input logic    sym_valid_i,
  input symbol_t sym_i,
  input logic    m_tready_i,
  input logic    close_allow_i
);

  localparam gr_dmd_cfg_t Cfg = '{
      carriers: CARRIERS,
      counter_width: 16,
      plan_depth: 4,
      ring_samples: 512,
      status_depth: 64,
      out_depth: OUT_DEPTH
  };
  localparam int unsigned Queue = 4;  // bursts a carrier may have ended and not yet closed
  localparam int unsigned SeqWidth = 2;

  typedef logic [5:0] count_t;  // symbols of a burst within the proof's depth
  typedef logic [7:0] value_count_t;
  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [2:0] pending_t;

  // Expected close and output of one ended burst
  typedef struct packed {
    result_e    result;
    data_len_t  symbols;
    count_t     beats;       // beats including the TLAST beat, 0 for none
    logic [3:0] last_lanes;  // valid lanes of the TLAST beat
  } expect_t;

  function automatic value_count_t per_symbol(modulation_e modulation);
    unique case (modulation)
      Mod8psk:  return value_count_t'(3);
      Mod16qam: return value_count_t'(4);
      default:  return value_count_t'(2);
    endcase
  endfunction

  // RESET

  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // DESIGN

  symbol_t                      dut_sym;
  logic                         sym_ready;
  logic                         m_tvalid;
  logic    [  AxisOutWidth-1:0] m_tdata;
  logic    [AxisOutWidth/8-1:0] m_tkeep;
  logic    [  CarrierWidth-1:0] m_tid;
  logic    [        TagWidth:0] m_tuser;
  logic                         m_tlast;
  logic                         close_valid;
  close_t                       close;
  logic    [    LevelWidth-1:0] level;

  gr_dmd_demap #(
    .CFG(Cfg)
  ) dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .sym_valid_i  (sym_valid_i),
    .sym_ready_o  (sym_ready),
    .sym_i        (dut_sym),
    .m_tvalid_o   (m_tvalid),
    .m_tready_i   (m_tready_i),
    .m_tdata_o    (m_tdata),
    .m_tkeep_o    (m_tkeep),
    .m_tid_o      (m_tid),
    .m_tuser_o    (m_tuser),
    .m_tlast_o    (m_tlast),
    .close_allow_i(close_allow_i),
    .close_valid_o(close_valid),
    .close_o      (close),
    .level_o      (level)
  );

  // SYMBOL SOURCE

  // Valid and payload held until taken, and per carrier a burst's symbols, then SymLast or
  // SymEnd. Modulation and tag are fixed within a burst, and the tag numbers the carrier's
  // bursts. The symbol value and the LLR scale are free.
  logic                        accept;
  logic                        waiting_q;
  symbol_t                     held_q;
  carrier_t                    in_carrier;
  logic         [CARRIERS-1:0] in_open_q;  // a burst has symbols accepted and no end yet
  modulation_e                 in_modulation_q                                           [CARRIERS];
  seq_t                        in_seq_q                                                  [CARRIERS];
  count_t                      in_symbols_q                                              [CARRIERS];
  value_count_t                in_values_q                                               [CARRIERS];
  pending_t                    pending_q                                                 [CARRIERS];

  assign accept = sym_valid_i && sym_ready;

  // The cover task ties the symbol and its scale off, which only shortens its search.
  always_comb begin
    dut_sym = sym_i;
`ifdef FV_COVER
    dut_sym.symbol    = '0;
    dut_sym.llr_scale = scale_t'(16);
`endif
  end
  assign in_carrier = sym_i.carrier;

  always_comb begin
    if (rst_ni) begin
      if (waiting_q) assume (sym_valid_i && dut_sym == held_q);
      if (sym_valid_i) begin
        assume (32'(sym_i.carrier) < CARRIERS);
        assume (sym_i.kind inside {SymData, SymLast, SymEnd});
        assume (sym_i.modulation inside {ModQpsk, Mod8psk, Mod16qam});
        assume (sym_i.tag == tag_t'(in_seq_q[CarrierIdx'(in_carrier)]));
        if (in_open_q[CarrierIdx'(in_carrier)]) begin
          assume (sym_i.modulation == in_modulation_q[CarrierIdx'(in_carrier)]);
        end
        if (sym_i.kind == SymEnd) begin
          assume (sym_i.result inside {ResOverrun, ResRateError, ResAborted});
        end
        // The plan starts a carrier's next burst only once the close of its previous burst
        // has left, so a burst opens only with no close owed on its carrier.
        if (!in_open_q[CarrierIdx'(in_carrier)]) begin
          assume (pending_q[CarrierIdx'(in_carrier)] == '0);
        end
      end
    end
  end

  // CLOSE ALLOW

  // The plan keeps the allow high while a TLAST beat waits.
  logic last_waiting_q;

  always_comb begin
    if (rst_ni && last_waiting_q) assume (close_allow_i);
  end

  // EXPECTED BURSTS

  expect_t      queue_q     [CARRIERS][Queue];
  expect_t      ended;
  count_t       symbols_now;
  value_count_t values_now;
  value_count_t full_beats;

  assign symbols_now = in_symbols_q[CarrierIdx'(in_carrier)] + count_t'(sym_i.kind == SymLast);
  assign values_now = in_values_q[CarrierIdx'(in_carrier)] + ((sym_i.kind == SymLast) ? per_symbol(
      sym_i.modulation
  ) : '0);
  assign full_beats = values_now >> 3;

  always_comb begin
    ended = '0;
    if (sym_i.kind == SymLast) begin
      ended.result     = ResDetected;
      ended.symbols    = data_len_t'(symbols_now);
      ended.beats      = count_t'((values_now + 8'd7) >> 3);
      ended.last_lanes = (values_now[2:0] == '0) ? 4'd8 : 4'(values_now[2:0]);
    end else begin
      ended.result = sym_i.result;
      unique case (in_modulation_q[CarrierIdx'(in_carrier)])
        Mod8psk:  ended.symbols = data_len_t'((full_beats << 3) / 8'd3);
        Mod16qam: ended.symbols = data_len_t'(full_beats << 1);
        default:  ended.symbols = data_len_t'(full_beats << 2);
      endcase
      ended.beats = (full_beats == '0) ? '0 : count_t'(full_beats + 1'b1);
      ended.last_lanes = '0;
    end
  end

  // OUTPUT SIDE

  logic take;
  logic close_last;  // the close of a burst that has its TLAST beat taken now
  logic [CARRIERS-1:0] out_open_q;  // a first beat has left, the TLAST beat not yet
  seq_t out_seq_q[CARRIERS];
  count_t out_beats_q[CARRIERS];
  carrier_t close_carrier;
  expect_t head;

  assign take = m_tvalid && m_tready_i;
  assign close_last = take && m_tlast;
  assign close_carrier = close.carrier;
  assign head = queue_q[CarrierIdx'(close_carrier)][0];

  // STATE

  logic                                                         waiting_beat_q;
  logic [AxisOutWidth+AxisOutWidth/8+CarrierWidth+TagWidth+1:0] payload;
  logic [AxisOutWidth+AxisOutWidth/8+CarrierWidth+TagWidth+1:0] payload_q;

  assign payload = {m_tdata, m_tkeep, m_tid, m_tuser, m_tlast};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      waiting_q      <= 1'b0;
      last_waiting_q <= 1'b0;
      waiting_beat_q <= 1'b0;
      in_open_q      <= '0;
      out_open_q     <= '0;
      for (int unsigned c = 0; c < CARRIERS; c++) begin
        in_seq_q[c]     <= '0;
        in_symbols_q[c] <= '0;
        in_values_q[c]  <= '0;
        pending_q[c]    <= '0;
        out_seq_q[c]    <= '0;
        out_beats_q[c]  <= '0;
      end
    end else begin
      waiting_q      <= sym_valid_i && !sym_ready;
      held_q         <= dut_sym;
      last_waiting_q <= m_tvalid && !m_tready_i && m_tlast;
      waiting_beat_q <= m_tvalid && !m_tready_i;
      payload_q      <= payload;

      // Input bursts
      if (accept) begin
        if (sym_i.kind == SymData) begin
          in_open_q[CarrierIdx'(in_carrier)] <= 1'b1;
          in_modulation_q[CarrierIdx'(in_carrier)] <= sym_i.modulation;
          in_symbols_q[CarrierIdx'(in_carrier)] <= in_symbols_q[CarrierIdx'(in_carrier)] + 1'b1;
          in_values_q[CarrierIdx'(in_carrier)] <= in_values_q[CarrierIdx'(in_carrier)] + per_symbol(
              sym_i.modulation
          );
        end else begin
          in_open_q[CarrierIdx'(in_carrier)]    <= 1'b0;
          in_seq_q[CarrierIdx'(in_carrier)]     <= in_seq_q[CarrierIdx'(in_carrier)] + 1'b1;
          in_symbols_q[CarrierIdx'(in_carrier)] <= '0;
          in_values_q[CarrierIdx'(in_carrier)]  <= '0;
        end
      end

      // Output bursts
      if (take) begin
        out_open_q[CarrierIdx'(m_tid)]  <= !m_tlast;
        out_beats_q[CarrierIdx'(m_tid)] <= m_tlast ? '0 : out_beats_q[CarrierIdx'(m_tid)] + 1'b1;
      end
      if (close_valid)
        out_seq_q[CarrierIdx'(close_carrier)] <= out_seq_q[CarrierIdx'(close_carrier)] + 1'b1;

      // Expected closes, a queue a carrier
      for (int unsigned c = 0; c < CARRIERS; c++) begin
        logic push;
        logic pop;
        pending_t position;

        push = accept && sym_i.kind != SymData && in_carrier == carrier_t'(c);
        pop = close_valid && close_carrier == carrier_t'(c);
        position = pending_q[c] - pending_t'(pop);
        if (pop) begin
          for (int unsigned entry = 0; entry + 1 < Queue; entry++) begin
            queue_q[c][entry] <= queue_q[c][entry+1];
          end
        end
        if (push) queue_q[c][position[1:0]] <= ended;
        pending_q[c] <= pending_q[c] + pending_t'(push) - pending_t'(pop);
      end
    end
  end

  // PROPERTIES

  logic [3:0] keep_count;
  logic       zero_above_keep;

  always_comb begin
    keep_count = '0;
    zero_above_keep = 1'b1;
    for (int unsigned lane = 0; lane < SoftLanes; lane++) begin
      keep_count = keep_count + 4'(m_tkeep[lane]);
      if (!m_tkeep[lane] && m_tdata[lane*SoftWidth+:SoftWidth] != '0) zero_above_keep = 1'b0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // AXI: valid and payload held while waiting
      if (waiting_beat_q) begin
        assert (m_tvalid);
        assert (payload == payload_q);
      end

      // Input accepted while offered, nothing accepted without room
      if (waiting_q) assert (sym_valid_i);

      // Every beat belongs to its carrier's oldest burst not yet closed: the burst's tag, the
      // first beat flagged, at most the burst's beats, and the TLAST beat last with its lanes
      if (m_tvalid) begin
        assert (32'(m_tid) < CARRIERS);
        assert (m_tuser[TagWidth-1:0] == tag_t'(out_seq_q[CarrierIdx'(m_tid)]));
        assert (m_tuser[TagWidth] == !out_open_q[CarrierIdx'(m_tid)]);
        if (pending_q[CarrierIdx'(m_tid)] != '0) begin
          assert (out_beats_q[CarrierIdx'(m_tid)] < queue_q[CarrierIdx'(m_tid)][0].beats);
          assert (m_tlast == (out_beats_q[CarrierIdx'(m_tid)] + 1'b1 ==
              queue_q[CarrierIdx'(m_tid)][0].beats));
        end else begin
          // A burst still receiving symbols: full beats of values already accepted only
          assert (!m_tlast);
          assert (value_count_t'(out_beats_q[CarrierIdx'(m_tid)]) <
              (in_values_q[CarrierIdx'(m_tid)] >> 3));
        end
        assert (zero_above_keep);
        if (m_tlast) begin
          assert (keep_count == queue_q[CarrierIdx'(m_tid)][0].last_lanes);
          assert (m_tkeep == 8'((9'd1 << keep_count) - 1'b1));
        end else begin
          assert (m_tkeep == '1);
        end
      end

      // Closes: one a burst, in the carrier's order, with the TLAST beat or with no beat
      if (close_valid) begin
        assert (close_allow_i);
        assert (32'(close_carrier) < CARRIERS);
        assert (pending_q[CarrierIdx'(close_carrier)] != '0);
        assert (close.result == head.result);
        assert (close.symbols == head.symbols);
        if (close_last) begin
          assert (close_carrier == m_tid);
        end else begin
          assert (head.beats == '0);
          assert (!out_open_q[CarrierIdx'(close_carrier)]);
        end
      end
      if (close_last) assert (close_valid);
    end
  end

  // REACHABILITY

`ifdef FV_COVER
  always_comb begin
    if (rst_ni) begin
      cover (close_last && close.symbols == 14'd2 && m_tid == 4'd1);
      cover (close_valid && !close_last && close.result == ResAborted);
      cover (close_last && close.result == ResOverrun && close.symbols != '0);
      cover (close_last && m_tid == 4'd1 && out_open_q[0]);
      cover (!sym_ready && sym_valid_i);
    end
  end
`endif

endmodule
