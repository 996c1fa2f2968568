// Running peak search over the correlator's metric stream, earliest of equal peaks.
module gr_dmd_acq_peak #(
  parameter int unsigned CorrWidth = 17,
  parameter int unsigned TauWidth = 8,
  localparam int unsigned Lanes = 2
) (
  input logic clk_i,
  input logic rst_ni,
  input logic clear_i,
  input logic [gr_dmd_pkg::HalfWindowWidth-1:0] half_window_i,
  // metric stream, offsets tau and tau + 1 a cycle in increasing order
  input logic in_valid_i,
  input logic signed [TauWidth-1:0] in_tau_i,
  input logic in_last_i,
  input logic [Lanes-1:0][gr_dmd_pkg::MetricWidth-1:0] in_metric_i,
  input logic [Lanes-1:0][gr_dmd_pkg::MetricWidth-1:0] in_energy_i,  // E / 4
  input logic signed [Lanes-1:0][gr_dmd_pkg::SegmentsMax-1:0][1:0][CorrWidth-1:0] in_corr_i,
  // the peak once the stream has ended
  output logic done_o,
  output logic signed [TauWidth-1:0] tau_o,
  output logic [gr_dmd_pkg::MetricWidth-1:0] metric_o,
  output logic [gr_dmd_pkg::MetricWidth-1:0] left_o,
  output logic [gr_dmd_pkg::MetricWidth-1:0] right_o,
  output logic [gr_dmd_pkg::MetricWidth-1:0] energy_o,
  output logic signed [gr_dmd_pkg::SegmentsMax-1:0][1:0][CorrWidth-1:0] corr_o,
  output logic signed [gr_dmd_pkg::SegmentsMax-1:0][1:0][CorrWidth-1:0] left_corr_o,
  output logic signed [gr_dmd_pkg::SegmentsMax-1:0][1:0][CorrWidth-1:0] right_corr_o
);

  import gr_dmd_pkg::*;

  typedef logic [MetricWidth-1:0] metric_t;
  typedef logic signed [TauWidth-1:0] tau_t;
  typedef logic signed [SegmentsMax-1:0][1:0][CorrWidth-1:0] corr_vec_t;

  // STATE

  logic      found_q;
  logic      need_right_q;
  logic      done_q;
  tau_t      tau_q;
  metric_t   metric_q;
  metric_t   left_q;
  metric_t   right_q;
  metric_t   previous_q;
  metric_t   energy_q;
  corr_vec_t corr_q;
  corr_vec_t left_corr_q;
  corr_vec_t right_corr_q;
  corr_vec_t previous_corr_q;

  // UPDATE

  logic      found_d;
  logic      need_right_d;
  tau_t      tau_d;
  metric_t   metric_d;
  metric_t   left_d;
  metric_t   right_d;
  metric_t   previous_d;
  metric_t   energy_d;
  corr_vec_t corr_d;
  corr_vec_t left_corr_d;
  corr_vec_t right_corr_d;
  corr_vec_t previous_corr_d;
  tau_t      window_edge;

  assign window_edge = tau_t'({half_window_i, 1'b0});

  // The even lane is the earlier offset, so it is taken first.
  always_comb begin
    found_d         = found_q;
    need_right_d    = need_right_q;
    tau_d           = tau_q;
    metric_d        = metric_q;
    left_d          = left_q;
    right_d         = right_q;
    previous_d      = previous_q;
    energy_d        = energy_q;
    corr_d          = corr_q;
    left_corr_d     = left_corr_q;
    right_corr_d    = right_corr_q;
    previous_corr_d = previous_corr_q;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      tau_t offset;
      offset = in_tau_i + tau_t'(lane);
      if (need_right_d) begin
        right_d      = in_metric_i[lane];
        right_corr_d = in_corr_i[lane];
        need_right_d = 1'b0;
      end
      if (offset >= -window_edge && offset <= window_edge &&
          (!found_d || in_metric_i[lane] > metric_d)) begin
        found_d      = 1'b1;
        need_right_d = 1'b1;
        tau_d        = offset;
        metric_d     = in_metric_i[lane];
        energy_d     = in_energy_i[lane];
        left_d       = previous_d;
        left_corr_d  = previous_corr_d;
        corr_d       = in_corr_i[lane];
      end
      previous_d = in_metric_i[lane];
      previous_corr_d = in_corr_i[lane];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_q      <= 1'b0;
      need_right_q <= 1'b0;
      done_q       <= 1'b0;
    end else begin
      done_q <= in_valid_i && in_last_i;
      if (clear_i) begin
        found_q      <= 1'b0;
        need_right_q <= 1'b0;
      end else if (in_valid_i) begin
        found_q      <= found_d;
        need_right_q <= need_right_d;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      tau_q           <= tau_d;
      metric_q        <= metric_d;
      left_q          <= left_d;
      right_q         <= right_d;
      previous_q      <= previous_d;
      energy_q        <= energy_d;
      corr_q          <= corr_d;
      left_corr_q     <= left_corr_d;
      right_corr_q    <= right_corr_d;
      previous_corr_q <= previous_corr_d;
    end
  end

  assign done_o   = done_q;
  assign tau_o    = tau_q;
  assign metric_o = metric_q;
  assign left_o   = left_q;
  assign right_o  = right_q;
  assign energy_o = energy_q;
  assign corr_o   = corr_q;
  assign left_corr_o = left_corr_q;
  assign right_corr_o = right_corr_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  // The stream covers both neighbours of every offset of the window.
  a_found_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q |-> found_q && !need_right_q);

  // A metric of one or more needs E >= 4, so the amplitude never starts from zero.
  a_energy_at_peak :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_q && metric_q != '0 |-> energy_q != '0);

  a_no_clear_in_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> !in_valid_i);
`endif

endmodule
