// APB4 registers of the LDPC decoder with context push, status pop, counters and interrupt.
module gr_ldpc_regs #(
  parameter  gr_ldpc_pkg::gr_ldpc_cfg_t CFG           = gr_ldpc_pkg::GR_LDPC_CFG,
  parameter  type                       ctx_t         = gr_ldpc_pkg::ctx_t,
  parameter  type                       status_t      = gr_ldpc_pkg::status_t,
  parameter  type                       code_req_t    = gr_ldpc_pkg::code_req_t,
  parameter  type                       code_rsp_t    = gr_ldpc_pkg::code_rsp_t,
  localparam int unsigned               CtxLevelWidth = $clog2(CFG.ctx_depth + 1)
) (
  input  logic                                                clk_i,
  input  logic                                                rst_ni,
  input  logic                                                ready_i,
  // APB4 slave
  input  logic                                                psel_i,
  input  logic                                                penable_i,
  input  logic                                                pwrite_i,
  input  logic              [  gr_ldpc_pkg::ApbAddrWidth-1:0] paddr_i,
  input  logic              [  gr_ldpc_pkg::ApbDataWidth-1:0] pwdata_i,
  input  logic              [gr_ldpc_pkg::ApbDataWidth/8-1:0] pstrb_i,
  input  logic              [                            2:0] pprot_i,
  output logic              [  gr_ldpc_pkg::ApbDataWidth-1:0] prdata_o,
  output logic                                                pready_o,
  output logic                                                pslverr_o,
  // control
  output logic                                                abort_o,
  // context queue
  output logic                                                push_valid_o,
  output ctx_t                                                push_ctx_o,
  output gr_ldpc_pkg::seq_t                                   push_seq_o,
  input  logic                                                push_ready_i,
  output gr_ldpc_pkg::tag_t                                   query_tag_o,
  input  logic                                                query_pending_i,
  input  logic              [              CtxLevelWidth-1:0] ctx_level_i,
  // code table
  output logic                                                code_req_valid_o,
  output code_req_t                                           code_req_o,
  input  code_rsp_t                                           code_rsp_i,
  input  logic                                                code_invalid_i,
  // status words from the output stage
  input  logic                                                status_valid_i,
  output logic                                                status_ready_o,
  input  status_t                                             status_i,
  // events and state
  input  logic                                                discard_i,
  input  logic                                                loading_i,
  input  logic                                                decoding_i,
  input  logic                                                output_busy_i,
  output logic                                                irq_o
);

  import gr_ldpc_pkg::*;

  // REGISTER MAP

  typedef enum logic [ApbAddrWidth-1:0] {
    RegId           = 12'h000,
    RegBuild        = 12'h004,
    RegCtrl         = 12'h008,
    RegState        = 12'h00C,
    RegIrqStatus    = 12'h010,
    RegIrqEnable    = 12'h014,
    RegCtxJob       = 12'h020,
    RegCtxMinsum    = 12'h024,
    RegCtxPush      = 12'h038,
    RegStatPop      = 12'h040,
    RegCntJobs      = 12'h050,
    RegCntRefused   = 12'h054,
    RegCntDiscarded = 12'h058,
    RegCntEarly     = 12'h05C
  } reg_addr_e;

  // The code table takes the eight words from this base.
  localparam logic [ApbAddrWidth-1:0] CodeBase = 12'h100;
  localparam int unsigned CodeIndexWidth = 3;

  localparam logic [ApbDataWidth-1:0] IdValue = {IdTag, VersionMajor, VersionMinor};
  localparam int unsigned IrqBits = 4;
  localparam int unsigned IrqStatusReady = 0;
  localparam int unsigned IrqPushRefused = 1;
  localparam int unsigned IrqFrameDiscarded = 2;
  localparam int unsigned IrqCodeInvalid = 3;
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
  logic  local_mapped;
  logic  code_access;
  logic  error;
  word_t read_data;
  logic  write_ok;

  logic  push_write;
  logic  push_refused;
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
    local_mapped = 1'b1;
    unique case (paddr_i)
      RegId, RegBuild, RegCtrl, RegState, RegIrqStatus, RegIrqEnable, RegCtxJob, RegCtxMinsum,
          RegCtxPush, RegStatPop, RegCntJobs, RegCntRefused, RegCntDiscarded, RegCntEarly:
      ;
      default: local_mapped = 1'b0;
    endcase
  end

  assign code_access = paddr_i[ApbAddrWidth-1:CodeIndexWidth+2]
      == CodeBase[ApbAddrWidth-1:CodeIndexWidth+2] && paddr_i[1:0] == 2'b00;
  assign write_ok = write && local_mapped && strobe_ok;

  // CODE TABLE ACCESS

  // A write with partial strobes is not forwarded, so it cannot touch the code table.
  assign code_req_valid_o = access && code_access && (!pwrite_i || strobe_ok);
  assign code_req_o = '{
          write: pwrite_i,
          index: code_reg_e'(paddr_i[2+:CodeIndexWidth]),
          wdata: pwdata_i
      };

  // CONTEXT REGISTERS

  ctx_t ctx_q;
  seq_t seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
    end else if (write_ok) begin
      unique case (paddr_i)
        RegCtxJob: begin
          ctx_q.code       <= pwdata_i[0+:CodeSlotWidth];
          ctx_q.iterations <= pwdata_i[8+:IterWidth];
          ctx_q.early_stop <= pwdata_i[16];
          ctx_q.tag        <= pwdata_i[24+:TagWidth];
        end
        RegCtxMinsum: begin
          ctx_q.scale  <= pwdata_i[0+:ScaleWidth];
          ctx_q.offset <= pwdata_i[8+:OffsetWidth];
        end
        default: ;
      endcase
    end
  end

  // CONTEXT PUSH

  // A refused push changes nothing but its counter and flag, so the sequence number skips no value.
  assign query_tag_o  = ctx_q.tag;
  assign push_write   = write_ok && paddr_i == RegCtxPush;
  assign push_valid_o = push_write && push_ready_i && !query_pending_i;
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

  // INTERRUPT

  logic [IrqBits-1:0] irq_sticky_q;
  logic [IrqBits-1:0] irq_enable_q;
  logic [IrqBits-1:0] irq_status;
  logic [IrqBits-1:0] irq_set;
  logic [IrqBits-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IrqPushRefused] = push_refused;
    irq_set[IrqFrameDiscarded] = discard_i;
    irq_set[IrqCodeInvalid] = code_invalid_i;
    irq_clear = (write_ok && paddr_i == RegIrqStatus) ? pwdata_i[IrqBits-1:0] : '0;
    irq_clear[IrqStatusReady] = 1'b0;
  end

  // A flag raised in the cycle it is cleared stays set, so no event is lost.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_sticky_q <= '0;
      irq_enable_q <= '0;
    end else begin
      irq_sticky_q <= (irq_sticky_q & ~irq_clear) | irq_set;
      if (write_ok && paddr_i == RegIrqEnable) irq_enable_q <= pwdata_i[IrqBits-1:0];
    end
  end

  always_comb begin
    irq_status = irq_sticky_q;
    irq_status[IrqStatusReady] = status_valid;
  end

  assign irq_o = (irq_status & irq_enable_q) != '0;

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
        read_data[6:0]   = 7'(CFG.lanes);
        read_data[15:8]  = 8'(CFG.ctx_depth);
        read_data[23:16] = 8'(CFG.status_depth);
        read_data[31:24] = 8'(CFG.code_slots);
      end
      RegState: begin
        read_data[4:0]  = 5'(ctx_level_i);
        read_data[12:8] = 5'(status_level);
        read_data[16]   = loading_i;
        read_data[17]   = decoding_i;
        read_data[18]   = output_busy_i;
      end
      RegIrqStatus:    read_data[IrqBits-1:0] = irq_status;
      RegIrqEnable:    read_data[IrqBits-1:0] = irq_enable_q;
      RegCtxJob: begin
        read_data[0+:CodeSlotWidth] = ctx_q.code;
        read_data[8+:IterWidth]     = ctx_q.iterations;
        read_data[16]               = ctx_q.early_stop;
        read_data[24+:TagWidth]     = ctx_q.tag;
      end
      RegCtxMinsum: begin
        read_data[0+:ScaleWidth]  = ctx_q.scale;
        read_data[8+:OffsetWidth] = ctx_q.offset;
      end
      RegStatPop:      read_data = status_head;
      RegCntJobs:      read_data = cnt_jobs_q;
      RegCntRefused:   read_data = cnt_refused_q;
      RegCntDiscarded: read_data = cnt_discarded_q;
      RegCntEarly:     read_data = cnt_early_q;
      default: begin
        if (code_access) read_data = code_rsp_i.rdata;
      end
    endcase
  end

  // RESPONSE

  assign error = access && (code_access ? (pwrite_i && !strobe_ok) || code_rsp_i.error
      : !local_mapped || (pwrite_i && !strobe_ok) || push_refused || pop_empty);
  assign pslverr_o = error;
  assign prdata_o = (read && !error) ? read_data : '0;

  // ASSERTIONS

`ifndef SYNTHESIS
  logic apb_setup;
  logic apb_holding;
  logic status_waiting;
  logic [ApbAddrWidth+ApbDataWidth+ApbDataWidth/8:0] apb_request;

  assign apb_setup = psel_i && !penable_i;
  assign apb_holding = psel_i && !(penable_i && pready_o);
  assign status_waiting = status_valid_i && !status_ready_o;
  assign apb_request = {paddr_i, pwrite_i, pwdata_i, pstrb_i};

  a_ready_out_of_reset :
  assert property (@(posedge clk_i) pready_o == rst_ni);

  a_apb_enable_with_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i);

  a_apb_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_setup |=> psel_i && penable_i);

  a_apb_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_holding |=> $stable(apb_request));

  a_push_only_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_o |-> push_ready_i && !query_pending_i);

  a_push_only_on_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_o |-> push_write);

  a_abort_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_o |=> !abort_o);

  a_error_only_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> access);

  a_code_only_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) code_req_valid_o |-> access);

  a_status_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_waiting |=> status_valid_i);

  a_status_data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_waiting |=> $stable(status_i));

  a_status_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(status_level) <= CFG.status_depth);

  if (CFG.status_depth > 31 || CFG.ctx_depth > 31) begin : g_level_check
    $error("queue levels must fit the 5-bit STATE fields");
  end
`endif

endmodule
