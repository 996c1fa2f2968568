// APB4 register file with context push, status pop, counters and interrupt.
module gr_apb_regs #(
  parameter  gr_ctc_pkg::gr_ctc_cfg_t CFG           = gr_ctc_pkg::GR_CFG_UNIT,
  parameter  type                     ctx_t         = gr_ctc_pkg::ctx_t,
  parameter  type                     status_t      = gr_ctc_pkg::status_t,
  localparam int unsigned             CtxLevelWidth = $clog2(CFG.ctx_depth + 1)
) (
  input  logic                                              clk_i,
  input  logic                                              rst_ni,
  input  logic                                              ready_i,
  // APB4 slave
  input  logic                                              psel_i,
  input  logic                                              penable_i,
  input  logic                                              pwrite_i,
  input  logic             [  gr_ctc_pkg::ApbAddrWidth-1:0] paddr_i,
  input  logic             [  gr_ctc_pkg::ApbDataWidth-1:0] pwdata_i,
  input  logic             [gr_ctc_pkg::ApbDataWidth/8-1:0] pstrb_i,
  input  logic             [                           2:0] pprot_i,
  output logic             [  gr_ctc_pkg::ApbDataWidth-1:0] prdata_o,
  output logic                                              pready_o,
  output logic                                              pslverr_o,
  // context queue
  output logic                                              push_valid_o,
  output ctx_t                                              push_ctx_o,
  output gr_ctc_pkg::seq_t                                  push_seq_o,
  input  logic                                              push_ready_i,
  input  logic                                              push_tag_pending_i,
  input  logic             [             CtxLevelWidth-1:0] ctx_level_i,
  // status words from the output stage
  input  logic                                              status_valid_i,
  output logic                                              status_ready_o,
  input  status_t                                           status_i,
  // control and events
  output logic                                              abort_o,
  input  logic                                              discard_i,
  input  logic                                              loading_i,
  input  logic                                              decoding_i,
  input  logic                                              output_busy_i,
  input  logic                                              encoder_busy_i,
  // descriptor ring, gateway build only
  output logic                                              ring_enable_o,
  output logic                                              quiesce_o,
  output logic             [                          63:6] ring_base_o,
  output logic             [                           8:0] ring_size_o,
  output logic             [                           7:0] ring_head_o,
  output logic                                              ring_reset_o,
  input  logic             [                           7:0] ring_tail_i,
  input  logic             [                           7:0] desc_error_index_i,
  input  logic                                              desc_error_i,
  input  logic                                              dma_idle_i,
  output logic                                              irq_o
);

  import gr_ctc_pkg::*;

  // REGISTER MAP

  typedef enum logic [ApbAddrWidth-1:0] {
    RegId           = 12'h000,
    RegBuild        = 12'h004,
    RegCtrl         = 12'h008,
    RegState        = 12'h00C,
    RegIrqStatus    = 12'h010,
    RegIrqEnable    = 12'h014,
    RegCtxN         = 12'h020,
    RegCtxP01       = 12'h024,
    RegCtxP23       = 12'h028,
    RegCtxMask      = 12'h02C,
    RegCtxCfg       = 12'h030,
    RegCtxMode      = 12'h034,
    RegCtxPush      = 12'h038,
    RegStatPop      = 12'h040,
    RegCntJobs      = 12'h050,
    RegCntRefused   = 12'h054,
    RegCntDiscarded = 12'h058,
    RegCntEarly     = 12'h05C,
    RegRingBaseLo   = 12'h080,
    RegRingBaseHi   = 12'h084,
    RegRingSize     = 12'h088,
    RegRingHead     = 12'h08C,
    RegRingTail     = 12'h090,
    RegDescError    = 12'h094
  } reg_addr_e;

  localparam logic [ApbDataWidth-1:0] IdValue = {16'h4752, VersionMajor, VersionMinor};
  localparam int unsigned IrqBits = 4;
  localparam int unsigned IrqStatusReady = 0;
  localparam int unsigned IrqPushRefused = 1;
  localparam int unsigned IrqBurstDiscarded = 2;
  localparam int unsigned IrqDescError = 3;
  localparam int unsigned StatusLevelWidth = $clog2(CFG.status_depth + 1);

  typedef logic [ApbDataWidth-1:0] word_t;

  function automatic word_t count_next(word_t count, logic clear, logic event_hit);
    word_t base;
    base = clear ? '0 : count;
    return (event_hit && base != '1) ? base + 1'b1 : base;
  endfunction

  // ACCESS DECODE

  logic  access;
  logic  write;
  logic  read;
  logic  strobe_ok;
  logic  mapped;
  logic  error;
  word_t read_data;
  logic  write_ok;

  logic  push_write;
  logic  push_refused;
  logic  ring_refused;
  logic  pop_read;
  logic  pop_empty;

  logic  unused_prot;

  assign unused_prot = ^pprot_i;
  assign pready_o    = ready_i;
  assign access      = psel_i && penable_i && pready_o;
  assign write       = access && pwrite_i;
  assign read        = access && !pwrite_i;
  assign strobe_ok   = pstrb_i == '1;

  always_comb begin
    mapped = 1'b1;
    unique case (paddr_i)
      RegId, RegBuild, RegCtrl, RegState, RegIrqStatus, RegIrqEnable, RegCtxN, RegCtxP01,
          RegCtxP23, RegCtxMask, RegCtxCfg, RegCtxMode, RegCtxPush, RegStatPop, RegCntJobs,
          RegCntRefused, RegCntDiscarded, RegCntEarly, RegRingBaseLo, RegRingBaseHi,
          RegRingSize, RegRingHead, RegRingTail, RegDescError:
      ;
      default: mapped = 1'b0;
    endcase
  end

  assign write_ok = write && mapped && strobe_ok && !ring_refused;

  // CONTEXT REGISTERS

  ctx_t ctx_q;
  seq_t seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
    end else if (write_ok) begin
      unique case (paddr_i)
        RegCtxN:    ctx_q.n <= pwdata_i[LenWidth-1:0];
        RegCtxP01: begin
          ctx_q.p0 <= pwdata_i[CoupleWidth-1:0];
          ctx_q.p1 <= pwdata_i[16+:CoupleWidth];
        end
        RegCtxP23: begin
          ctx_q.p2 <= pwdata_i[CoupleWidth-1:0];
          ctx_q.p3 <= pwdata_i[16+:CoupleWidth];
        end
        RegCtxMask: ctx_q.mask <= pwdata_i;
        RegCtxCfg: begin
          ctx_q.mask_len   <= pwdata_i[MaskLenWidth-1:0];
          ctx_q.iterations <= pwdata_i[8+:IterWidth];
          ctx_q.scale      <= pwdata_i[16+:ScaleWidth];
          ctx_q.windows    <= pwdata_i[24+:WinCountWidth];
        end
        RegCtxMode: begin
          ctx_q.log_map    <= pwdata_i[0];
          ctx_q.crc_mode   <= pwdata_i[2:1];
          ctx_q.early_stop <= pwdata_i[3];
          ctx_q.reencode   <= pwdata_i[4];
          ctx_q.tag        <= pwdata_i[8+:TagWidth];
        end
        default:    ;
      endcase
    end
  end

  // CONTEXT PUSH

  // A refused push changes nothing but its counter and flag, so the sequence number skips no value.
  assign push_write   = write_ok && paddr_i == RegCtxPush;
  assign push_valid_o = push_write && push_ready_i && !push_tag_pending_i;
  assign push_refused = push_write && !push_valid_o;
  assign push_ctx_o   = ctx_q;
  assign push_seq_o   = seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (push_valid_o) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  // STATUS FIFO

  logic                           status_valid;
  logic                           status_pop;
  status_t                        status_head;
  logic    [StatusLevelWidth-1:0] status_level;

  gr_fifo #(
    .data_t(status_t),
    .DEPTH (CFG.status_depth)
  ) u_status_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(status_valid_i),
    .push_ready_o(status_ready_o),
    .push_data_i (status_i),
    .pop_valid_o (status_valid),
    .pop_ready_i (status_pop),
    .pop_data_o  (status_head),
    .level_o     (status_level)
  );

  assign pop_read   = read && paddr_i == RegStatPop;
  assign pop_empty  = pop_read && !status_valid;
  assign status_pop = pop_read && status_valid;

  // CONTROL

  logic abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= write_ok && paddr_i == RegCtrl && pwdata_i[0];
    end
  end

  assign abort_o = abort_q;

  // DESCRIPTOR RING

  logic        ring_enable_q;
  logic [63:6] ring_base_q;
  logic [ 8:0] ring_size_q;
  logic [ 7:0] ring_head_q;

  if (CFG.has_dma) begin : g_ring
    logic       quiesce_q;
    logic       ring_reset_q;
    logic       ring_setup;
    logic       size_legal;
    logic [7:0] size_code;  // size / 2
    logic [7:0] index_mask;

    // Base and size stay fixed while the ring runs, and only a power of two from 2 to 256 is a
    // legal size. A refused write completes with PSLVERR and changes nothing.
    assign ring_setup = paddr_i == RegRingBaseLo || paddr_i == RegRingBaseHi
        || paddr_i == RegRingSize;
    assign size_code = pwdata_i[8:1];
    assign size_legal = pwdata_i[ApbDataWidth-1:9] == '0 && !pwdata_i[0] && size_code != '0
        && (size_code & (size_code - 1'b1)) == '0;
    assign ring_refused = write && pstrb_i == '1 && ring_setup
        && (ring_enable_q || (paddr_i == RegRingSize && !size_legal));
    assign index_mask = 8'(ring_size_q - 1'b1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        quiesce_q     <= 1'b0;
        ring_reset_q  <= 1'b0;
        ring_enable_q <= 1'b0;
        ring_base_q   <= '0;
        ring_size_q   <= '0;
        ring_head_q   <= '0;
      end else begin
        quiesce_q    <= write_ok && paddr_i == RegCtrl && pwdata_i[2];
        ring_reset_q <= write_ok && paddr_i == RegRingSize;
        if (desc_error_i) begin
          ring_enable_q <= 1'b0;
        end else if (write_ok && paddr_i == RegCtrl) begin
          ring_enable_q <= pwdata_i[1];
        end
        if (write_ok) begin
          unique case (paddr_i)
            RegRingBaseLo: ring_base_q[31:6] <= pwdata_i[31:6];
            RegRingBaseHi: ring_base_q[63:32] <= pwdata_i;
            RegRingSize: begin
              ring_size_q <= pwdata_i[8:0];
              ring_head_q <= '0;
            end
            RegRingHead: ring_head_q <= pwdata_i[7:0] & index_mask;
            default: ;
          endcase
        end
      end
    end

    assign quiesce_o    = quiesce_q;
    assign ring_reset_o = ring_reset_q;

  end else begin : g_no_ring
    logic unused_dma;

    assign unused_dma    = ^{ring_tail_i, desc_error_index_i, desc_error_i, dma_idle_i};
    assign quiesce_o     = 1'b0;
    assign ring_reset_o  = 1'b0;
    assign ring_refused  = 1'b0;
    assign ring_enable_q = 1'b0;
    assign ring_base_q   = '0;
    assign ring_size_q   = '0;
    assign ring_head_q   = '0;
  end

  assign ring_enable_o = ring_enable_q;
  assign ring_base_o   = ring_base_q;
  assign ring_size_o   = ring_size_q;
  assign ring_head_o   = ring_head_q;

  // INTERRUPT

  logic [IrqBits-1:0] irq_sticky_q;
  logic [IrqBits-1:0] irq_enable_q;
  logic [IrqBits-1:0] irq_status;
  logic [IrqBits-1:0] irq_set;
  logic [IrqBits-1:0] irq_clear;
  logic               irq_q;

  always_comb begin
    irq_set = '0;
    irq_set[IrqPushRefused] = push_refused;
    irq_set[IrqBurstDiscarded] = discard_i;
    irq_set[IrqDescError] = CFG.has_dma && desc_error_i;
    irq_clear = (write_ok && paddr_i == RegIrqStatus) ? pwdata_i[IrqBits-1:0] : '0;
    irq_clear[IrqStatusReady] = 1'b0;
  end

  // A flag raised in the cycle it is cleared stays set, so no event is lost.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_sticky_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_sticky_q <= (irq_sticky_q & ~irq_clear) | irq_set;
      if (write_ok && paddr_i == RegIrqEnable) irq_enable_q <= pwdata_i[IrqBits-1:0];
      irq_q <= (irq_status & irq_enable_q) != '0;
    end
  end

  always_comb begin
    irq_status = irq_sticky_q;
    irq_status[IrqStatusReady] = status_valid;
  end

  assign irq_o = irq_q;

  // COUNTERS

  word_t cnt_jobs_q;
  word_t cnt_refused_q;
  word_t cnt_discarded_q;
  word_t cnt_early_q;
  logic  status_posted;

  assign status_posted = status_valid_i && status_ready_o;

  // A write clears a counter before the event of the same cycle is counted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_jobs_q      <= '0;
      cnt_refused_q   <= '0;
      cnt_discarded_q <= '0;
      cnt_early_q     <= '0;
    end else begin
      cnt_jobs_q <= count_next(cnt_jobs_q, write_ok && paddr_i == RegCntJobs, status_posted);
      cnt_refused_q <= count_next(
          cnt_refused_q, write_ok && paddr_i == RegCntRefused, push_refused
      );
      cnt_discarded_q <= count_next(
          cnt_discarded_q, write_ok && paddr_i == RegCntDiscarded, discard_i
      );
      cnt_early_q <= count_next(
          cnt_early_q, write_ok && paddr_i == RegCntEarly, status_posted && status_i.early_stop
      );
    end
  end

  // READ DATA

  always_comb begin
    read_data = '0;
    unique case (paddr_i)
      RegId:           read_data = IdValue;
      RegBuild: begin
        read_data[4:0]   = 5'(CFG.windows);
        read_data[8]     = CFG.has_encoder;
        read_data[9]     = CFG.has_dma;
        read_data[23:16] = 8'(CFG.ctx_depth);
        read_data[31:24] = 8'(CFG.status_depth);
      end
      RegState: begin
        read_data[6:0]  = 7'(ctx_level_i);
        read_data[12:8] = 5'(status_level);
        read_data[16]   = loading_i;
        read_data[17]   = decoding_i;
        read_data[18]   = output_busy_i;
        read_data[19]   = encoder_busy_i;
        read_data[20]   = ring_enable_q;
        read_data[21]   = CFG.has_dma && dma_idle_i;
      end
      RegIrqStatus:    read_data[IrqBits-1:0] = irq_status;
      RegIrqEnable:    read_data[IrqBits-1:0] = irq_enable_q;
      RegCtxN:         read_data[LenWidth-1:0] = ctx_q.n;
      RegCtxP01: begin
        read_data[CoupleWidth-1:0] = ctx_q.p0;
        read_data[16+:CoupleWidth] = ctx_q.p1;
      end
      RegCtxP23: begin
        read_data[CoupleWidth-1:0] = ctx_q.p2;
        read_data[16+:CoupleWidth] = ctx_q.p3;
      end
      RegCtxMask:      read_data = ctx_q.mask;
      RegCtxCfg: begin
        read_data[MaskLenWidth-1:0]  = ctx_q.mask_len;
        read_data[8+:IterWidth]      = ctx_q.iterations;
        read_data[16+:ScaleWidth]    = ctx_q.scale;
        read_data[24+:WinCountWidth] = ctx_q.windows;
      end
      RegCtxMode: begin
        read_data[0]           = ctx_q.log_map;
        read_data[2:1]         = ctx_q.crc_mode;
        read_data[3]           = ctx_q.early_stop;
        read_data[4]           = ctx_q.reencode;
        read_data[8+:TagWidth] = ctx_q.tag;
      end
      RegStatPop:      read_data = status_head;
      RegCntJobs:      read_data = cnt_jobs_q;
      RegCntRefused:   read_data = cnt_refused_q;
      RegCntDiscarded: read_data = cnt_discarded_q;
      RegCntEarly:     read_data = cnt_early_q;
      RegRingBaseLo:   read_data[31:6] = ring_base_q[31:6];
      RegRingBaseHi:   read_data = ring_base_q[63:32];
      RegRingSize:     read_data[8:0] = ring_size_q;
      RegRingHead:     read_data[7:0] = ring_head_q;
      RegRingTail:     read_data[7:0] = CFG.has_dma ? ring_tail_i : '0;
      RegDescError:    read_data[7:0] = CFG.has_dma ? desc_error_index_i : '0;
      default:         ;
    endcase
  end

  // RESPONSE

  assign error = access && (!mapped || (pwrite_i && !strobe_ok) || push_refused || pop_empty
      || ring_refused);
  assign pslverr_o = error;
  assign prdata_o = (read && !error) ? read_data : '0;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_ready_out_of_reset :
  assert property (@(posedge clk_i) pready_o == rst_ni);

  a_push_only_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_o |-> push_ready_i && !push_tag_pending_i);

  a_abort_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_o |=> !abort_o);

  a_error_only_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> access);

  a_status_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(status_level) <= CFG.status_depth);

  a_ring_size_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ring_size_o) && !ring_size_o[0]);

  a_ring_head_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_size_o == '0 || 9'(ring_head_o) < ring_size_o);

  a_ring_reset_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_reset_o |=> !ring_reset_o);
`endif

endmodule
