// Column gearbox: packs the soft values of a frame into words of Z values, one column a write.
module gr_ldpc_gearbox #(
  parameter gr_ldpc_pkg::gr_ldpc_cfg_t CFG = gr_ldpc_pkg::GR_LDPC_CFG,
  localparam int unsigned CountWidth = $clog2(gr_ldpc_pkg::AxisLanes + 1)
) (
  input  logic                                               clk_i,
  input  logic                                               rst_ni,
  input  logic                                               abort_i,
  // frame start
  input  logic                                               start_i,
  input  logic                                               start_slot_i,
  input  gr_ldpc_pkg::z_t                                    start_z_i,
  input  logic              [      gr_ldpc_pkg::NbWidth-1:0] start_nb_i,
  input  logic              [   gr_ldpc_pkg::PunctWidth-1:0] start_p_i,
  // values of the frame, a beat at a time
  input  logic                                               beat_valid_i,
  output logic                                               beat_ready_o,
  input  logic              [gr_ldpc_pkg::AxisDataWidth-1:0] beat_data_i,
  input  logic              [                CountWidth-1:0] beat_count_i,
  input  logic                                               beat_end_i,
  // column writes
  output logic                                               wr_valid_o,
  output logic                                               wr_slot_o,
  output gr_ldpc_pkg::col_t                                  wr_col_o,
  output gr_ldpc_pkg::llr_t [                 CFG.lanes-1:0] wr_data_o,
  output logic                                               done_o,
  output logic                                               busy_o
);

  import gr_ldpc_pkg::*;

  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned LaneWidth = $clog2(AxisLanes);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [LaneWidth-1:0] lane_t;

  typedef struct packed {
    logic [AxisDataWidth-1:0] data;
    count_t                   count;  // values in the beat, 0 for a bare end of frame
    logic                     last;   // no values follow
  } beat_t;

  // FRAME STATE

  logic                    active_q;
  logic                    slot_q;
  z_t                      z_q;
  col_t                    last_col_q;
  logic   [PunctWidth-1:0] p_q;
  col_t                    col_q;
  z_t                      fill_q;
  lane_t                   lane_q;
  logic                    ended_q;
  logic                    beat_valid_q;
  beat_t                   beat_q;
  llr_t   [     Lanes-1:0] column_q;

  logic                    wr_valid_q;
  logic                    wr_slot_q;
  logic                    wr_last_q;
  col_t                    wr_col_q;
  z_t                      wr_count_q;

  // COLUMN STEP

  logic                    punctured;
  logic                    flush;
  logic                    fill;
  count_t                  available;
  z_t                      room;
  z_t                      take;
  z_t                      fill_end;
  logic                    complete;
  logic                    beat_used;
  logic                    write;
  z_t                      write_count;
  logic                    last_col;

  assign punctured = active_q && col_q < col_t'(p_q);
  assign flush = active_q && !punctured && ended_q;
  assign fill = active_q && !punctured && !ended_q && beat_valid_q;
  assign last_col = col_q == last_col_q;

  assign available = beat_q.count - count_t'(lane_q);
  assign room = z_q - fill_q;
  assign take = (z_t'(available) < room) ? z_t'(available) : room;
  assign fill_end = fill_q + take;
  assign complete = fill && fill_end == z_q;
  assign beat_used = fill && take == z_t'(available);

  assign write = (punctured || flush || complete) && !abort_i;
  always_comb begin
    write_count = '0;
    if (complete) write_count = z_q;
    else if (flush) write_count = fill_q;
  end

  // Each value lands at lane (k - fill + lane) mod 8 of the beat, so one 3-bit offset serves every
  // position of the column.
  lane_t                 offset;
  lane_t                 source;
  llr_t  [AxisLanes-1:0] beat_values;
  llr_t  [    Lanes-1:0] column_d;

  assign offset = lane_q - lane_t'(fill_q);
  assign beat_values = beat_q.data;

  always_comb begin
    column_d = column_q;
    source   = '0;
    if (fill) begin
      for (int unsigned k = 0; k < Lanes; k++) begin
        if (z_t'(k) >= fill_q && z_t'(k) < fill_end) begin
          source      = lane_t'(k) + offset;
          column_d[k] = beat_values[source];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    column_q <= column_d;
  end

  // BEAT REGISTER

  assign beat_ready_o = !beat_valid_q || (beat_used && !abort_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_q       <= '0;
      lane_q       <= '0;
    end else if (abort_i) begin
      beat_valid_q <= 1'b0;
      lane_q       <= '0;
    end else if (beat_valid_i && beat_ready_o) begin
      beat_valid_q <= 1'b1;
      beat_q       <= '{data: beat_data_i, count: beat_count_i, last: beat_end_i};
      lane_q       <= '0;
    end else if (beat_used) begin
      beat_valid_q <= 1'b0;
      lane_q       <= '0;
    end else if (fill) begin
      lane_q <= lane_q + lane_t'(take);
    end
  end

  // COLUMN COUNTERS

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      slot_q     <= 1'b0;
      z_q        <= '0;
      last_col_q <= '0;
      p_q        <= '0;
      col_q      <= '0;
      fill_q     <= '0;
      ended_q    <= 1'b0;
    end else if (abort_i) begin
      active_q <= 1'b0;
      fill_q   <= '0;
      ended_q  <= 1'b0;
    end else if (start_i) begin
      active_q   <= 1'b1;
      slot_q     <= start_slot_i;
      z_q        <= start_z_i;
      last_col_q <= col_t'(start_nb_i - 1'b1);
      p_q        <= start_p_i;
      col_q      <= '0;
      fill_q     <= '0;
      ended_q    <= 1'b0;
    end else begin
      if (write) begin
        col_q  <= col_q + 1'b1;
        fill_q <= '0;
        if (last_col) begin
          active_q <= 1'b0;
          ended_q  <= 1'b0;
        end
      end else if (fill) begin
        fill_q <= fill_end;
      end
      if (beat_used && beat_q.last && !(write && last_col)) ended_q <= 1'b1;
    end
  end

  // COLUMN WRITE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      wr_slot_q  <= 1'b0;
      wr_last_q  <= 1'b0;
      wr_col_q   <= '0;
      wr_count_q <= '0;
    end else begin
      wr_valid_q <= write;
      if (write) begin
        wr_slot_q  <= slot_q;
        wr_last_q  <= last_col;
        wr_col_q   <= col_q;
        wr_count_q <= write_count;
      end
    end
  end

  // Values past the count are written as zeros, for a short frame and the punctured columns.
  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      wr_data_o[k] = (z_t'(k) < wr_count_q) ? column_q[k] : '0;
    end
  end

  assign wr_valid_o = wr_valid_q;
  assign wr_slot_o  = wr_slot_q;
  assign wr_col_o   = wr_col_q;
  assign done_o     = wr_valid_q && wr_last_q;
  assign busy_o     = active_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  // The front end offers a beat only in a cycle in which it is taken.
  a_beat_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i |-> beat_ready_o);

  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !active_q && !beat_valid_q);

  a_beat_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_i && beat_ready_o |-> active_q || start_i);

  a_no_beat_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ended_q |-> !beat_valid_q);

  a_idle_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !active_q |-> !beat_valid_q);

  a_beat_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_i |-> beat_count_i <= count_t'(AxisLanes));

  a_fill_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q |-> fill_q < z_q);

  a_lane_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_q |-> count_t'(lane_q) < beat_q.count || beat_q.count == '0);

  a_no_values_past_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill && last_col && complete |-> beat_used);

  a_z_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_q |-> z_q != '0 && 32'(z_q) <= Lanes && 32'(last_col_q) < CFG.columns);
`endif

endmodule
