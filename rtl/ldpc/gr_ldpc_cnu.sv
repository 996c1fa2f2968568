// Check-node lanes of the layered min-sum decoder with the Q FIFO and the finished-layer queue.
module gr_ldpc_cnu #(
  parameter gr_ldpc_pkg::gr_ldpc_cfg_t CFG    = gr_ldpc_pkg::GR_LDPC_CFG,
  parameter type                       etag_t = gr_ldpc_pkg::etag_t
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  // read phase
  input  logic                              rd_valid_i,
  input  etag_t                             rd_tag_i,
  input  gr_ldpc_pkg::app_t [CFG.lanes-1:0] rd_app_i,
  input  gr_ldpc_pkg::msg_t [CFG.lanes-1:0] rd_msg_i,
  // write phase
  output logic                              wr_valid_o,
  output etag_t                             wr_tag_o,
  output gr_ldpc_pkg::app_t [CFG.lanes-1:0] wr_app_o,
  output gr_ldpc_pkg::msg_t [CFG.lanes-1:0] wr_msg_o,
  output logic                              wr_changed_o,
  // parity of each layer
  output logic                              parity_valid_o,
  output etag_t                             parity_tag_o,
  output logic                              parity_fail_o
);

  import gr_ldpc_pkg::*;

  localparam int unsigned Lanes = CFG.lanes;
  localparam int unsigned LayerStates = CFG.layer_states;
  localparam int unsigned StatePtrWidth = (LayerStates > 1) ? $clog2(LayerStates) : 1;
  localparam int unsigned StateLevelWidth = $clog2(LayerStates + 1);
  localparam int unsigned QLevelWidth = $clog2(CFG.qfifo_depth + 1);
  localparam int unsigned ProductWidth = MagWidth + ScaleWidth;
  localparam int unsigned ScaleShift = 4;  // scale is in sixteenths

  typedef logic [MagWidth-1:0] mag_t;
  typedef logic [DegreeWidth-1:0] position_t;
  typedef logic signed [AppWidth:0] wide_t;
  typedef logic [Lanes-1:0] lane_bits_t;
  typedef logic [StatePtrWidth-1:0] state_ptr_t;
  typedef logic [StateLevelWidth-1:0] state_level_t;

  // Minimum of one row over the layer
  typedef struct packed {
    mag_t      min1;
    mag_t      min2;
    position_t idx;
    logic      sign;
  } row_state_t;

  typedef row_state_t [Lanes-1:0] layer_state_t;

  // Finished row: both candidate magnitudes already scaled and offset
  typedef struct packed {
    mag_t      reduced1;
    mag_t      reduced2;
    position_t idx;
    logic      sign;
  } row_result_t;

  typedef row_result_t [Lanes-1:0] layer_result_t;

  // Q FIFO word
  typedef struct packed {
    app_t [Lanes-1:0] q;
    lane_bits_t       read_sign;  // hard(a_k) of the value read
    etag_t            tag;
  } q_entry_t;

  localparam row_state_t RowStateInit = '{
      min1: mag_t'(MagMax),
      min2: mag_t'(MagMax),
      idx: '0,
      sign: 1'b0
  };

  function automatic app_t saturate(wide_t value);
    app_t result;
    if (value > wide_t'(AppMax)) begin
      result = app_t'(AppMax);
    end else if (value < -wide_t'(AppMax)) begin
      result = app_t'(-AppMax);
    end else begin
      result = app_t'(value);
    end
    return result;
  endfunction

  function automatic mag_t magnitude(app_t value);
    logic [AppWidth-1:0] absolute;
    absolute = value[AppWidth-1] ? -value : value;
    return (absolute > AppWidth'(MagMax)) ? mag_t'(MagMax) : mag_t'(absolute);
  endfunction

  function automatic mag_t reduce(mag_t mag, logic [ScaleWidth-1:0] scale,
                                  logic [OffsetWidth-1:0] offset);
    logic [ProductWidth-1:0] product;
    mag_t                    scaled;
    product = ProductWidth'(mag) * ProductWidth'(scale);
    scaled  = mag_t'(product >> ScaleShift);
    return (scaled > mag_t'(offset)) ? scaled - mag_t'(offset) : '0;
  endfunction

  function automatic lane_bits_t rows_below(z_t z);
    lane_bits_t rows;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      rows[lane] = z_t'(lane) < z;
    end
    return rows;
  endfunction

  // READ PHASE

  app_t         [Lanes-1:0] q_values;
  lane_bits_t               read_sign;
  layer_state_t             running_q;
  layer_state_t             running_next;
  lane_bits_t               parity_q;
  lane_bits_t               parity_next;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      row_state_t base;
      mag_t       mag;

      q_values[lane] = saturate(wide_t'(rd_app_i[lane]) - wide_t'(rd_msg_i[lane]));
      read_sign[lane] = rd_app_i[lane][AppWidth-1];
      mag = magnitude(q_values[lane]);
      base = rd_tag_i.first ? RowStateInit : running_q[lane];

      running_next[lane] = base;
      if (mag < base.min1) begin
        running_next[lane].min2 = base.min1;
        running_next[lane].min1 = mag;
        running_next[lane].idx  = rd_tag_i.position;
      end else if (mag < base.min2) begin
        running_next[lane].min2 = mag;
      end
      running_next[lane].sign = base.sign ^ q_values[lane][AppWidth-1];

      parity_next[lane] = (rd_tag_i.first ? 1'b0 : parity_q[lane]) ^ read_sign[lane];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      running_q <= running_next;
      parity_q  <= parity_next;
    end
  end

  // PARITY

  logic  parity_valid_q;
  etag_t parity_tag_q;
  logic  parity_fail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_valid_q <= 1'b0;
    end else begin
      parity_valid_q <= rd_valid_i && rd_tag_i.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i && rd_tag_i.last) begin
      parity_tag_q  <= rd_tag_i;
      parity_fail_q <= (parity_next & rows_below(rd_tag_i.z)) != '0;
    end
  end

  assign parity_valid_o = parity_valid_q;
  assign parity_tag_o   = parity_tag_q;
  assign parity_fail_o  = parity_fail_q;

  // Q FIFO

  logic                       q_push_ready;
  logic                       q_pop_valid;
  logic                       q_pop;
  q_entry_t                   q_push_entry;
  q_entry_t                   q_head;
  logic     [QLevelWidth-1:0] q_level;

  assign q_push_entry = '{q: q_values, read_sign: read_sign, tag: rd_tag_i};

  gr_fifo #(
    .data_t(q_entry_t),
    .DEPTH (CFG.qfifo_depth)
  ) u_qfifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(rd_valid_i),
    .push_ready_o(q_push_ready),
    .push_data_i (q_push_entry),
    .pop_valid_o (q_pop_valid),
    .pop_ready_i (q_pop),
    .pop_data_o  (q_head),
    .level_o     (q_level)
  );

  // FINISHED LAYERS

  // The state is queued from the running registers one cycle after the layer's last entry, which
  // keeps the minimum update out of the queue's input path and gives the Q FIFO the three
  // cycles it needs to bring an entry out of its RAM. Scale and offset are applied here, once a
  // layer, because the write phase has no time left for the multiply.
  logic                            finish_q;
  logic                            state_push;
  logic                            state_pop;
  layer_result_t [LayerStates-1:0] states_q;
  layer_result_t                   finished;
  state_ptr_t                      state_wr_ptr_q;
  state_ptr_t                      state_rd_ptr_q;
  state_level_t                    state_level_q;
  layer_result_t                   state_head;

  function automatic state_ptr_t next_state_ptr(state_ptr_t ptr);
    return (ptr == state_ptr_t'(LayerStates - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign state_push = finish_q;
  assign state_head = states_q[state_rd_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_q       <= 1'b0;
      state_wr_ptr_q <= '0;
      state_rd_ptr_q <= '0;
      state_level_q  <= '0;
    end else begin
      finish_q <= rd_valid_i && rd_tag_i.last;
      if (state_push) state_wr_ptr_q <= next_state_ptr(state_wr_ptr_q);
      if (state_pop) state_rd_ptr_q <= next_state_ptr(state_rd_ptr_q);
      if (state_push != state_pop) begin
        state_level_q <= state_push ? state_level_q + 1'b1 : state_level_q - 1'b1;
      end
    end
  end

  // The layer's last tag is still in the parity register in this cycle.
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      finished[lane].reduced1 =
          reduce(running_q[lane].min1, parity_tag_q.scale, parity_tag_q.offset);
      finished[lane].reduced2 =
          reduce(running_q[lane].min2, parity_tag_q.scale, parity_tag_q.offset);
      finished[lane].idx = running_q[lane].idx;
      finished[lane].sign = running_q[lane].sign;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_push) states_q[state_wr_ptr_q] <= finished;
  end

  // WRITE PHASE

  // The oldest finished layer is written from the head of the Q FIFO, one entry a cycle.
  logic                   write;
  app_t       [Lanes-1:0] new_app;
  msg_t       [Lanes-1:0] new_msg;
  lane_bits_t             new_changed;

  assign write     = state_level_q != '0;
  assign q_pop     = write;
  assign state_pop = write && q_head.tag.last;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      mag_t reduced;
      logic negative;

      reduced = (q_head.tag.position == state_head[lane].idx) ? state_head[lane].reduced2 :
          state_head[lane].reduced1;
      negative = state_head[lane].sign ^ q_head.q[lane][AppWidth-1];

      new_msg[lane] = negative ? -msg_t'(reduced) : msg_t'(reduced);
      new_app[lane] = saturate(wide_t'(q_head.q[lane]) + wide_t'(new_msg[lane]));
      new_changed[lane] = new_app[lane][AppWidth-1] != q_head.read_sign[lane];
    end
  end

  logic wr_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      wr_tag_o     <= q_head.tag;
      wr_app_o     <= new_app;
      wr_msg_o     <= new_msg;
      wr_changed_o <= (new_changed & rows_below(q_head.tag.z)) != '0;
    end
  end

  assign wr_valid_o = wr_valid_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  // Layers in flight, in read order
  int unsigned rd_count_q;
  int unsigned wr_count_q;
  logic        rd_open_q;
  logic        wr_open_q;
  etag_t       pending_q  [$];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_count_q <= 0;
      wr_count_q <= 0;
      rd_open_q  <= 1'b0;
      wr_open_q  <= 1'b0;
      pending_q.delete();
    end else begin
      if (wr_valid_o) begin
        wr_count_q <= wr_count_q + 1;
        wr_open_q  <= !wr_tag_o.last;
        a_write_was_read :
        assert (pending_q.size() != 0)
        else $error("write of entry %0d with no read pending", wr_tag_o.entry);
        if (pending_q.size() != 0) begin
          a_write_in_read_order :
          assert (pending_q[0] == wr_tag_o)
          else
            $error(
                "write of entry %0d out of read order, entry %0d expected",
                wr_tag_o.entry,
                pending_q[0].entry
            );
          void'(pending_q.pop_front());
        end
      end
      if (rd_valid_i) begin
        rd_count_q <= rd_count_q + 1;
        rd_open_q  <= !rd_tag_i.last;
        pending_q.push_back(rd_tag_i);
      end
    end
  end

  a_qfifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> q_push_ready)
  else $error("Q FIFO full, more than %0d entries in flight", CFG.qfifo_depth);

  a_qfifo_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(q_level) == rd_count_q - wr_count_q - 32'(wr_valid_q));

  a_qfifo_ready_for_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write |-> q_pop_valid);

  a_layer_states_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_push |-> state_level_q < state_level_t'(LayerStates) || state_pop)
  else $error("more than %0d finished layers waiting", LayerStates);

  a_first_opens_layer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_i |-> rd_tag_i.first == !rd_open_q);

  a_write_layer_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o |-> wr_tag_o.first == !wr_open_q);

  a_writes_follow_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_count_q <= rd_count_q);

  a_z_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_i |-> rd_tag_i.z != '0 && 32'(rd_tag_i.z) <= Lanes);

  a_scale_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_i |-> rd_tag_i.scale != '0 && 32'(rd_tag_i.scale) <= 16);

  if (CFG.qfifo_depth < 1 || LayerStates < 1) begin : g_depth_check
    $error("Q FIFO and layer states need a depth of at least 1");
  end
`endif

endmodule
