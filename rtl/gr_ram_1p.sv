// Single-port RAM with a bit write mask and registered read data.

`define GR_RAM_1P_MACRO(NAME) \
  NAME u_macro ( \
    .A_CLK      (clk_i), \
    .A_MEN      (enable), \
    .A_WEN      (we_i), \
    .A_REN      (!we_i), \
    .A_ADDR     (macro_addr), \
    .A_DIN      (din), \
    .A_DLY      (1'b1), \
    .A_DOUT     (dout), \
    .A_BM       (mask), \
    .A_BIST_CLK (1'b0), \
    .A_BIST_EN  (1'b0), \
    .A_BIST_MEN (1'b0), \
    .A_BIST_WEN (1'b0), \
    .A_BIST_REN (1'b0), \
    .A_BIST_ADDR('0), \
    .A_BIST_DIN ('0), \
    .A_BIST_BM  ('0) \
  );

module gr_ram_1p #(
  parameter  int unsigned DEPTH     = 256,
  parameter  int unsigned WIDTH     = 32,
  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 req_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [    WIDTH-1:0] wdata_i,
  input  logic [    WIDTH-1:0] wmask_i,
  output logic [    WIDTH-1:0] rdata_o
);

  // MACRO CATALOGUE

  typedef struct packed {
    int unsigned words;
    int unsigned bits;
    int unsigned area;   // square microns, from the macro datasheet
  } macro_t;

  localparam int unsigned NumMacros = 17;

  function automatic macro_t macro_info(int unsigned index);
    case (index)
      0: return '{256, 8, 17547};
      1: return '{512, 8, 26138};
      2: return '{1024, 8, 49420};
      3: return '{4096, 8, 146414};
      4: return '{256, 16, 28128};
      5: return '{512, 16, 45310};
      6: return '{1024, 16, 79674};
      7: return '{4096, 16, 257609};
      8: return '{256, 32, 49489};
      9: return '{512, 32, 79720};
      10: return '{1024, 32, 140183};
      11: return '{256, 48, 70850};
      12: return '{64, 64, 50490};
      13: return '{256, 64, 93181};
      14: return '{512, 64, 150103};
      15: return '{1024, 64, 263947};
      default: return '{2048, 64, 491634};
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

`ifdef GR_SRAM_MACROS
  // Arrays past the flow's limit must be macros. Smaller ones are macros too where the tiling
  // takes less area than flops, which cost about 100 square microns a bit with their write
  // enable and read mux.
  localparam int unsigned FlopMaxBits = 4096;
  localparam int unsigned FlopBitArea = 100;
  localparam int unsigned ArrayBits = DEPTH * WIDTH;
  localparam int unsigned MacroArea = tiling_area(best_macro());
  localparam bit UseMacros = ArrayBits > FlopMaxBits || MacroArea < ArrayBits * FlopBitArea;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : g_flops

    // BEHAVIORAL ARRAY

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
          if (wmask_i[bit_index]) mem_q[addr_i][bit_index] <= wdata_i[bit_index];
        end
      end
      if (req_i && !we_i) rdata_q <= mem_q[addr_i];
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

    logic [PadWidth-1:0] wdata_pad;
    logic [PadWidth-1:0] wmask_pad;
    logic [PadWidth-1:0] rdata_row[Rows];
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] row_q;

    assign wdata_pad  = PadWidth'(wdata_i);
    assign wmask_pad  = PadWidth'(wmask_i);
    assign macro_addr = MacroAddrWidth'(addr_i);
    if (Rows > 1) begin : g_row
      assign row = RowWidth'(addr_i >> MacroAddrWidth);
    end else begin : g_single_row
      assign row = '0;
    end

    // The read mux follows the row of the last read, as the macros hold their output.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        row_q <= '0;
      end else if (req_i && !we_i) begin
        row_q <= row;
      end
    end

    assign rdata_o = WIDTH'(rdata_row[row_q]);

    for (genvar r = 0; r < Rows; r++) begin : g_rows
      logic enable;
      assign enable = req_i && (row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_columns
        logic [Bits-1:0] din;
        logic [Bits-1:0] mask;
        logic [Bits-1:0] dout;
        assign din = wdata_pad[c*Bits+:Bits];
        assign mask = wmask_pad[c*Bits+:Bits];
        assign rdata_row[r][c*Bits+:Bits] = dout;

        case (Macro)
          0: begin : g_256x8
            `GR_RAM_1P_MACRO(RM_IHPSG13_1P_256x8_c3_bm_bist)
          end
          1: begin : g_512x8
            `GR_RAM_1P_MACRO(RM_IHPSG13_1P_512x8_c3_bm_bist)
          end
          2: begin : g_1024x8
            `GR_RAM_1P_MACRO(RM_IHPSG13_1P_1024x8_c2_bm_bist)
          end
          3: begin : g_4096x8
            `GR_RAM_1P_MACRO(RM_IHPSG13_1P_4096x8_c3_bm_bist)
          end
          4: begin : g_256x16
            `GR_RAM_1P_MACRO(RM_IHPSG13_1P_256x16_c2_bm_bist)
          end
          5: begin : g_512x16
            `GR_RAM_1P_MACRO(RM_IHPSG13_1P_512x16_c2_bm_bist)
          end
          6: begin : g_1024x16
            `GR_RAM_1P_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist)
          end
          7: begin : g_4096x16
            `GR_RAM_1P_MACRO(RM_IHPSG13_1P_4096x16_c3_bm_bist)
          end
          8: begin : g_256x32
            `GR_RAM_1P_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist)
          end
          9: begin : g_512x32
            `GR_RAM_1P_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist)
          end
          10: begin : g_1024x32
            `GR_RAM_1P_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist)
          end
          11: begin : g_256x48
            `GR_RAM_1P_MACRO(RM_IHPSG13_1P_256x48_c2_bm_bist)
          end
          12: begin : g_64x64
            `GR_RAM_1P_MACRO(RM_IHPSG13_1P_64x64_c2_bm_bist)
          end
          13: begin : g_256x64
            `GR_RAM_1P_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist)
          end
          14: begin : g_512x64
            `GR_RAM_1P_MACRO(RM_IHPSG13_1P_512x64_c2_bm_bist)
          end
          15: begin : g_1024x64
            `GR_RAM_1P_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist)
          end
          16: begin : g_2048x64
            `GR_RAM_1P_MACRO(RM_IHPSG13_1P_2048x64_c2_bm_bist)
          end
        endcase

      end
    end

  end

  // ASSERTIONS

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> 32'(addr_i) < DEPTH)
  else $error("address %0d beyond depth %0d", addr_i, DEPTH);
`endif

endmodule

`undef GR_RAM_1P_MACRO
