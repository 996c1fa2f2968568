// Boundary vectors of both constituent decoders, kept from one half to the next.
module gr_bnd_store
  import gr_ctc_pkg::*;
#(
  parameter  gr_ctc_cfg_t CFG           = GR_CFG_UNIT,
  localparam int unsigned MaxSubWindows = (CFG.n_max / CFG.windows + SubWinLen - 1) / SubWinLen,
  localparam int unsigned SubWidth      = (MaxSubWindows > 1) ? $clog2(MaxSubWindows) : 1
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  // window-edge values from the neighbours, at the barrier
  input  logic                       bnd_load_i,
  input  logic                       bnd_dec_i,
  input  bnd_vec_t                   alpha_in_i,
  input  bnd_vec_t                   beta_in_i,
  // half in progress
  input  logic                       start_i,
  input  logic                       decoder_i,         // 1 for the interleaved half
  input  logic                       first_iter_i,      // starting vectors are zero
  output metric_vec_t                alpha_init_o,
  // starting vector of a backward sub-window, one cycle after start_rd_i
  input  logic                       start_rd_i,
  input  logic        [SubWidth-1:0] start_sub_i,       // sub-window whose first beta starts it
  input  logic                       start_edge_i,      // window's last sub-window
  output metric_vec_t                start_o,
  // beta at each sub-window start, in sub-window order
  input  logic                       save_i,
  input  metric_vec_t                save_beta_i,
  input  logic                       alpha_end_i,
  input  metric_vec_t                alpha_end_beta_i,
  output bnd_vec_t                   alpha_end_o,
  output bnd_vec_t                   beta_start_o
);

  localparam int unsigned Depth = 2 * MaxSubWindows;
  localparam int unsigned AddrWidth = $clog2(Depth);

  typedef logic signed [MetricWidth-1:0] norm_t;
  typedef bnd_t [NumStates-1:1] norm_vec_t;  // state 0 is zero after normalization

  localparam int unsigned NormWidth = $bits(norm_vec_t);

  // Normalized to state 0 modulo 2^14, then saturated to 12 bits
  function automatic norm_vec_t normalize(metric_vec_t metric);
    norm_vec_t result;
    norm_t     diff;
    for (int s = 1; s < NumStates; s++) begin
      diff = norm_t'(metric[s] - metric[0]);
      if (diff > norm_t'(2047)) result[s] = bnd_t'(2047);
      else if (diff < norm_t'(-2048)) result[s] = bnd_t'(-2048);
      else result[s] = bnd_t'(diff);
    end
    return result;
  endfunction

  function automatic metric_vec_t widen(bnd_vec_t value);
    metric_vec_t result;
    for (int s = 0; s < NumStates; s++) result[s] = metric_t'(value[s]);
    return result;
  endfunction

  // WINDOW EDGES

  bnd_vec_t [1:0] alpha_edge_q;
  bnd_vec_t [1:0] beta_edge_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alpha_edge_q <= '0;
      beta_edge_q  <= '0;
    end else if (bnd_load_i) begin
      alpha_edge_q[bnd_dec_i] <= alpha_in_i;
      beta_edge_q[bnd_dec_i]  <= beta_in_i;
    end
  end

  assign alpha_init_o = first_iter_i ? '0 : widen(alpha_edge_q[decoder_i]);

  // NORMALIZER

  // The last alpha of a half comes after the last sub-window beta, so the two share one
  // normalizer.
  norm_vec_t norm;

  assign norm = normalize(alpha_end_i ? alpha_end_beta_i : save_beta_i);

  // SUB-WINDOW BETAS

  logic                     save_q;
  logic                     save_wait_q;  // write held behind a read
  logic      [SubWidth-1:0] save_sub_q;
  logic      [SubWidth-1:0] save_count_q;
  norm_vec_t                save_norm_q;
  logic                     start_edge_q;
  logic                     ram_read;
  logic                     ram_write;
  logic                     write_due;
  norm_vec_t                ram_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      save_q       <= 1'b0;
      save_wait_q  <= 1'b0;
      save_count_q <= '0;
    end else begin
      save_q      <= save_i && !start_i;
      save_wait_q <= write_due && ram_read;
      if (start_i) save_count_q <= '0;
      else if (save_i) save_count_q <= save_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (save_i) begin
      save_norm_q <= norm;
      save_sub_q  <= save_count_q;
    end
    if (start_rd_i) start_edge_q <= start_edge_i;
  end

  // The store is indexed by decoder and sub-window. Sub-window 0 is kept in beta_start_o
  // instead, because only the left neighbour uses it. A read takes the single port first and
  // a write waits one cycle behind it, which is enough because reads and saves each come once
  // a sub-window.
  assign ram_read  = start_rd_i && !start_edge_i;
  assign write_due = (save_q || save_wait_q) && save_sub_q != '0;
  assign ram_write = write_due && !ram_read;

  gr_ram_1p #(
    .DEPTH(Depth),
    .WIDTH(NormWidth)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (ram_read || ram_write),
    .we_i   (ram_write),
    .addr_i (AddrWidth'({decoder_i, ram_write ? save_sub_q : start_sub_i})),
    .wdata_i(save_norm_q),
    .wmask_i({NormWidth{1'b1}}),
    .rdata_o(ram_rdata)
  );

  always_comb begin
    if (first_iter_i) start_o = '0;
    else if (start_edge_q) start_o = widen(beta_edge_q[decoder_i]);
    else start_o = widen({ram_rdata, bnd_t'(0)});
  end

  // RESULTS OF THE HALF

  norm_vec_t alpha_end_q;
  norm_vec_t beta_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alpha_end_q  <= '0;
      beta_start_q <= '0;
    end else begin
      if (alpha_end_i) alpha_end_q <= norm;
      if (save_q && save_sub_q == '0) beta_start_q <= save_norm_q;
    end
  end

  assign alpha_end_o  = {alpha_end_q, bnd_t'(0)};
  assign beta_start_o = {beta_start_q, bnd_t'(0)};

  // ASSERTIONS

`ifndef SYNTHESIS
  a_bnd_save_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      save_i && !start_i |-> int'(save_count_q) < MaxSubWindows)
  else $error("more than %0d sub-windows saved in one half", MaxSubWindows);

  a_bnd_start_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_rd_i && !start_edge_i |-> start_sub_i != '0 && int'(start_sub_i) < MaxSubWindows)
  else $error("starting vector read for sub-window %0d", start_sub_i);

  // A starting vector is read before the same half saves that sub-window again.
  a_bnd_read_before_save :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_rd_i && !start_edge_i |-> start_sub_i > save_count_q)
  else $error("sub-window %0d read after it was saved in this half", start_sub_i);

  a_bnd_one_normalization :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(alpha_end_i && save_i))
  else $error("alpha end and a sub-window beta in one cycle");

  a_bnd_write_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) save_wait_q |-> !ram_read && !save_q)
  else $error("held write of the boundary store blocked twice");

  a_bnd_load_between_halves :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bnd_load_i |-> !save_i && !start_rd_i)
  else $error("boundary load while a half is running");
`endif

endmodule
