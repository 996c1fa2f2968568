// Synchronous show-ahead FIFO in flops, or in a two-port RAM above a size threshold.
module gr_fifo #(
  parameter  type         data_t             = logic,
  parameter  int unsigned DEPTH              = 4,
  parameter  int unsigned RAM_THRESHOLD_BITS = 4096,
  localparam int unsigned LevelWidth         = $clog2(DEPTH + 1)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   push_valid_i,
  output logic                   push_ready_o,
  input  data_t                  push_data_i,
  output logic                   pop_valid_o,
  input  logic                   pop_ready_i,
  output data_t                  pop_data_o,
  output logic  [LevelWidth-1:0] level_o
);

  localparam int unsigned DataWidth = $bits(data_t);
  localparam int unsigned PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam bit UseRam = DEPTH * DataWidth > RAM_THRESHOLD_BITS;

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [LevelWidth-1:0] level_t;

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (ptr == ptr_t'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  logic   push;
  logic   pop;
  ptr_t   write_ptr_q;
  ptr_t   read_ptr_q;
  level_t level_q;

  // LEVEL AND HANDSHAKES

  // A full FIFO takes no push even when it pops in the same cycle, to keep ready registered.
  assign push_ready_o = level_q != level_t'(DEPTH);
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;
  assign level_o = level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (push != pop) begin
      level_q <= push ? level_q + 1'b1 : level_q - 1'b1;
    end
  end

  if (!UseRam) begin : g_flops

    // FLOP STORAGE

    data_t storage_q[DEPTH];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_ptr_q <= '0;
        read_ptr_q  <= '0;
      end else begin
        if (push) write_ptr_q <= next_ptr(write_ptr_q);
        if (pop) read_ptr_q <= next_ptr(read_ptr_q);
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) storage_q[write_ptr_q] <= push_data_i;
    end

    assign pop_valid_o = level_q != '0;
    assign pop_data_o  = storage_q[read_ptr_q];

  end else begin : g_ram

    // RAM STORAGE

    localparam int unsigned OutDepth = 2;

    level_t ram_level_q;  // written, not yet read
    logic read_pending_q;  // RAM data arrives this cycle
    logic ram_write;
    logic ram_read;
    logic bypass;
    data_t ram_rdata;

    logic [1:0] out_count_q;
    logic [1:0] out_kept;

    data_t out_q[OutDepth];
    data_t out_d[OutDepth];

    // Pushes go straight to the output stage while nothing older is in the RAM or in flight.
    assign out_kept = out_count_q - 2'(pop);
    assign bypass = push && ram_level_q == '0 && !read_pending_q && out_kept < 2'(OutDepth);
    assign ram_write = push && !bypass;
    assign ram_read = ram_level_q != '0 && out_kept + 2'(read_pending_q) < 2'(OutDepth);

    gr_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(DataWidth)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_write),
      .waddr_i(write_ptr_q),
      .wdata_i(push_data_i),
      .wmask_i({DataWidth{1'b1}}),
      .re_i   (ram_read),
      .raddr_i(read_ptr_q),
      .rdata_o(ram_rdata)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_ptr_q    <= '0;
        read_ptr_q     <= '0;
        ram_level_q    <= '0;
        read_pending_q <= 1'b0;
      end else begin
        if (ram_write) write_ptr_q <= next_ptr(write_ptr_q);
        if (ram_read) read_ptr_q <= next_ptr(read_ptr_q);
        if (ram_write != ram_read) begin
          ram_level_q <= ram_write ? ram_level_q + 1'b1 : ram_level_q - 1'b1;
        end
        read_pending_q <= ram_read;
      end
    end

    // OUTPUT STAGE

    always_comb begin
      out_d = out_q;
      if (pop) out_d[0] = out_q[1];
      if (read_pending_q) begin
        out_d[out_kept[0]] = ram_rdata;
      end else if (bypass) begin
        out_d[out_kept[0]] = push_data_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_count_q <= '0;
      end else begin
        out_count_q <= out_kept + 2'(read_pending_q || bypass);
      end
    end

    always_ff @(posedge clk_i) begin
      out_q <= out_d;
    end

    assign pop_valid_o = out_count_q != '0;
    assign pop_data_o  = out_q[0];

  end

  // ASSERTIONS

`ifndef SYNTHESIS
  logic pop_waiting;
  assign pop_waiting = pop_valid_o && !pop_ready_i;

  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_q == level_t'(DEPTH) |-> !push_ready_o);

  a_no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o |-> level_q != '0);

  if (2 ** LevelWidth - 1 > DEPTH) begin : g_level_bound
    a_level_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) level_q <= level_t'(DEPTH));
  end

  a_pop_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_waiting |=> pop_valid_o);

  a_pop_data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_waiting |=> $stable(pop_data_o));

  if (UseRam) begin : g_ram_checks
    a_out_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) g_ram.out_count_q <= 2'(g_ram.OutDepth));

    a_level_sum :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        level_q == g_ram.ram_level_q + level_t'(g_ram.read_pending_q) + level_t'(g_ram.out_count_q));
  end

  if (DEPTH < 1) begin : g_depth_check
    $error("DEPTH must be at least 1");
  end
`endif

endmodule
