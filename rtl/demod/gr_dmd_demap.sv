// Demapper and output stage: per-carrier beat packing, output FIFO and burst closes.
module gr_dmd_demap #(
  parameter  gr_dmd_pkg::gr_dmd_cfg_t CFG        = gr_dmd_pkg::GR_DMD_CFG,
  parameter  type                     symbol_t   = gr_dmd_pkg::symbol_t,
  parameter  type                     close_t    = gr_dmd_pkg::close_t,
  localparam int unsigned             LevelWidth = $clog2(CFG.out_depth + 1)
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  // symbols from the tracker
  input  logic                                     sym_valid_i,
  output logic                                     sym_ready_o,
  input  symbol_t                                  sym_i,
  // soft value stream
  output logic                                     m_tvalid_o,
  input  logic                                     m_tready_i,
  output logic    [  gr_dmd_pkg::AxisOutWidth-1:0] m_tdata_o,
  output logic    [gr_dmd_pkg::AxisOutWidth/8-1:0] m_tkeep_o,
  output logic    [  gr_dmd_pkg::CarrierWidth-1:0] m_tid_o,
  output logic    [        gr_dmd_pkg::TagWidth:0] m_tuser_o,
  output logic                                     m_tlast_o,
  // burst closes to the plan
  input  logic                                     close_allow_i,
  output logic                                     close_valid_o,
  output close_t                                   close_o,
  output logic    [                LevelWidth-1:0] level_o
);

  import gr_dmd_pkg::*;

  localparam int unsigned Carriers = CFG.carriers;
  localparam int unsigned CarrierIndexWidth = (Carriers > 1) ? $clog2(Carriers) : 1;
  localparam int unsigned Bits = 4;  // coded bits of the largest constellation
  localparam int unsigned PartialLanes = SoftLanes - 1;
  localparam int unsigned PackLanes = 2 * SoftLanes;
  localparam int unsigned FillWidth = $clog2(SoftLanes);
  localparam int unsigned TotalWidth = $clog2(SoftLanes + Bits);
  localparam int unsigned DoneWidth = 2;  // symbols completed in a partial beat, at most 3
  localparam int unsigned Banks = 2;
  localparam int unsigned BankDepth = CFG.out_depth / Banks;
  localparam int unsigned BankLevelWidth = $clog2(BankDepth + 1);
  localparam int unsigned MaxBeats = 2;  // beats one symbol can add
  localparam int unsigned CreditWidth = LevelWidth + 1;
  localparam int unsigned SilentLevelWidth = $clog2(Carriers + 1);

  typedef logic [CarrierIndexWidth-1:0] carrier_index_t;
  typedef logic [SoftWidth-1:0] soft_t;
  typedef logic [FillWidth-1:0] fill_t;
  typedef logic [TotalWidth-1:0] total_t;
  typedef logic [DoneWidth-1:0] done_t;
  typedef logic [CreditWidth-1:0] credit_t;
  typedef logic [BankLevelWidth-1:0] bank_level_t;

  typedef struct packed {
    logic [SoftLanes-1:0][SoftWidth-1:0] data;
    logic [SoftLanes-1:0]                keep;
    carrier_t                            carrier;
    logic                                start;
    tag_t                                tag;
    logic                                last;
    result_e                             result;   // with last
    data_len_t                           symbols;  // with last
  } beat_t;

  function automatic total_t values_per_symbol(modulation_e modulation);
    unique case (modulation)
      Mod8psk:  return total_t'(3);
      Mod16qam: return total_t'(4);
      default:  return total_t'(2);
    endcase
  endfunction

  function automatic logic [1:0] beats_reserved(symbol_kind_e kind);
    return (kind == SymLast) ? 2'd2 : 2'd1;
  endfunction

  function automatic logic [SoftLanes-1:0] lanes_below(total_t count);
    logic [SoftLanes-1:0] keep;
    for (int unsigned lane = 0; lane < SoftLanes; lane++) begin
      keep[lane] = total_t'(lane) < count;
    end
    return keep;
  endfunction

  // CREDITS

  // Every symbol in flight holds the beats it may add, so the FIFO always has room for the
  // packer and the pipeline never stalls.
  logic    [LevelWidth-1:0] level;
  credit_t                  reserved_q;
  logic                     accept;
  logic                     pack_valid;
  symbol_t                  pack_sym;

  assign sym_ready_o = credit_t'(level) + reserved_q + credit_t'(MaxBeats) <=
      credit_t'(CFG.out_depth);
  assign accept = sym_valid_i && sym_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else if (accept || pack_valid) begin
      reserved_q <= reserved_q + (accept ? credit_t'(beats_reserved(sym_i.kind)) : '0) -
          (pack_valid ? credit_t'(beats_reserved(pack_sym.kind)) : '0);
    end
  end

  // SOFT VALUES

  logic [Bits-1:0][SoftWidth-1:0] pack_soft;

  gr_dmd_demap_llr #(
    .symbol_t(symbol_t)
  ) u_llr (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (accept),
    .in_sym_i   (sym_i),
    .out_valid_o(pack_valid),
    .out_sym_o  (pack_sym),
    .out_soft_o (pack_soft)
  );

  // PACKING STATE

  // Each carrier keeps the values of its partial beat, how many symbols end inside it, and how
  // many symbols have reached the FIFO in full beats.
  logic           [PartialLanes-1:0][SoftWidth-1:0] partial_q    [Carriers];
  tag_t                                             tag_q        [Carriers];
  fill_t                                            fill_q       [Carriers];
  done_t                                            done_q       [Carriers];
  data_len_t                                        delivered_q  [Carriers];
  logic           [    Carriers-1:0]                started_q;

  carrier_index_t                                   pack_index;
  fill_t                                            fill;
  done_t                                            done;
  data_len_t                                        delivered;
  logic                                             started;
  total_t                                           values;
  total_t                                           total;
  soft_t          [   PackLanes-1:0]                packed_lanes;

  // The scale and the symbol itself are spent in the soft values.
  logic                                             unused_pack;

  assign unused_pack = ^{pack_sym.llr_scale, pack_sym.symbol};
  assign pack_index  = carrier_index_t'(pack_sym.carrier);
  assign fill        = fill_q[pack_index];
  assign done        = done_q[pack_index];
  assign delivered   = delivered_q[pack_index];
  assign started     = started_q[pack_index];
  assign values      = values_per_symbol(pack_sym.modulation);
  assign total       = total_t'(fill) + values;

  // The carrier's partial beat, then the new values from lane fill up. Lanes from total up are
  // zero, which keeps the invalid lanes of a last beat clear.
  always_comb begin
    for (int unsigned lane = 0; lane < PackLanes; lane++) begin
      packed_lanes[lane] = '0;
      if (lane < PartialLanes && total_t'(lane) < total_t'(fill)) begin
        packed_lanes[lane] = partial_q[pack_index][lane%PartialLanes];
      end else begin
        for (int unsigned value = 0; value < Bits; value++) begin
          if (total_t'(lane) == total_t'(fill) + total_t'(value) && total_t'(value) < values) begin
            packed_lanes[lane] = pack_soft[value];
          end
        end
      end
    end
  end

  // PACKER

  logic      [1:0] push_count;
  beat_t           first_beat;
  beat_t           second_beat;
  logic            end_without_beat;
  close_t          silent_close;
  fill_t           next_fill;
  done_t           next_done;
  data_len_t       next_delivered;
  logic            next_started;

  always_comb begin
    push_count = '0;
    end_without_beat = 1'b0;
    next_fill = fill;
    next_done = done;
    next_delivered = delivered;
    next_started = started;

    first_beat = '{
        data: packed_lanes[SoftLanes-1:0],
        keep: '1,
        carrier: pack_sym.carrier,
        start: !started,
        tag: pack_sym.tag,
        last: 1'b0,
        result: ResDetected,
        symbols: '0
    };
    second_beat = '{
        data: packed_lanes[PackLanes-1:SoftLanes],
        keep: lanes_below(total - total_t'(SoftLanes)),
        carrier: pack_sym.carrier,
        start: 1'b0,
        tag: pack_sym.tag,
        last: 1'b1,
        result: ResDetected,
        symbols: delivered + data_len_t'(done) + 1'b1
    };

    silent_close.carrier = pack_sym.carrier;
    silent_close.result = pack_sym.result;
    silent_close.symbols = '0;

    unique case (pack_sym.kind)
      SymData: begin
        if (total >= total_t'(SoftLanes)) begin
          // The new symbol ends in the beat when it fills the beat exactly, else in the new
          // partial beat.
          push_count = 2'd1;
          next_fill = fill_t'(total - total_t'(SoftLanes));
          next_started = 1'b1;
          next_delivered = delivered + data_len_t'(done) +
              data_len_t'(total == total_t'(SoftLanes));
          next_done = done_t'(total != total_t'(SoftLanes));
        end else begin
          next_fill = fill_t'(total);
          next_done = done + 1'b1;
        end
      end
      SymLast: begin
        if (total > total_t'(SoftLanes)) begin
          push_count = 2'd2;
        end else begin
          push_count         = 2'd1;
          first_beat.keep    = lanes_below(total);
          first_beat.last    = 1'b1;
          first_beat.symbols = second_beat.symbols;
        end
        next_fill      = '0;
        next_done      = '0;
        next_delivered = '0;
        next_started   = 1'b0;
      end
      default: begin
        // Early end: a closing beat when the burst has a beat in the FIFO, else a close alone.
        if (started) begin
          push_count = 2'd1;
          first_beat = '{
              data: '0,
              keep: '0,
              carrier: pack_sym.carrier,
              start: 1'b0,
              tag: tag_q[pack_index],
              last: 1'b1,
              result: pack_sym.result,
              symbols: delivered
          };
        end else begin
          end_without_beat = 1'b1;
        end
        next_fill      = '0;
        next_done      = '0;
        next_delivered = '0;
        next_started   = 1'b0;
      end
    endcase

    if (!pack_valid) begin
      push_count       = '0;
      end_without_beat = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= '0;
      for (int unsigned carrier = 0; carrier < Carriers; carrier++) begin
        fill_q[carrier]      <= '0;
        done_q[carrier]      <= '0;
        delivered_q[carrier] <= '0;
      end
    end else if (pack_valid) begin
      fill_q[pack_index]      <= next_fill;
      done_q[pack_index]      <= next_done;
      delivered_q[pack_index] <= next_delivered;
      started_q[pack_index]   <= next_started;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pack_valid && pack_sym.kind != SymEnd) begin
      partial_q[pack_index] <= (total >= total_t'(SoftLanes)) ?
          packed_lanes[SoftLanes+PartialLanes-1:SoftLanes] : packed_lanes[PartialLanes-1:0];
      tag_q[pack_index] <= pack_sym.tag;
    end
  end

  // OUTPUT FIFO

  // Two banks of half the depth take beats alternately, so a last symbol can push its two beats
  // in one cycle. The banks' levels never differ by more than one.
  logic                    push_bank_q;
  logic                    pop_bank_q;
  logic        [Banks-1:0] bank_push_valid;
  logic        [Banks-1:0] bank_push_ready;
  beat_t       [Banks-1:0] bank_push_data;
  logic        [Banks-1:0] bank_pop_valid;
  logic        [Banks-1:0] bank_pop_ready;
  beat_t       [Banks-1:0] bank_pop_data;
  bank_level_t [Banks-1:0] bank_level;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bank_push_valid[bank] = (push_count != '0 && push_bank_q == 1'(bank)) ||
          (push_count == 2'd2 && push_bank_q != 1'(bank));
      bank_push_data[bank] = (push_bank_q == 1'(bank)) ? first_beat : second_beat;
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_banks
    gr_fifo #(
      .data_t(beat_t),
      .DEPTH (BankDepth)
    ) u_bank (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(bank_push_valid[bank]),
      .push_ready_o(bank_push_ready[bank]),
      .push_data_i (bank_push_data[bank]),
      .pop_valid_o (bank_pop_valid[bank]),
      .pop_ready_i (bank_pop_ready[bank]),
      .pop_data_o  (bank_pop_data[bank]),
      .level_o     (bank_level[bank])
    );
  end

  assign level   = LevelWidth'(bank_level[0]) + LevelWidth'(bank_level[1]);
  assign level_o = level;

  // CLOSES WITHOUT A BEAT

  // A carrier has at most one burst open, so one place a carrier is enough.
  logic                          silent_valid;
  logic                          silent_ready;
  logic                          silent_go;
  close_t                        silent_head;
  logic   [SilentLevelWidth-1:0] silent_level;
  logic                          unused_silent;

  assign unused_silent = ^silent_level;

  gr_fifo #(
    .data_t(close_t),
    .DEPTH (Carriers)
  ) u_silent (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(end_without_beat),
    .push_ready_o(silent_ready),
    .push_data_i (silent_close),
    .pop_valid_o (silent_valid),
    .pop_ready_i (silent_go),
    .pop_data_o  (silent_head),
    .level_o     (silent_level)
  );

  // OUTPUT

  // A last beat that is already offered keeps the close port. Otherwise a pending close without
  // a beat goes first and the last beat waits a cycle, because both need the close port.
  beat_t head;
  logic  head_valid;
  logic  take;
  logic  last_offered_q;

  assign head       = bank_pop_data[pop_bank_q];
  assign head_valid = bank_pop_valid[pop_bank_q];
  assign silent_go  = silent_valid && close_allow_i && !last_offered_q;
  assign m_tvalid_o = head_valid && (!head.last || (close_allow_i && !silent_go));
  assign take       = m_tvalid_o && m_tready_i;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bank_pop_ready[bank] = take && pop_bank_q == 1'(bank);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_bank_q    <= 1'b0;
      pop_bank_q     <= 1'b0;
      last_offered_q <= 1'b0;
    end else begin
      push_bank_q    <= push_bank_q ^ (push_count == 2'd1);
      pop_bank_q     <= pop_bank_q ^ take;
      last_offered_q <= m_tvalid_o && !m_tready_i && head.last;
    end
  end

  assign m_tdata_o = head.data;
  assign m_tkeep_o = head.keep;
  assign m_tid_o = head.carrier;
  assign m_tuser_o = {head.start, head.tag};
  assign m_tlast_o = head.last;

  assign close_valid_o = (take && head.last) || silent_go;

  always_comb begin
    close_o = silent_head;
    if (!silent_go) begin
      close_o.carrier = head.carrier;
      close_o.result  = head.result;
      close_o.symbols = head.symbols;
    end
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  logic [Carriers-1:0] out_open_q;  // a burst whose first beat has left and its last not

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_open_q <= '0;
    end else if (take) begin
      out_open_q[carrier_index_t'(head.carrier)] <= !head.last;
    end
  end

  logic                                                    sym_waiting;
  logic                                                    beat_waiting;
  logic [AxisOutWidth+SoftLanes+CarrierWidth+TagWidth+1:0] beat_payload;

  assign sym_waiting  = sym_valid_i && !sym_ready_o;
  assign beat_waiting = m_tvalid_o && !m_tready_i;
  assign beat_payload = {m_tdata_o, m_tkeep_o, m_tid_o, m_tuser_o, m_tlast_o};

  a_sym_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sym_waiting |=> sym_valid_i);

  a_sym_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sym_waiting |=> $stable(sym_i));

  a_sym_kind_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sym_valid_i |-> sym_i.kind inside {SymData, SymLast, SymEnd});

  a_sym_carrier_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sym_valid_i |-> 32'(sym_i.carrier) < Carriers);

  a_out_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_waiting |=> m_tvalid_o);

  a_out_beat_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_waiting |=> $stable(beat_payload));

  // One TLAST a started burst: a first beat opens the carrier's burst, a last beat closes it,
  // and no other beat leaves outside an open burst.
  a_one_last_per_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take |-> head.start == !out_open_q[carrier_index_t'(head.carrier)]);

  // Closes owed a carrier: its burst has ended on the input and its close has not left. The
  // plan starts a carrier's next burst only after that close, which keeps the closes in the
  // carrier's order, because a close without a beat passes the FIFO.
  logic           [Carriers-1:0] in_open_q;
  logic           [Carriers-1:0] owed_q;
  carrier_index_t                sym_index;
  carrier_index_t                close_index;

  assign sym_index   = carrier_index_t'(sym_i.carrier);
  assign close_index = carrier_index_t'(close_o.carrier);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_open_q <= '0;
      owed_q    <= '0;
    end else begin
      if (close_valid_o) owed_q[close_index] <= 1'b0;
      if (accept) begin
        in_open_q[sym_index] <= sym_i.kind == SymData;
        if (sym_i.kind != SymData) owed_q[sym_index] <= 1'b1;
      end
    end
  end

  a_burst_after_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && !in_open_q[sym_index] |-> !owed_q[sym_index]);

  a_close_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_valid_o |-> owed_q[close_index]);

  a_close_with_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take && head.last |-> close_valid_o && close_o.carrier == head.carrier);

  a_close_with_allow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_valid_o |-> close_allow_i);

  a_allow_held_for_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) last_offered_q |-> close_allow_i);

  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_t'(level) + reserved_q <= credit_t'(CFG.out_depth));

  bank_level_t bank_skew;

  assign bank_skew = bank_level[0] - bank_level[1];

  a_bank_balance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_skew == '0 || bank_skew == bank_level_t'(1) || bank_skew == '1);

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_checks
    a_bank_push_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_push_valid[bank] |-> bank_push_ready[bank]);
  end

  a_silent_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_without_beat |-> silent_ready);

  a_partial_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pack_valid |-> total <= total_t'(SoftLanes + Bits - 1));

  if (CFG.out_depth % Banks != 0 || CFG.out_depth < 2 * MaxBeats) begin : g_depth_check
    $error("out_depth must be even and at least %0d", 2 * MaxBeats);
  end
`endif

endmodule
