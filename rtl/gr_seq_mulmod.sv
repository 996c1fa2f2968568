// Modular product by shift and add, one multiplier bit a cycle, most significant first.
module gr_seq_mulmod #(
  parameter  int unsigned VALUE_WIDTH      = 13,
  parameter  int unsigned MULTIPLIER_WIDTH = 6,
  localparam int unsigned CountWidth       = $clog2(MULTIPLIER_WIDTH + 1)
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        clear_i,
  input  logic                        start_i,
  input  logic [     VALUE_WIDTH-1:0] multiplicand_i,  // below the modulus
  input  logic [MULTIPLIER_WIDTH-1:0] multiplier_i,
  input  logic [     VALUE_WIDTH-1:0] modulus_i,       // held while busy
  output logic                        done_o,
  output logic [     VALUE_WIDTH-1:0] product_o
);

  typedef logic [VALUE_WIDTH-1:0] value_t;
  typedef logic [VALUE_WIDTH:0] wide_t;
  typedef logic [CountWidth-1:0] count_t;

  logic                          busy_q;
  logic                          done_q;
  count_t                        count_q;
  value_t                        multiplicand_q;
  logic   [MULTIPLIER_WIDTH-1:0] multiplier_q;
  value_t                        product_q;
  wide_t                         doubled;
  value_t                        doubled_mod;
  wide_t                         added;
  value_t                        added_mod;

  // One doubling and one conditional addition, each followed by one conditional subtraction.
  assign doubled = {product_q, 1'b0};
  assign doubled_mod = value_t'((doubled >= wide_t'(modulus_i)) ? doubled - wide_t'(modulus_i) :
                                                                  doubled);
  assign added = wide_t'(doubled_mod)
               + (multiplier_q[MULTIPLIER_WIDTH-1] ? wide_t'(multiplicand_q) : wide_t'(0));
  assign added_mod = value_t'((added >= wide_t'(modulus_i)) ? added - wide_t'(modulus_i) : added);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      count_q <= '0;
    end else if (clear_i) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      count_q <= '0;
    end else if (start_i) begin
      busy_q  <= 1'b1;
      done_q  <= 1'b0;
      count_q <= count_t'(MULTIPLIER_WIDTH);
    end else begin
      done_q <= busy_q && count_q == count_t'(1);
      if (busy_q) begin
        busy_q  <= count_q != count_t'(1);
        count_q <= count_q - 1'b1;
      end
    end
  end

  // DATAPATH

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      multiplicand_q <= multiplicand_i;
      multiplier_q   <= multiplier_i;
      product_q      <= '0;
    end else if (busy_q) begin
      multiplier_q <= multiplier_q << 1;
      product_q    <= added_mod;
    end
  end
  assign done_o = done_q;
  assign product_o = product_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  logic running;

  assign running = busy_q && !clear_i;

  a_multiplicand_reduced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> multiplicand_i < modulus_i);

  a_modulus_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running |-> $stable(modulus_i));

  a_product_reduced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> product_q < modulus_i);
`endif

endmodule
