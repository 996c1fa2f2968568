// Formal harness of one address generator: without start, abort or a take its state holds.
module fv_ilv_agen_hold
  import gr_ctc_pkg::*;
(
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic                         start_i,
  input logic                         abort_i,
  input logic                         interleaved_i,
  input bank_t                        window_i,
  input ilv_const_t                   ilv_i,
  input len_t                         win_len_i,
  input len_t                         last_len_i,
  input win_count_t                   win_eff_i,
  input logic       [SubWinWidth-1:0] first_sub_i,
  input logic       [SubWinWidth-1:0] first_last_i,
  input logic                         ready_i
);

  // Every register of the generator, so that a stall provably changes nothing
  typedef struct packed {
    logic     valid;
    logic     more;
    logic     interleaved;
    bo_addr_t addr;
    couple_t  next;
    couple_t  bottom;
    couple_t  top;
    bo_addr_t base;
    bo_addr_t up;
  } agen_state_t;

  logic        valid;
  bo_addr_t    addr;
  agen_state_t state;
  agen_state_t state_q;
  logic        idle_step_q = 1'b0;

  gr_ilv_agen dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (start_i),
    .abort_i      (abort_i),
    .interleaved_i(interleaved_i),
    .window_i     (window_i),
    .ilv_i        (ilv_i),
    .win_len_i    (win_len_i),
    .last_len_i   (last_len_i),
    .win_eff_i    (win_eff_i),
    .first_sub_i  (first_sub_i),
    .first_last_i (first_last_i),
    .ready_i      (ready_i),
    .valid_o      (valid),
    .addr_o       (addr)
  );

  assign state = '{
          valid: dut.valid_q,
          more: dut.more_q,
          interleaved: dut.interleaved_q,
          addr: dut.addr_q,
          next: dut.next_q,
          bottom: dut.bottom_q,
          top: dut.top_q,
          base: dut.base_q,
          up: dut.up_q
      };

  // A cycle with reset released and neither start, abort nor a taken address
  always_ff @(posedge clk_i) begin
    state_q     <= state;
    idle_step_q <= rst_ni && !start_i && !abort_i && !(valid && ready_i);
  end

  always_comb begin
    if (idle_step_q && rst_ni) assert (state == state_q);
    if (rst_ni && valid) assert (addr == dut.addr_q);
  end

endmodule
