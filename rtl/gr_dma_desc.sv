// Descriptor fetch from the ring, job slot allocation and job push into the context queue.
module gr_dma_desc #(
  parameter gr_ctc_pkg::gr_ctc_cfg_t CFG   = gr_ctc_pkg::GR_CFG_GATEWAY,
  parameter type                     ctx_t = gr_ctc_pkg::ctx_t
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic                             abort_i,
  input  logic                             quiesce_i,
  // ring registers
  input  logic                             ring_enable_i,
  input  logic                      [63:6] ring_base_i,
  input  logic                      [ 8:0] ring_size_i,
  input  gr_ctc_pkg::ring_index_t          ring_head_i,
  input  logic                             ring_reset_i,
  output gr_ctc_pkg::ring_index_t          ring_tail_o,
  output gr_ctc_pkg::ring_index_t          desc_error_index_o,
  output logic                             desc_error_o,
  // descriptor reads
  output logic                             ar_valid_o,
  input  logic                             ar_ready_i,
  output gr_ctc_pkg::dma_addr_req_t        ar_req_o,
  input  logic                             r_valid_i,
  input  gr_ctc_pkg::dma_rd_beat_t         r_beat_i,
  // slot table
  output logic                             slot_wr_valid_o,
  output gr_ctc_pkg::slot_t                slot_wr_index_o,
  output gr_ctc_pkg::dma_slot_t            slot_wr_o,
  input  logic                             free_i,
  // context queue
  output logic                             push_valid_o,
  input  logic                             push_ready_i,
  output ctx_t                             push_ctx_o,
  output gr_ctc_pkg::seq_t                 push_seq_o
);

  import gr_ctc_pkg::*;

  localparam int unsigned BeatIndexWidth = $clog2(DescBeats);
  localparam int unsigned TakenWidth = $clog2(DmaSlots + 1);
  localparam int unsigned EntryBeats = 64 / AxiBeatBytes;

  typedef logic [BeatIndexWidth-1:0] beat_index_t;
  typedef logic [TakenWidth-1:0] taken_t;

  typedef enum logic [1:0] {
    DescIdle,     // waiting for an entry and a free slot
    DescAddress,  // read address offered
    DescData,     // beats returning
    DescPush      // job offered to the context queue
  } desc_state_e;

  // Descriptor beat numbers
  localparam beat_index_t BeatContext = 0;  // CTX_N, CTX_P01, CTX_P23, CTX_MASK
  localparam beat_index_t BeatMode = 1;  // CTX_CFG, CTX_MODE, input address
  localparam beat_index_t BeatOutput = 2;  // input length, output address
  localparam beat_index_t BeatStatus = 3;  // status address, POST

  desc_state_e   state_q;
  beat_index_t   beat_q;
  logic          error_q;  // a beat of the fetch failed
  logic          cancel_q;  // ring reset during the fetch
  ring_index_t   tail_q;
  ring_index_t   fetch_index_q;
  ring_index_t   error_index_q;
  slot_t         alloc_q;
  taken_t        taken_q;
  seq_t          seq_q;
  dma_addr_req_t ar_req_q;
  ctx_t          ctx_q;
  dma_slot_t     entry_q;

  // FETCH CONTROL

  ring_index_t   index_mask;
  ring_index_t   tail_next;
  logic          fetch;
  logic          ar_take;
  logic          beat_take;
  logic          last_beat;
  logic          fetch_error;
  logic          push_take;

  assign index_mask = ring_index_t'(ring_size_i - 1'b1);
  assign tail_next = (tail_q + 1'b1) & index_mask;

  assign fetch = state_q == DescIdle && ring_enable_i && ring_size_i != '0 && !quiesce_i
                 && !ring_reset_i && tail_q != ring_head_i && taken_q < taken_t'(DmaSlots);
  assign ar_take = ar_valid_o && ar_ready_i;
  assign beat_take = state_q == DescData && r_valid_i;
  assign last_beat = beat_take && beat_q == BeatStatus;
  assign fetch_error = error_q || r_beat_i.error;
  assign push_take = push_valid_o && push_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= DescIdle;
      beat_q        <= '0;
      error_q       <= 1'b0;
      cancel_q      <= 1'b0;
      fetch_index_q <= '0;
    end else begin
      unique case (state_q)
        DescIdle: begin
          if (fetch) begin
            state_q       <= DescAddress;
            fetch_index_q <= tail_q;
            beat_q        <= '0;
            error_q       <= 1'b0;
            cancel_q      <= 1'b0;
          end
        end
        DescAddress: if (ar_take) state_q <= DescData;
        DescData: begin
          if (beat_take) begin
            beat_q  <= beat_q + 1'b1;
            error_q <= fetch_error;
          end
          if (last_beat) state_q <= (fetch_error || cancel_q || ring_reset_i) ? DescIdle : DescPush;
        end
        DescPush: if (push_take || ring_reset_i) state_q <= DescIdle;
        default: state_q <= DescIdle;
      endcase
      if (ring_reset_i && state_q != DescIdle) cancel_q <= 1'b1;
    end
  end

  // A ring reset drops the fetch in progress, because the entry it read belongs to the old ring.
  // The read itself still completes on the bus.

  // READ REQUEST

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_req_q <= '0;
    end else if (fetch) begin
      ar_req_q.addr <= beat_addr_t'({ring_base_i + 58'(tail_q), 2'b00});
      ar_req_q.len  <= AxiLenWidth'(EntryBeats - 1);
    end
  end

  assign ar_valid_o = state_q == DescAddress;
  assign ar_req_o   = ar_req_q;

  // FIELD CAPTURE

  // Fields are staged as the beats arrive and used only when every beat returned OKAY.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q   <= '0;
      entry_q <= '0;
    end else if (beat_take) begin
      unique case (beat_q)
        BeatContext: begin
          ctx_q.n    <= r_beat_i.data[LenWidth-1:0];
          ctx_q.p0   <= r_beat_i.data[32+:CoupleWidth];
          ctx_q.p1   <= r_beat_i.data[48+:CoupleWidth];
          ctx_q.p2   <= r_beat_i.data[64+:CoupleWidth];
          ctx_q.p3   <= r_beat_i.data[80+:CoupleWidth];
          ctx_q.mask <= r_beat_i.data[96+:MaskWidth];
        end
        BeatMode: begin
          ctx_q.mask_len   <= r_beat_i.data[0+:MaskLenWidth];
          ctx_q.iterations <= r_beat_i.data[8+:IterWidth];
          ctx_q.scale      <= r_beat_i.data[16+:ScaleWidth];
          ctx_q.windows    <= r_beat_i.data[24+:WinCountWidth];
          ctx_q.log_map    <= r_beat_i.data[32];
          ctx_q.crc_mode   <= r_beat_i.data[34:33];
          ctx_q.early_stop <= r_beat_i.data[35];
          ctx_q.reencode   <= 1'b0;
          ctx_q.tag        <= '0;
          entry_q.in_addr  <= r_beat_i.data[127:68];
        end
        BeatOutput: begin
          entry_q.in_len   <= r_beat_i.data[DmaLenWidth-1:0];
          entry_q.out_addr <= r_beat_i.data[127:68];
        end
        BeatStatus: begin
          entry_q.status_addr <= r_beat_i.data[63:4];
          entry_q.post        <= r_beat_i.data[64];
        end
        default: ;
      endcase
    end
  end

  // JOB PUSH

  // The context queue takes no push in an abort cycle, so the job waits one cycle and is not
  // dropped by that abort.
  assign push_valid_o = state_q == DescPush && !abort_i && !ring_reset_i;

  always_comb begin
    push_ctx_o          = ctx_q;
    push_ctx_o.tag      = tag_t'(alloc_q);
    push_ctx_o.reencode = 1'b0;
  end

  assign push_seq_o      = seq_q;

  assign slot_wr_valid_o = push_take;
  assign slot_wr_index_o = alloc_q;
  assign slot_wr_o       = entry_q;

  // RING TAIL, SLOTS AND SEQUENCE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q  <= '0;
      alloc_q <= '0;
      taken_q <= '0;
      seq_q   <= '0;
    end else begin
      if (ring_reset_i) begin
        tail_q <= '0;
      end else if (push_take) begin
        tail_q <= tail_next;
      end
      if (push_take) begin
        alloc_q <= alloc_q + 1'b1;
        seq_q   <= seq_q + 1'b1;
      end
      if (push_take != free_i) taken_q <= push_take ? taken_q + 1'b1 : taken_q - 1'b1;
    end
  end

  assign ring_tail_o  = tail_q;

  // DESCRIPTOR ERROR

  assign desc_error_o = last_beat && fetch_error && !cancel_q && !ring_reset_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_index_q <= '0;
    end else if (desc_error_o) begin
      error_index_q <= fetch_index_q;
    end
  end

  assign desc_error_index_o = error_index_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_req_o
  ));

  a_push_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_o && !push_ready_i |=> abort_i || ring_reset_i || (push_valid_o && $stable(
      {push_ctx_o, push_seq_o}
  )));

  a_beats_in_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> state_q == DescData)
  else $error("descriptor beat with no fetch outstanding");

  a_last_beat_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_take |-> r_beat_i.last == last_beat);

  a_taken_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken_q <= taken_t'(DmaSlots));

  a_free_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_i |-> taken_q != '0)
  else $error("slot freed while none is taken");

  a_push_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_o |-> taken_q < taken_t'(DmaSlots));

  a_sized_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != DescIdle |-> ring_size_i != '0)
  else $error("descriptor fetch before a ring size was written");

  a_tail_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_enable_i |-> (tail_q & ~index_mask) == '0);

  if (CFG.ctx_depth < DmaSlots) begin : g_config_check
    $error("the context queue must hold every job slot");
  end
`endif

endmodule
