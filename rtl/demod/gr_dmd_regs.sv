// APB4 registers of the demodulator: settings, plan push, status FIFO, counters and interrupt.
module gr_dmd_regs #(
  parameter  gr_dmd_pkg::gr_dmd_cfg_t CFG           = gr_dmd_pkg::GR_DMD_CFG,
  parameter  type                     plan_entry_t  = gr_dmd_pkg::plan_entry_t,
  parameter  type                     status_t      = gr_dmd_pkg::status_t,
  parameter  type                     settings_t    = gr_dmd_pkg::settings_t,
  parameter  type                     noise_write_t = gr_dmd_pkg::noise_write_t,
  localparam int unsigned             LevelWidth    = $clog2(CFG.status_depth + 1),
  localparam int unsigned             OutLevelWidth = $clog2(CFG.out_depth + 1)
) (
  input logic clk_i,
  input logic rst_ni,
  // APB4 slave
  input logic psel_i,
  input logic penable_i,
  input logic pwrite_i,
  input logic [gr_dmd_pkg::ApbAddrWidth-1:0] paddr_i,
  input logic [gr_dmd_pkg::ApbDataWidth-1:0] pwdata_i,
  input logic [gr_dmd_pkg::ApbDataWidth/8-1:0] pstrb_i,
  input logic [2:0] pprot_i,
  output logic [gr_dmd_pkg::ApbDataWidth-1:0] prdata_o,
  output logic pslverr_o,
  // settings of every unit
  output settings_t settings_o,
  // plan push
  output logic push_valid_o,
  input logic push_ready_i,
  output plan_entry_t push_entry_o,
  // status FIFO
  input logic status_valid_i,
  output logic status_ready_o,
  input status_t status_i,
  output logic [LevelWidth-1:0] status_level_o,
  // carrier events and state
  input logic [gr_dmd_pkg::MaxCarriers-1:0] rate_error_set_i,
  output logic [gr_dmd_pkg::MaxCarriers-1:0] rate_error_o,
  input logic [gr_dmd_pkg::MaxCarriers-1:0] superframe_set_i,
  input logic [gr_dmd_pkg::MaxCarriers-1:0][gr_dmd_pkg::IndexWidth-1:0] sf_count_i,
  input logic [gr_dmd_pkg::MaxCarriers-1:0][gr_dmd_pkg::IndexWidth-1:0] sample_count_i,
  input logic [gr_dmd_pkg::MaxCarriers-1:0][2:0] plan_level_i,
  input logic [gr_dmd_pkg::MaxCarriers-1:0][gr_dmd_pkg::NoiseWidth-1:0] noise_floor_i,
  output logic noise_write_valid_o,
  output noise_write_t noise_write_o,
  input logic [OutLevelWidth-1:0] out_level_i,
  input logic acq_busy_i,
  input logic [6:0] acq_queue_level_i,
  output logic irq_o
);

  import gr_dmd_pkg::*;

  // REGISTER MAP

  typedef logic [ApbAddrWidth-3:0] word_addr_t;  // byte offset / 4

  localparam word_addr_t RegId = 10'h000;
  localparam word_addr_t RegBuild = 10'h001;
  localparam word_addr_t RegCtrl = 10'h002;
  localparam word_addr_t RegCarrierEn = 10'h003;
  localparam word_addr_t RegIrqStatus = 10'h004;
  localparam word_addr_t RegIrqEnable = 10'h005;
  localparam word_addr_t RegState = 10'h006;
  localparam word_addr_t RegRateError = 10'h007;
  localparam word_addr_t RegSfFlags = 10'h008;
  localparam word_addr_t RegThreshold = 10'h009;
  localparam word_addr_t RegNoiseHold = 10'h00A;
  localparam word_addr_t RegTimingLoop = 10'h00B;
  localparam word_addr_t RegPhaseLoop = 10'h00C;
  localparam word_addr_t RegPlanStart = 10'h010;
  localparam word_addr_t RegPlanCfg = 10'h011;
  localparam word_addr_t RegPlanData = 10'h012;
  localparam word_addr_t RegPlanPush = 10'h013;
  localparam word_addr_t RegPlanLevel0 = 10'h014;
  localparam word_addr_t RegPlanLevel1 = 10'h015;
  localparam word_addr_t RegPreLen = 10'h018;  // four words
  localparam word_addr_t RegStatus = 10'h01C;  // four words
  localparam word_addr_t RegStatusPop = 10'h020;
  localparam word_addr_t RegCount = 10'h028;  // one word a result, then CNT_REFUSED
  localparam word_addr_t RegSfCount = 10'h040;  // one word a carrier
  localparam word_addr_t RegSampleCount = 10'h050;
  localparam word_addr_t RegNoiseFloor = 10'h080;
  localparam word_addr_t RegMfCoef = 10'h0C0;  // MfCoefs words
  localparam word_addr_t RegPreSym = 10'h100;  // four words a preamble

  localparam int unsigned PreSymWords = PreambleMax / 16;
  localparam int unsigned Counters = Results + 1;
  localparam int unsigned CountRefused = Results;
  localparam int unsigned LevelsPerWord = 8;

  localparam logic [ApbDataWidth-1:0] IdValue = {IdTag, VersionMajor, VersionMinor};
  localparam logic [MaxCarriers-1:0] CarrierMask = MaxCarriers'((33'(1) << CFG.carriers) - 1);

  localparam int unsigned IrqBits = 4;
  localparam int unsigned IrqStatusReady = 0;
  localparam int unsigned IrqPushRefused = 1;
  localparam int unsigned IrqRateError = 2;
  localparam int unsigned IrqSuperframe = 3;

  localparam logic [MfShiftWidth-1:0] MfShiftReset = 4'd6;
  localparam logic [3:0] NoiseShiftReset = 4'd8;
  localparam logic [LoopShiftWidth-1:0] TimingKpReset = 5'd3;
  localparam logic [LoopShiftWidth-1:0] TimingKiReset = 5'd13;
  localparam logic [LoopShiftWidth-1:0] PhaseKpReset = 5'd8;
  localparam logic [LoopShiftWidth-1:0] PhaseKiReset = 5'd15;
  localparam int unsigned PhaseLimitWidth = 8;
  localparam int unsigned PhaseSoftWidth = 3;

  typedef logic [ApbDataWidth-1:0] word_t;

  // ACCESS DECODE

  word_addr_t       address;
  logic             access;
  logic             write;
  logic             read;
  logic             strobe_ok;
  logic             mapped;
  logic             write_ok;
  logic             error;
  word_t            read_data;
  logic             unused_prot;
  logic       [1:0] unused_byte_addr;

  // Offsets inside the per-carrier and table blocks
  logic             in_pre_len;
  logic             in_status;
  logic             in_count;
  logic             in_sf_count;
  logic             in_sample_count;
  logic             in_noise_floor;
  logic             in_mf_coef;
  logic             in_pre_sym;
  logic       [3:0] block_index;  // carrier, result or table word of the block
  logic       [5:0] coef_index;

  assign unused_prot      = ^pprot_i;
  assign unused_byte_addr = paddr_i[1:0];
  assign address          = paddr_i[ApbAddrWidth-1:2];
  assign access           = psel_i && penable_i;
  assign write            = access && pwrite_i;
  assign read             = access && !pwrite_i;
  assign strobe_ok        = pstrb_i == '1;

  assign in_pre_len       = address[9:2] == RegPreLen[9:2];
  assign in_status        = address[9:2] == RegStatus[9:2];
  assign in_count         = address[9:3] == RegCount[9:3];
  assign in_sf_count      = address[9:4] == RegSfCount[9:4];
  assign in_sample_count  = address[9:4] == RegSampleCount[9:4];
  assign in_noise_floor   = address[9:4] == RegNoiseFloor[9:4];
  assign in_mf_coef       = address[9:5] == RegMfCoef[9:5] && 32'(address[4:0]) < MfCoefs;
  assign in_pre_sym       = address[9:4] == RegPreSym[9:4];
  assign block_index      = address[3:0];
  assign coef_index       = {1'b0, address[4:0]};

  always_comb begin
    mapped = 1'b0;
    unique case (address)
      RegId, RegBuild, RegCtrl, RegCarrierEn, RegIrqStatus, RegIrqEnable, RegState, RegRateError,
          RegSfFlags, RegThreshold, RegNoiseHold, RegTimingLoop, RegPhaseLoop, RegPlanStart,
          RegPlanCfg, RegPlanData, RegPlanPush, RegPlanLevel0, RegPlanLevel1, RegStatusPop:
      mapped = 1'b1;
      default: ;
    endcase
    if (in_pre_len || in_status || in_count || in_sf_count || in_sample_count || in_noise_floor
        || in_mf_coef || in_pre_sym) begin
      mapped = 1'b1;
    end
  end

  // A failing write changes nothing, a refused push included.
  assign write_ok = write && mapped && strobe_ok;

  function automatic logic write_to(word_addr_t target);
    return write_ok && address == target;
  endfunction

  // CONTROL AND LOOP REGISTERS

  logic [MfShiftWidth-1:0] mf_shift_q;
  logic [3:0] noise_shift_q;
  logic [MaxCarriers-1:0] carrier_enable_q;
  logic [ThresholdWidth-1:0] threshold_q;
  logic [MaxCarriers-1:0] noise_hold_q;
  logic [LoopShiftWidth-1:0] timing_kp_q;
  logic [LoopShiftWidth-1:0] timing_ki_q;
  logic [LoopShiftWidth-1:0] phase_kp_q;
  logic [LoopShiftWidth-1:0] phase_ki_q;
  logic [PhaseLimitWidth-1:0] phase_limit_q;
  logic [PhaseSoftWidth-1:0] phase_soft_q;
  logic noise_write;
  logic [MaxCarriers-1:0] noise_write_bit;

  assign noise_write = write_ok && in_noise_floor && 32'(block_index) < CFG.carriers;
  assign noise_write_bit = noise_write ? MaxCarriers'(1) << block_index : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mf_shift_q       <= MfShiftReset;
      noise_shift_q    <= NoiseShiftReset;
      carrier_enable_q <= '0;
      threshold_q      <= '0;
      noise_hold_q     <= '0;
      timing_kp_q      <= TimingKpReset;
      timing_ki_q      <= TimingKiReset;
      phase_kp_q       <= PhaseKpReset;
      phase_ki_q       <= PhaseKiReset;
      phase_limit_q    <= '0;
      phase_soft_q     <= '0;
    end else begin
      if (write_to(RegCtrl)) begin
        mf_shift_q    <= pwdata_i[MfShiftWidth-1:0];
        noise_shift_q <= pwdata_i[11:8];
      end
      if (write_to(RegCarrierEn)) carrier_enable_q <= pwdata_i[MaxCarriers-1:0] & CarrierMask;
      if (write_to(RegThreshold)) threshold_q <= pwdata_i[ThresholdWidth-1:0];
      if (write_to(RegNoiseHold)) begin
        noise_hold_q <= pwdata_i[MaxCarriers-1:0] & CarrierMask;
      end else begin
        noise_hold_q <= noise_hold_q | noise_write_bit;
      end
      if (write_to(RegTimingLoop)) begin
        timing_kp_q <= pwdata_i[LoopShiftWidth-1:0];
        timing_ki_q <= pwdata_i[8+:LoopShiftWidth];
      end
      if (write_to(RegPhaseLoop)) begin
        phase_kp_q <= pwdata_i[LoopShiftWidth-1:0];
        phase_ki_q <= pwdata_i[8+:LoopShiftWidth];
        phase_limit_q <= pwdata_i[16+:PhaseLimitWidth];
        phase_soft_q <= pwdata_i[24+:PhaseSoftWidth];
      end
    end
  end

  assign noise_write_valid_o = noise_write;
  assign noise_write_o = '{carrier: block_index, value: pwdata_i[NoiseWidth-1:0]};

  // TABLES

  logic [Preambles-1:0][SegmentsWidth-1:0] pre_len_q;
  logic [Preambles-1:0][PreSymWords-1:0][ApbDataWidth-1:0] pre_sym_q;
  logic [MfCoefs-1:0][CoefWidth-1:0] mf_coef_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_len_q <= '0;
      pre_sym_q <= '0;
      mf_coef_q <= '0;
    end else if (write_ok) begin
      if (in_pre_len) pre_len_q[block_index[1:0]] <= pwdata_i[SegmentsWidth-1:0];
      if (in_pre_sym) pre_sym_q[block_index[3:2]][block_index[1:0]] <= pwdata_i;
      if (in_mf_coef) mf_coef_q[coef_index] <= pwdata_i[CoefWidth-1:0];
    end
  end

  // PLAN ENTRY REGISTERS

  index_t plan_start_q;
  logic [ApbDataWidth-1:0] plan_cfg_q;
  logic [ApbDataWidth-1:0] plan_data_q;
  logic push_write;
  logic push_refused;

  localparam word_t PlanCfgMask = 32'h00FF_1FFF;
  localparam word_t PlanDataMask = 32'h00FF_3FFF;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_start_q <= '0;
      plan_cfg_q   <= '0;
      plan_data_q  <= '0;
    end else begin
      if (write_to(RegPlanStart)) plan_start_q <= pwdata_i;
      if (write_to(RegPlanCfg)) plan_cfg_q <= pwdata_i & PlanCfgMask;
      if (write_to(RegPlanData)) plan_data_q <= pwdata_i & PlanDataMask;
    end
  end

  assign push_entry_o = '{
          start: plan_start_q,
          carrier: plan_cfg_q[3:0],
          half_window: plan_cfg_q[8:4],
          preamble: plan_cfg_q[10:9],
          modulation: modulation_e'(plan_cfg_q[12:11]),
          data_symbols: plan_data_q[DataWidth-1:0],
          llr_scale: plan_data_q[23:16],
          tag: plan_cfg_q[23:16]
      };

  assign push_write = write_to(RegPlanPush);
  assign push_valid_o = push_write;
  assign push_refused = push_write && !push_ready_i;

  // STATUS FIFO

  logic    status_head_valid;
  logic    status_pop;
  logic    pop_empty;
  status_t status_head;

  gr_fifo #(
    .data_t(status_t),
    .DEPTH (CFG.status_depth)
  ) u_status_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(status_valid_i),
    .push_ready_o(status_ready_o),
    .push_data_i (status_i),
    .pop_valid_o (status_head_valid),
    .pop_ready_i (status_pop),
    .pop_data_o  (status_head),
    .level_o     (status_level_o)
  );

  assign status_pop = write_to(RegStatusPop) && status_head_valid;
  assign pop_empty  = write_to(RegStatusPop) && !status_head_valid;

  // CARRIER FLAGS

  logic [MaxCarriers-1:0] rate_error_q;
  logic [MaxCarriers-1:0] sf_flags_q;
  logic [MaxCarriers-1:0] rate_error_clear;
  logic [MaxCarriers-1:0] sf_flags_clear;
  logic [MaxCarriers-1:0] rate_error_set;
  logic [MaxCarriers-1:0] superframe_set;

  assign rate_error_clear = write_to(RegRateError) ? pwdata_i[MaxCarriers-1:0] : '0;
  assign sf_flags_clear   = write_to(RegSfFlags) ? pwdata_i[MaxCarriers-1:0] : '0;
  assign rate_error_set   = rate_error_set_i & CarrierMask;
  assign superframe_set   = superframe_set_i & CarrierMask;

  // A bit set in the cycle it is cleared stays set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_error_q <= '0;
      sf_flags_q   <= '0;
    end else begin
      rate_error_q <= (rate_error_q & ~rate_error_clear) | rate_error_set;
      sf_flags_q   <= (sf_flags_q & ~sf_flags_clear) | superframe_set;
    end
  end

  assign rate_error_o = rate_error_q;

  // INTERRUPT

  logic [IrqBits-1:0] irq_sticky_q;
  logic [IrqBits-1:0] irq_enable_q;
  logic [IrqBits-1:0] irq_status;
  logic [IrqBits-1:0] irq_set;
  logic [IrqBits-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IrqPushRefused] = push_refused;
    irq_set[IrqRateError] = rate_error_set != '0;
    irq_set[IrqSuperframe] = superframe_set != '0;
    irq_clear = write_to(RegIrqStatus) ? pwdata_i[IrqBits-1:0] : '0;
    irq_clear[IrqStatusReady] = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_sticky_q <= '0;
      irq_enable_q <= '0;
    end else begin
      irq_sticky_q <= (irq_sticky_q & ~irq_clear) | irq_set;
      if (write_to(RegIrqEnable)) irq_enable_q <= pwdata_i[IrqBits-1:0];
    end
  end

  always_comb begin
    irq_status = irq_sticky_q;
    irq_status[IrqStatusReady] = status_head_valid;
  end

  assign irq_o = (irq_status & irq_enable_q) != '0;

  // COUNTERS

  word_t [Counters-1:0] count_q;
  logic status_posted;

  assign status_posted = status_valid_i && status_ready_o;

  // A write clears a counter even when it counts in the same cycle.
  for (genvar index = 0; index < Counters; index++) begin : g_counters
    logic count_event;
    logic count_clear;

    if (index == CountRefused) begin : g_refused
      assign count_event = push_refused;
    end else begin : g_result
      assign count_event = status_posted && status_i.result == result_e'(index);
    end
    assign count_clear = write_ok && in_count && block_index[2:0] == 3'(index);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[index] <= '0;
      end else if (count_clear) begin
        count_q[index] <= '0;
      end else if (count_event && count_q[index] != '1) begin
        count_q[index] <= count_q[index] + 1'b1;
      end
    end
  end

  // SETTINGS

  always_comb begin
    settings_o = '0;
    settings_o.carrier_enable = carrier_enable_q;
    settings_o.mf_shift = mf_shift_q;
    settings_o.mf_coef = mf_coef_q;
    for (int unsigned preamble = 0; preamble < Preambles; preamble++) begin
      for (int unsigned symbol = 0; symbol < PreambleMax; symbol++) begin
        settings_o.preamble_symbols[preamble][symbol] =
            pre_sym_q[preamble][symbol/16][2*(symbol%16)+:2];
      end
    end
    settings_o.preamble_segments = pre_len_q;
    settings_o.threshold = threshold_q;
    settings_o.noise_shift = noise_shift_q;
    settings_o.noise_hold = noise_hold_q;
    settings_o.timing_kp = timing_kp_q;
    settings_o.timing_ki = timing_ki_q;
    settings_o.phase_kp = phase_kp_q;
    settings_o.phase_ki = phase_ki_q;
    settings_o.phase_limit = phase_limit_q;
    settings_o.phase_soft = phase_soft_q;
  end

  // READ DATA

  logic [2*LevelsPerWord-1:0][3:0] plan_levels;
  logic carrier_in_build;
  word_t [StatusWords-1:0] status_words;

  always_comb begin
    plan_levels = '0;
    for (int unsigned carrier = 0; carrier < CFG.carriers; carrier++) begin
      plan_levels[carrier] = {1'b0, plan_level_i[carrier]};
    end
  end

  assign carrier_in_build = 32'(block_index) < CFG.carriers;
  assign status_words = status_head_valid ? status_head : '0;

  always_comb begin
    read_data = '0;
    unique case (address)
      RegId:         read_data = IdValue;
      RegBuild: begin
        read_data[4:0]   = 5'(CFG.carriers);
        read_data[13:8]  = 6'(CFG.counter_width);
        read_data[18:16] = 3'(CFG.plan_depth);
        read_data[31:24] = 8'(CFG.status_depth);
      end
      RegCtrl: begin
        read_data[MfShiftWidth-1:0] = mf_shift_q;
        read_data[11:8]             = noise_shift_q;
      end
      RegCarrierEn:  read_data[MaxCarriers-1:0] = carrier_enable_q;
      RegIrqStatus:  read_data[IrqBits-1:0] = irq_status;
      RegIrqEnable:  read_data[IrqBits-1:0] = irq_enable_q;
      RegState: begin
        read_data[6:0]   = 7'(status_level_o);
        read_data[13:8]  = 6'(out_level_i);
        read_data[16]    = acq_busy_i;
        read_data[31:24] = 8'(acq_queue_level_i);
      end
      RegRateError:  read_data[MaxCarriers-1:0] = rate_error_q;
      RegSfFlags:    read_data[MaxCarriers-1:0] = sf_flags_q;
      RegThreshold:  read_data[ThresholdWidth-1:0] = threshold_q;
      RegNoiseHold:  read_data[MaxCarriers-1:0] = noise_hold_q;
      RegTimingLoop: begin
        read_data[LoopShiftWidth-1:0] = timing_kp_q;
        read_data[8+:LoopShiftWidth]  = timing_ki_q;
      end
      RegPhaseLoop: begin
        read_data[LoopShiftWidth-1:0]  = phase_kp_q;
        read_data[8+:LoopShiftWidth]   = phase_ki_q;
        read_data[16+:PhaseLimitWidth] = phase_limit_q;
        read_data[24+:PhaseSoftWidth]  = phase_soft_q;
      end
      RegPlanStart:  read_data = plan_start_q;
      RegPlanCfg:    read_data = plan_cfg_q;
      RegPlanData:   read_data = plan_data_q;
      RegPlanLevel0: read_data = plan_levels[LevelsPerWord-1:0];
      RegPlanLevel1: read_data = plan_levels[2*LevelsPerWord-1:LevelsPerWord];
      default: begin
        if (in_pre_len) read_data[SegmentsWidth-1:0] = pre_len_q[block_index[1:0]];
        if (in_status) read_data = status_words[block_index[1:0]];
        if (in_count && 32'(block_index[2:0]) < Counters) read_data = count_q[block_index[2:0]];
        if (in_sf_count && carrier_in_build) read_data = sf_count_i[block_index];
        if (in_sample_count && carrier_in_build) read_data = sample_count_i[block_index];
        if (in_noise_floor && carrier_in_build) read_data = noise_floor_i[block_index];
        if (in_mf_coef) read_data[CoefWidth-1:0] = mf_coef_q[coef_index];
        if (in_pre_sym) read_data = pre_sym_q[block_index[3:2]][block_index[1:0]];
      end
    endcase
  end

  // RESPONSE

  assign error = access && (!mapped || (pwrite_i && !strobe_ok) || push_refused || pop_empty);
  assign pslverr_o = error;
  assign prdata_o = (read && !error) ? read_data : '0;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_error_only_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> access);

  a_push_is_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_o |-> write_ok);

  a_noise_write_in_build :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      noise_write_valid_o |-> 32'(noise_write_o.carrier) < CFG.carriers);

  a_status_level_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(status_level_o) <= CFG.status_depth);

  a_no_status_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_valid_i |-> status_ready_o);

  a_flags_in_build :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((rate_error_q | sf_flags_q | carrier_enable_q | noise_hold_q) & ~CarrierMask) == '0);

  if (CFG.status_depth > 127 || CFG.plan_depth > 7) begin : g_field_check
    $error("STATE and BUILD fields hold a status depth up to 127 and a plan depth up to 7");
  end
`endif

endmodule
