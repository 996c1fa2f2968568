// Formal harness of the window address generators over a free legal job at one small N.
module fv_ilv_agen
  import gr_ctc_pkg::*;
#(
  parameter  int unsigned WINDOWS    = 4,
  parameter  int unsigned N          = 32,
  localparam int unsigned CountWidth = $clog2(N + 8)
) (
  input logic clk_i
);

  localparam int unsigned MathWidth = 2 * $clog2(N) + 2;
  localparam int unsigned DoneCycle = N + 1;  // every window has finished with ready high

  typedef logic [MathWidth-1:0] math_t;

  // Quotient and remainder by L, from the multiples of L that a small block can reach
  function automatic bo_addr_t to_bank_offset(math_t value, math_t length);
    bo_addr_t result;
    result = '0;
    for (int unsigned bank = 1; bank <= WINDOWS; bank++) begin
      if (math_t'(bank) * length <= value) result.bank = bank_t'(bank);
    end
    result.offset = couple_t'(value - math_t'(result.bank) * length);
    return result;
  endfunction

  function automatic math_t first_sub_of(math_t length);
    return ((length - 1'b1) & math_t'(SubWinLen - 1)) + 1'b1;
  endfunction

  // RESET, START AND FREE JOB

  logic                   started_q = 1'b0;
  logic                   start_sent_q = 1'b0;
  logic                   rst_ni;
  logic                   start;
  logic  [CountWidth-1:0] cycle_q = '0;
  math_t                  n_q;
  math_t                  p0_q;  // free initial values, held
  math_t                  p1_q;
  math_t                  p2_q;
  math_t                  p3_q;
  math_t                  windows_q;
  logic                   interleaved_q;

  assign rst_ni = started_q;
  assign n_q    = math_t'(N);
  assign start  = started_q && !start_sent_q;

  always_ff @(posedge clk_i) begin
    started_q     <= 1'b1;
    start_sent_q  <= started_q;
    p0_q          <= p0_q;
    p1_q          <= p1_q;
    p2_q          <= p2_q;
    p3_q          <= p3_q;
    windows_q     <= windows_q;
    interleaved_q <= interleaved_q;
    if (start_sent_q && cycle_q != '1) cycle_q <= cycle_q + 1'b1;
  end

  // LEGAL JOB

  math_t q_offset[4];
  math_t residue [4];

  always_comb begin
    q_offset[0] = '0;
    q_offset[1] = (n_q >> 1) + p1_q;
    q_offset[2] = p2_q;
    q_offset[3] = (n_q >> 1) + p3_q;
    for (int unsigned r = 0; r < 4; r++)
    residue[r] = ((p0_q * math_t'(r) + q_offset[r] + 1'b1) % n_q) & 3;
  end

  always_comb begin
    assume (p0_q >= 1 && p0_q < n_q && p0_q[0]);
    for (int unsigned prime = 3; prime <= N / 4; prime += 2) begin
      if (N % prime == 0) assume (p0_q % math_t'(prime) != 0);
    end
    assume (p1_q < n_q && p2_q < n_q && p3_q < n_q);
    for (int unsigned r = 0; r < 4; r++) begin
      for (int unsigned s = r + 1; s < 4; s++) assume (residue[r] != residue[s]);
    end
    assume (windows_q >= 1 && windows_q <= math_t'(WINDOWS));
  end

  // JOB CONSTANTS FROM THEIR DEFINITIONS

  math_t      length;
  math_t      count;
  math_t      last_length;
  ilv_const_t ilv;

  always_comb begin
    length = '0;
    for (int unsigned w = 1; w <= WINDOWS; w++) begin
      if (windows_q == math_t'(w)) length = 4 * ((n_q + math_t'(4 * w - 1)) / math_t'(4 * w));
    end
    count = '0;
    last_length = '0;
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      if (math_t'(w) * length < n_q) begin
        count = math_t'(w + 1);
        last_length = n_q - math_t'(w) * length;
      end
    end
    ilv = '0;
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      if (math_t'(w) < count) begin
        ilv.win_start[w] = to_bank_offset(
          (p0_q * (math_t'(w) * length + first_sub_of(
            (math_t'(w) == count - 1) ? last_length : length
          ) - 1)) % n_q,
          length
        );
      end
    end
    for (int unsigned r = 0; r < 4; r++)
    ilv.q_offset[r] = to_bank_offset((q_offset[r] + 1) % n_q, length);
    ilv.step_down = to_bank_offset(n_q - p0_q, length);
    ilv.step_sub  = to_bank_offset((p0_q * math_t'(SubWinLen)) % n_q, length);
  end

  // ADDRESS GENERATORS

  logic     [WINDOWS-1:0] valid;
  bo_addr_t [WINDOWS-1:0] addr;
  logic     [WINDOWS-1:0] take;
  math_t                  couple[WINDOWS];

  // Every window takes an address in every cycle. That the address order does not depend on
  // ready is a separate property of one generator.

  for (genvar w = 0; w < WINDOWS; w++) begin : g_window
    gr_ilv_agen u_agen (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start),
      .abort_i      (1'b0),
      .interleaved_i(interleaved_q),
      .window_i     (bank_t'(w)),
      .ilv_i        (ilv),
      .win_len_i    (len_t'(length)),
      .last_len_i   (len_t'(last_length)),
      .win_eff_i    (win_count_t'(count)),
      .first_sub_i  (SubWinWidth'(first_sub_of(length))),
      .first_last_i (SubWinWidth'(first_sub_of(last_length))),
      .ready_i      (1'b1),
      .valid_o      (valid[w]),
      .addr_o       (addr[w])
    );

    assign take[w]   = valid[w];
    assign couple[w] = math_t'(addr[w].bank) * length + math_t'(addr[w].offset);
  end

  // NO COUPLE TWICE, EVERY COUPLE ONCE

  // One free couple is watched instead of a bitmap of all of them, which keeps the unrolled
  // problem small and still covers every couple. Every window then gives exactly its length in
  // couples below N, so no couple twice also means every couple once.
  math_t                  watched_q;  // free initial value, held
  logic  [           1:0] hits_q = '0;
  logic  [           1:0] hits_now;
  logic  [CountWidth-1:0] taken_q                                [WINDOWS] = '{default: '0};
  math_t                  window_length                          [WINDOWS];

  always_comb begin
    hits_now = '0;
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      if (take[w] && couple[w] == watched_q) hits_now = hits_now + 1'b1;
      window_length[w] = (math_t'(w) >= count) ? '0 :
                         (math_t'(w) == count - 1) ? last_length : length;
    end
  end

  always_ff @(posedge clk_i) begin
    watched_q <= watched_q;
    hits_q    <= (hits_q + hits_now > 2'd1) ? 2'd2 : hits_q + hits_now;
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      if (take[w] && taken_q[w] != '1) taken_q[w] <= taken_q[w] + 1'b1;
    end
  end

  always_comb begin
    assume (watched_q < n_q);
    if (rst_ni) begin
      for (int unsigned w = 0; w < WINDOWS; w++) begin
        if (valid[w]) begin
          assert (math_t'(addr[w].offset) < length);
          assert (math_t'(addr[w].bank) < count);
          assert (couple[w] < n_q);
        end
        if (cycle_q == CountWidth'(DoneCycle)) begin
          assert (!valid[w]);
          assert (math_t'(taken_q[w]) == window_length[w]);
        end
      end
      assert (hits_q + hits_now <= 2'd1);
    end
  end

  // REACHABILITY

  logic complete;

  assign complete = rst_ni && cycle_q == CountWidth'(DoneCycle) && hits_q == 2'd1;

  if (N < NMin || N % 4 != 0 || N % 7 == 0) begin : g_bad_length
    $error("N must be a legal block length");
  end

  always_comb begin
    if (WINDOWS > 1) cover (complete && interleaved_q && count >= 2);
    if (N > SubWinLen) cover (complete && interleaved_q && length > math_t'(SubWinLen));
  end

endmodule
