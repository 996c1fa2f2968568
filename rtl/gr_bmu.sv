// Branch metrics of one couple from its exchange word and soft inputs.
module gr_bmu
  import gr_ctc_pkg::*;
(
  input  ext_word_t             word_i,         // as read, natural orientation
  input  couple_in_t            couple_i,
  input  logic                  interleaved_i,
  input  logic                  swap_i,         // even interleaved position
  input  logic                  zero_word_i,    // first half of a job
  output gamma_t     [3:0][3:0] gamma_o,        // by [z][{y, w}]
  output ext_val_t   [3:1]      intrinsic_o,    // systematic value by z
  output logic       [1:0]      old_dec_o
);

  localparam int unsigned ParityWidth = SoftWidth + 1;

  typedef logic signed [ParityWidth-1:0] parity_sum_t;

  ext_word_t         word;
  ext_val_t    [3:1] apr;  // a-priori value by z
  soft_t             soft_a;
  soft_t             soft_b;
  soft_t             soft_y;
  soft_t             soft_w;
  parity_sum_t [3:0] parity_sum;  // by {y, w}
  gamma_t      [3:0] base;  // apr(z) + in(z)

  // WORD AFTER SWAP AND FIRST-HALF ZERO

  always_comb begin
    word = word_i;
    if (swap_i) begin
      word.v01 = word_i.v10;
      word.v10 = word_i.v01;
      word.dec = {word_i.dec[0], word_i.dec[1]};
    end
    if (zero_word_i) word = '0;
  end

  assign apr = {word.v11, word.v10, word.v01};
  assign old_dec_o = word.dec;

  // SOFT VALUES OF THE HALF

  // The interleaved half has no systematic values of its own, so A and B enter as zero and
  // the extrinsic and written word need no further case on the half type.
  assign soft_a = interleaved_i ? '0 : couple_i.a;
  assign soft_b = interleaved_i ? '0 : couple_i.b;
  assign soft_y = interleaved_i ? couple_i.y2 : couple_i.y1;
  assign soft_w = interleaved_i ? couple_i.w2 : couple_i.w1;

  assign intrinsic_o[1] = ext_val_t'(soft_b);
  assign intrinsic_o[2] = ext_val_t'(soft_a);
  assign intrinsic_o[3] = ext_val_t'(soft_a) + ext_val_t'(soft_b);

  // DISTINCT GAMMAS

  assign parity_sum[0] = '0;
  assign parity_sum[1] = parity_sum_t'(soft_w);
  assign parity_sum[2] = parity_sum_t'(soft_y);
  assign parity_sum[3] = parity_sum_t'(soft_y) + parity_sum_t'(soft_w);

  assign base[0] = '0;
  for (genvar z = 1; z < 4; z++) begin : g_base
    assign base[z] = gamma_t'(apr[z]) + gamma_t'(intrinsic_o[z]);
  end

  for (genvar z = 0; z < 4; z++) begin : g_input
    for (genvar yw = 0; yw < 4; yw++) begin : g_parity
      assign gamma_o[z][yw] = base[z] + gamma_t'(parity_sum[yw]);
    end
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  // Every gamma is an exact integer, so none of the narrow sums may wrap.
  always_comb begin
    int exact;
    for (int z = 0; z < 4; z++) begin
      for (int yw = 0; yw < 4; yw++) begin
        exact = (z == 0) ? 0 : int'(apr[z]) + int'(intrinsic_o[z]);
        if (yw[1]) exact += int'(soft_y);
        if (yw[0]) exact += int'(soft_w);
        a_bmu_exact :
        assert final (int'(gamma_o[z][yw]) == exact)
        else $error("gamma of z = %0d wrapped", z);
      end
    end
  end
`endif

endmodule
