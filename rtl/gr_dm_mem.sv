// Ping-pong difference-metric memory of the traceback pair over two sub-windows.
module gr_dm_mem
  import gr_ctc_pkg::*;
#(
  localparam int unsigned PosWidth = $clog2(SubWinLen)
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        clear_i,    // abort, entries left unread
  input  logic                        wr_i,
  input  logic                        wr_half_i,
  input  logic    [PosWidth-1:0]      wr_pos_i,
  input  metric_t [         1:0][2:0] wr_diff_i,  // {d2, d1, d0} of state 0 and state t
  input  logic                        rd_i,
  input  logic                        rd_half_i,
  input  logic    [PosWidth-1:0]      rd_pos_i,
  output metric_t [         1:0][2:0] rd_diff_o   // one cycle after rd_i
);

  localparam int unsigned EntryWidth = $bits(wr_diff_i);

  logic                  rd_half_q;
  logic [EntryWidth-1:0] half_rdata[2];

  // HALVES

  // Reads and writes follow those of the sub-window buffer two cycles later, so a half is never
  // read and written in one cycle and each half is a single-port RAM.
  for (genvar half = 0; half < 2; half++) begin : g_half
    logic write;
    logic read;

    assign write = wr_i && wr_half_i == 1'(half);
    assign read  = rd_i && rd_half_i == 1'(half);

    gr_ram_1p #(
      .DEPTH(SubWinLen),
      .WIDTH(EntryWidth)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (write || read),
      .we_i   (write),
      .addr_i (write ? wr_pos_i : rd_pos_i),
      .wdata_i(wr_diff_i),
      .wmask_i({EntryWidth{1'b1}}),
      .rdata_o(half_rdata[half])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_half_q <= 1'b0;
    end else if (rd_i) begin
      rd_half_q <= rd_half_i;
    end
  end

  assign rd_diff_o = half_rdata[rd_half_q];

  // ASSERTIONS

`ifndef SYNTHESIS
  // Every entry is read exactly once after it is written, so neither pass overtakes the other.
  logic [SubWinLen-1:0] filled_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q[0] <= '0;
      filled_q[1] <= '0;
    end else if (clear_i) begin
      filled_q[0] <= '0;
      filled_q[1] <= '0;
    end else begin
      if (rd_i) filled_q[rd_half_i][rd_pos_i] <= 1'b0;
      if (wr_i) filled_q[wr_half_i][wr_pos_i] <= 1'b1;
    end
  end

  a_dm_read_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_i && !clear_i |-> filled_q[rd_half_i][rd_pos_i])
  else $error("difference metrics of half %0d entry %0d read before written", rd_half_i, rd_pos_i);

  a_dm_no_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_i && !clear_i |-> !filled_q[wr_half_i][wr_pos_i])
  else
    $error("difference metrics of half %0d entry %0d overwritten before read", wr_half_i, wr_pos_i);

  a_dm_one_access_per_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wr_i && rd_i && wr_half_i == rd_half_i))
  else $error("difference metrics of half %0d read and written in one cycle", wr_half_i);
`endif

endmodule
