// Code table of eight slots with their entry RAM, append checks and job counts.
module gr_ldpc_code #(
  parameter gr_ldpc_pkg::gr_ldpc_cfg_t CFG = gr_ldpc_pkg::GR_LDPC_CFG,
  parameter type code_req_t = gr_ldpc_pkg::code_req_t,
  parameter type code_rsp_t = gr_ldpc_pkg::code_rsp_t,
  parameter type slot_info_t = gr_ldpc_pkg::slot_info_t,
  parameter type entry_t = gr_ldpc_pkg::entry_t,
  localparam int unsigned EntryAddrWidth = gr_ldpc_pkg::CodeSlotWidth + gr_ldpc_pkg::EntryWidth
) (
  input  logic                                                 clk_i,
  input  logic                                                 rst_ni,
  // register access
  input  logic                                                 req_valid_i,
  input  code_req_t                                            req_i,
  output code_rsp_t                                            rsp_o,
  output logic                                                 invalid_o,
  // job counts
  input  logic                                                 use_inc_i,
  input  gr_ldpc_pkg::code_slot_t                              use_inc_slot_i,
  input  logic                                                 use_dec_i,
  input  gr_ldpc_pkg::code_slot_t                              use_dec_slot_i,
  // setup and scheduler
  output slot_info_t              [gr_ldpc_pkg::CodeSlots-1:0] slot_info_o,
  input  logic                                                 entry_re_i,
  input  logic                    [        EntryAddrWidth-1:0] entry_raddr_i,
  output entry_t                                               entry_o
);

  import gr_ldpc_pkg::*;

  localparam int unsigned Slots = CodeSlots;
  localparam int unsigned RamDepth = CodeSlots * MaxEntries;
  localparam int unsigned EntryBits = $bits(entry_t);

  typedef logic [MaxColumns-1:0] column_map_t;
  typedef logic [UseCountWidth-1:0] use_count_t;

  // Everything the checks keep about one slot
  typedef struct packed {
    slot_state_e                state;
    desc_t                      desc;
    logic                       described;      // descriptor written since reset
    rule_e                      rule;
    logic [EntryCountWidth-1:0] stored;
    logic [DegreeWidth-1:0]     degree;         // entries of the open layer, saturating
    column_map_t                layer_columns;
    column_map_t                used_columns;
    logic [MbWidth-1:0]         layers;         // closed layers, saturating
  } slot_t;

  // REQUEST DECODE

  code_slot_t             select_q;
  slot_t      [Slots-1:0] slots_q;
  slot_t      [Slots-1:0] slots_d;
  use_count_t [Slots-1:0] use_count_q;
  slot_t                  current;
  logic                   busy;

  logic                   write;
  logic                   table_write;
  logic                   refused;
  logic                   unmapped;
  logic                   desc_write;
  logic                   entry_write;
  logic                   commit_write;

  assign current = slots_q[select_q];
  assign busy = use_count_q[select_q] != '0;

  assign write = req_valid_i && req_i.write;
  assign table_write = write && (req_i.index == CODE_REG_DESC || req_i.index == CODE_REG_ENTRY
      || req_i.index == CODE_REG_COMMIT);
  assign refused = table_write && busy;
  assign unmapped = req_i.index > CODE_REG_SLOTS;

  assign desc_write = table_write && !busy && req_i.index == CODE_REG_DESC;
  assign entry_write = table_write && !busy && req_i.index == CODE_REG_ENTRY;
  assign commit_write = table_write && !busy && req_i.index == CODE_REG_COMMIT;

  // SELECT

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= '0;
    end else if (write && req_i.index == CODE_REG_SEL) begin
      select_q <= req_i.wdata[CodeSlotWidth-1:0];
    end
  end

  // DESCRIPTOR CHECK

  desc_t new_desc;
  logic  desc_legal;

  assign new_desc = '{
          z: req_i.wdata[0+:ZWidth],
          nb: req_i.wdata[8+:NbWidth],
          mb: req_i.wdata[16+:MbWidth],
          p: req_i.wdata[24+:PunctWidth]
      };

  // kb = nb - mb is compared as p + mb < nb, which cannot wrap.
  always_comb begin
    desc_legal = 1'b1;
    if (new_desc.z == '0 || 32'(new_desc.z) > CFG.lanes) desc_legal = 1'b0;
    if (new_desc.nb < NbWidth'(2) || 32'(new_desc.nb) > CFG.columns) desc_legal = 1'b0;
    if (new_desc.mb == '0 || 32'(new_desc.mb) > CFG.layers) desc_legal = 1'b0;
    if (NbWidth'(new_desc.mb) >= new_desc.nb) desc_legal = 1'b0;
    if (32'(new_desc.p) > MaxPunctured) desc_legal = 1'b0;
    if (NbWidth'(new_desc.p) + NbWidth'(new_desc.mb) >= new_desc.nb) desc_legal = 1'b0;
  end

  // ENTRY CHECKS

  entry_t new_entry;
  rule_e  entry_rule;
  logic   table_full;

  assign new_entry = '{
          column: req_i.wdata[0+:ColWidth],
          shift: req_i.wdata[8+:ZWidth],
          last: req_i.wdata[16]
      };
  assign table_full = 32'(current.stored) >= CFG.entries;

  always_comb begin
    if (!current.described) begin
      entry_rule = RULE_DESCRIPTOR;
    end else if (NbWidth'(new_entry.column) >= current.desc.nb) begin
      entry_rule = RULE_COLUMN;
    end else if (new_entry.shift >= current.desc.z) begin
      entry_rule = RULE_SHIFT;
    end else if (32'(current.degree) >= CFG.degree_max) begin
      entry_rule = RULE_DEGREE_HIGH;
    end else if (current.layer_columns[new_entry.column]) begin
      entry_rule = RULE_REPEAT;
    end else if (table_full) begin
      entry_rule = RULE_ENTRIES;
    end else if (new_entry.last && 32'(current.degree) + 1 < MinDegree) begin
      entry_rule = RULE_DEGREE_LOW;
    end else begin
      entry_rule = RULE_NONE;
    end
  end

  // COMMIT CHECKS

  column_map_t outside_code;
  rule_e       commit_rule;
  rule_e       final_rule;

  always_comb begin
    for (int unsigned column = 0; column < MaxColumns; column++) begin
      outside_code[column] = column >= 32'(current.desc.nb);
    end
  end

  always_comb begin
    if (!current.described) begin
      commit_rule = RULE_DESCRIPTOR;
    end else if (current.stored == '0 || current.degree != '0) begin
      commit_rule = RULE_OPEN;
    end else if (current.layers != current.desc.mb) begin
      commit_rule = RULE_LAYERS;
    end else if ((current.used_columns | outside_code) != '1) begin
      commit_rule = RULE_UNUSED;
    end else begin
      commit_rule = RULE_NONE;
    end
  end

  assign final_rule = (current.rule != RULE_NONE) ? current.rule : commit_rule;
  assign invalid_o  = commit_write && final_rule != RULE_NONE;

  // SLOT UPDATE

  slot_t updated;

  always_comb begin
    updated = current;
    if (desc_write) begin
      updated = '0;
      updated.state = SLOT_EMPTY;
      updated.desc = new_desc;
      updated.described = 1'b1;
      updated.rule = desc_legal ? RULE_NONE : RULE_DESCRIPTOR;
    end else if (entry_write) begin
      updated.state = SLOT_EMPTY;
      if (current.rule == RULE_NONE) updated.rule = entry_rule;
      if (!table_full) updated.stored = current.stored + 1'b1;
      updated.used_columns[new_entry.column] = 1'b1;
      if (new_entry.last) begin
        updated.degree = '0;
        updated.layer_columns = '0;
        if (current.layers != '1) updated.layers = current.layers + 1'b1;
      end else begin
        if (current.degree != '1) updated.degree = current.degree + 1'b1;
        updated.layer_columns[new_entry.column] = 1'b1;
      end
    end else if (commit_write) begin
      updated.rule  = final_rule;
      updated.state = (final_rule == RULE_NONE) ? SLOT_VALID : SLOT_INVALID;
    end
  end

  always_comb begin
    slots_d = slots_q;
    slots_d[select_q] = updated;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_q <= '0;
    end else if (desc_write || entry_write || commit_write) begin
      slots_q <= slots_d;
    end
  end

  // JOB COUNTS

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_count_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (use_inc_i && use_inc_slot_i == code_slot_t'(slot)
            && !(use_dec_i && use_dec_slot_i == code_slot_t'(slot))) begin
          use_count_q[slot] <= use_count_q[slot] + 1'b1;
        end else if (use_dec_i && use_dec_slot_i == code_slot_t'(slot)
            && !(use_inc_i && use_inc_slot_i == code_slot_t'(slot))) begin
          use_count_q[slot] <= use_count_q[slot] - 1'b1;
        end
      end
    end
  end

  // ENTRY RAM

  logic                      ram_write;
  logic [EntryAddrWidth-1:0] ram_waddr;
  logic [     EntryBits-1:0] ram_rdata;

  assign ram_write = entry_write && !table_full;
  assign ram_waddr = {select_q, current.stored[EntryWidth-1:0]};

  gr_ram_2p #(
    .DEPTH(RamDepth),
    .WIDTH(EntryBits)
  ) u_entry_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (ram_write),
    .waddr_i(ram_waddr),
    .wdata_i(new_entry),
    .wmask_i({EntryBits{1'b1}}),
    .re_i   (entry_re_i),
    .raddr_i(entry_raddr_i),
    .rdata_o(ram_rdata)
  );

  assign entry_o = entry_t'(ram_rdata);

  // SLOT INFO

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      slot_info_o[slot].state   = slots_q[slot].state;
      slot_info_o[slot].desc    = slots_q[slot].desc;
      slot_info_o[slot].entries = slots_q[slot].stored;
    end
  end

  // READ DATA

  logic [ApbDataWidth-1:0] read_data;

  always_comb begin
    read_data = '0;
    unique case (req_i.index)
      CODE_REG_SEL: read_data[CodeSlotWidth-1:0] = select_q;
      CODE_REG_DESC: begin
        read_data[0+:ZWidth]      = current.desc.z;
        read_data[8+:NbWidth]     = current.desc.nb;
        read_data[16+:MbWidth]    = current.desc.mb;
        read_data[24+:PunctWidth] = current.desc.p;
      end
      CODE_REG_STATE: begin
        read_data[1:0]                = current.state;
        read_data[4+:RuleWidth]       = current.rule;
        read_data[8+:EntryCountWidth] = current.stored;
        read_data[16+:UseCountWidth]  = use_count_q[select_q];
      end
      CODE_REG_SLOTS: begin
        for (int unsigned slot = 0; slot < Slots; slot++) begin
          read_data[2*slot+:2] = slots_q[slot].state;
        end
      end
      default:      ;
    endcase
  end

  assign rsp_o.rdata = (req_valid_i && !req_i.write && !unmapped) ? read_data : '0;
  assign rsp_o.error = req_valid_i && (refused || unmapped);

  // ASSERTIONS

`ifndef SYNTHESIS
  a_use_count_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      use_inc_i && !(use_dec_i && use_dec_slot_i == use_inc_slot_i)
      |-> use_count_q[use_inc_slot_i] != '1);

  a_use_count_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      use_dec_i && !(use_inc_i && use_inc_slot_i == use_dec_slot_i)
      |-> use_count_q[use_dec_slot_i] != '0);

  a_refused_writes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refused |-> !ram_write);

  a_refused_keeps_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refused |=> $stable(slots_q));

  a_refused_keeps_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refused |=> $stable(select_q));

  a_stored_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(current.stored) <= CFG.entries);

  a_valid_slot_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      current.state == SLOT_VALID |-> current.rule == RULE_NONE && current.described);

  a_info_no_x :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(slot_info_o));

  if (CFG.code_slots != CodeSlots || CFG.entries > MaxEntries || CFG.columns > MaxColumns
      || CFG.layers > MaxLayers || CFG.degree_max > MaxDegree || CFG.lanes > MaxLanes)
  begin : g_cfg_check
    $error("CFG does not fit the code table widths");
  end
`endif

endmodule
