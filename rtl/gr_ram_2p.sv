// Two-port RAM with one write port, one read port and registered read data.

`define GR_RAM_2P_MACRO(NAME) \
  NAME u_macro ( \
    .A_CLK      (clk_i), \
    .A_MEN      (write_enable), \
    .A_WEN      (1'b1), \
    .A_REN      (1'b0), \
    .A_ADDR     (macro_waddr), \
    .A_DIN      (din), \
    .A_DLY      (1'b1), \
    .A_DOUT     (unused_dout), \
    .A_BM       (mask), \
    .A_BIST_CLK (1'b0), \
    .A_BIST_EN  (1'b0), \
    .A_BIST_MEN (1'b0), \
    .A_BIST_WEN (1'b0), \
    .A_BIST_REN (1'b0), \
    .A_BIST_ADDR('0), \
    .A_BIST_DIN ('0), \
    .A_BIST_BM  ('0), \
    .B_CLK      (clk_i), \
    .B_MEN      (read_enable), \
    .B_WEN      (1'b0), \
    .B_REN      (1'b1), \
    .B_ADDR     (macro_raddr), \
    .B_DIN      ('0), \
    .B_DLY      (1'b1), \
    .B_DOUT     (dout), \
    .B_BM       ('0), \
    .B_BIST_CLK (1'b0), \
    .B_BIST_EN  (1'b0), \
    .B_BIST_MEN (1'b0), \
    .B_BIST_WEN (1'b0), \
    .B_BIST_REN (1'b0), \
    .B_BIST_ADDR('0), \
    .B_BIST_DIN ('0), \
    .B_BIST_BM  ('0) \
  );

module gr_ram_2p #(
  parameter  int unsigned DEPTH     = 256,
  parameter  int unsigned WIDTH     = 32,
  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] waddr_i,
  input  logic [    WIDTH-1:0] wdata_i,
  input  logic [    WIDTH-1:0] wmask_i,
  input  logic                 re_i,
  input  logic [AddrWidth-1:0] raddr_i,
  output logic [    WIDTH-1:0] rdata_o
);

  // MACRO CATALOGUE

  typedef struct packed {
    int unsigned words;
    int unsigned bits;
    int unsigned area;   // square microns, from the macro datasheet
  } macro_t;

  localparam int unsigned NumMacros = 8;

  function automatic macro_t macro_info(int unsigned index);
    case (index)
      0: return '{256, 8, 38148};
      1: return '{512, 8, 57398};
      2: return '{256, 16, 57521};
      3: return '{512, 16, 88482};
      4: return '{1024, 16, 155154};
      5: return '{256, 32, 96267};
      6: return '{512, 32, 150651};
      default: return '{1024, 32, 264168};
    endcase
  endfunction

  function automatic int unsigned tiling_area(int unsigned index);
    macro_t info = macro_info(index);
    return ((DEPTH + info.words - 1) / info.words) * ((WIDTH + info.bits - 1) / info.bits) *
        info.area;
  endfunction

  function automatic int unsigned best_macro();
    int unsigned best = 0;
    for (int unsigned index = 1; index < NumMacros; index++) begin
      if (tiling_area(index) < tiling_area(best)) best = index;
    end
    return best;
  endfunction

  // Arrays past the flow's limit must be macros. Smaller ones are macros too where the tiling
  // takes less area than flops, which cost about 100 square microns a bit with their write
  // enable and read mux. The macro ports have no collision handling.
  localparam int unsigned FlopMaxBits = 4096;
  localparam int unsigned FlopBitArea = 100;
  localparam int unsigned ArrayBits = DEPTH * WIDTH;
  localparam int unsigned MacroArea = tiling_area(best_macro());
  localparam bit MacroSized = ArrayBits > FlopMaxBits || MacroArea < ArrayBits * FlopBitArea;

`ifdef GR_SRAM_MACROS
  localparam bit UseMacros = MacroSized;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : g_flops

    // BEHAVIORAL ARRAY

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
          if (wmask_i[bit_index]) mem_q[waddr_i][bit_index] <= wdata_i[bit_index];
        end
      end
      if (re_i) rdata_q <= mem_q[raddr_i];
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    // MACRO TILING

    localparam int unsigned Macro = best_macro();
    localparam int unsigned Words = macro_info(Macro).words;
    localparam int unsigned Bits = macro_info(Macro).bits;
    localparam int unsigned MacroAddrWidth = $clog2(Words);
    localparam int unsigned Rows = (DEPTH + Words - 1) / Words;
    localparam int unsigned Columns = (WIDTH + Bits - 1) / Bits;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Columns * Bits;

    logic [      PadWidth-1:0] wdata_pad;
    logic [      PadWidth-1:0] wmask_pad;
    logic [      PadWidth-1:0] rdata_row   [Rows];
    logic [MacroAddrWidth-1:0] macro_waddr;
    logic [MacroAddrWidth-1:0] macro_raddr;
    logic [      RowWidth-1:0] write_row;
    logic [      RowWidth-1:0] read_row;
    logic [      RowWidth-1:0] read_row_q;

    assign wdata_pad   = PadWidth'(wdata_i);
    assign wmask_pad   = PadWidth'(wmask_i);
    assign macro_waddr = MacroAddrWidth'(waddr_i);
    assign macro_raddr = MacroAddrWidth'(raddr_i);
    if (Rows > 1) begin : g_row
      assign write_row = RowWidth'(waddr_i >> MacroAddrWidth);
      assign read_row  = RowWidth'(raddr_i >> MacroAddrWidth);
    end else begin : g_single_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    // The read mux follows the row of the last read, as the macros hold their output.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign rdata_o = WIDTH'(rdata_row[read_row_q]);

    for (genvar r = 0; r < Rows; r++) begin : g_rows
      logic write_enable;
      logic read_enable;
      assign write_enable = we_i && (write_row == RowWidth'(r));
      assign read_enable  = re_i && (read_row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_columns
        logic [Bits-1:0] din;
        logic [Bits-1:0] mask;
        logic [Bits-1:0] dout;
        logic [Bits-1:0] unused_dout;
        assign din = wdata_pad[c*Bits+:Bits];
        assign mask = wmask_pad[c*Bits+:Bits];
        assign rdata_row[r][c*Bits+:Bits] = dout;

        case (Macro)
          0: begin : g_256x8
            `GR_RAM_2P_MACRO(RM_IHPSG13_2P_256x8_c2_bm_bist)
          end
          1: begin : g_512x8
            `GR_RAM_2P_MACRO(RM_IHPSG13_2P_512x8_c2_bm_bist)
          end
          2: begin : g_256x16
            `GR_RAM_2P_MACRO(RM_IHPSG13_2P_256x16_c2_bm_bist)
          end
          3: begin : g_512x16
            `GR_RAM_2P_MACRO(RM_IHPSG13_2P_512x16_c2_bm_bist)
          end
          4: begin : g_1024x16
            `GR_RAM_2P_MACRO(RM_IHPSG13_2P_1024x16_c2_bm_bist)
          end
          5: begin : g_256x32
            `GR_RAM_2P_MACRO(RM_IHPSG13_2P_256x32_c2_bm_bist)
          end
          6: begin : g_512x32
            `GR_RAM_2P_MACRO(RM_IHPSG13_2P_512x32_c2_bm_bist)
          end
          7: begin : g_1024x32
            `GR_RAM_2P_MACRO(RM_IHPSG13_2P_1024x32_c2_bm_bist)
          end
        endcase
      end
    end

  end

  // ASSERTIONS

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> 32'(waddr_i) < DEPTH)
  else $error("write address %0d beyond depth %0d", waddr_i, DEPTH);

  a_raddr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> 32'(raddr_i) < DEPTH)
  else $error("read address %0d beyond depth %0d", raddr_i, DEPTH);

  // Flop arrays return the old word on a same-address read and write, macros do not.
  if (MacroSized) begin : g_no_collision
    a_no_collision :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(we_i && re_i && waddr_i == raddr_i))
    else $error("read and write of address %0d in one cycle", raddr_i);
  end
`endif

endmodule

`undef GR_RAM_2P_MACRO
