// Sub-window buffer, written in the backward pass and read back in ascending order.
module gr_swin_buf
  import gr_ctc_pkg::*;
#(
  parameter  type         entry_t  = logic             [7:0],
  localparam int unsigned PosWidth = $clog2(SubWinLen)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  clear_i,     // abort, entries left unread
  input  logic                  wr_i,
  input  logic                  wr_half_i,
  input  logic   [PosWidth-1:0] wr_pos_i,
  input  entry_t                wr_entry_i,
  input  logic                  rd_i,
  input  logic                  rd_half_i,
  input  logic   [PosWidth-1:0] rd_pos_i,
  output entry_t                rd_entry_o   // one cycle after rd_i
);

  localparam int unsigned EntryWidth = $bits(entry_t);

  logic                  rd_half_q;
  logic [EntryWidth-1:0] half_rdata[2];

  // HALVES

  // The sequencer never reads a half while it writes it, so each half is a single-port RAM.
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
      .wdata_i(wr_entry_i),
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

  assign rd_entry_o = entry_t'(half_rdata[rd_half_q]);

  // ASSERTIONS

`ifndef SYNTHESIS
  // One flag per entry, so that a read never sees a stale entry and a write never lands on
  // an unread one.
  logic [SubWinLen-1:0] filled_q[2];
  logic [SubWinLen-1:0] below_rd;  // entries under the read position
  logic [SubWinLen-1:0] below_wr;  // entries under the write position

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

  assign below_rd = (SubWinLen'(1) << rd_pos_i) - 1'b1;
  assign below_wr = (SubWinLen'(1) << wr_pos_i) - 1'b1;

  a_swin_read_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_i && !clear_i |-> filled_q[rd_half_i][rd_pos_i])
  else $error("sub-window buffer half %0d entry %0d read before written", rd_half_i, rd_pos_i);

  a_swin_no_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_i && !clear_i |-> !filled_q[wr_half_i][wr_pos_i])
  else $error("sub-window buffer half %0d entry %0d overwritten before read", wr_half_i, wr_pos_i);

  // Last in, first out: the backward pass fills a half downwards and the forward pass
  // empties it upwards.
  a_swin_read_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_i && !clear_i |-> (filled_q[rd_half_i] & below_rd) == '0)
  else $error("sub-window buffer half %0d read out of order at entry %0d", rd_half_i, rd_pos_i);

  a_swin_write_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_i && !clear_i |-> (filled_q[wr_half_i] & below_wr) == '0)
  else $error("sub-window buffer half %0d written out of order at entry %0d", wr_half_i, wr_pos_i);

  a_swin_one_access_per_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wr_i && rd_i && wr_half_i == rd_half_i))
  else $error("sub-window buffer half %0d read and written in one cycle", wr_half_i);
`endif

endmodule
