// Iterative vectoring CORDIC: angle of an integer vector in 2^-24 cycle.
module gr_dmd_cordic #(
  parameter int unsigned InWidth  = 36,
  parameter int unsigned PerCycle = 3
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      start_i,
  input  logic signed [InWidth-1:0] x_i,
  input  logic signed [InWidth-1:0] y_i,
  output logic                      done_o,
  output logic        [       23:0] angle_o
);

  localparam int unsigned AngleWidth = 24;
  localparam int unsigned NormWidth = 22;  // magnitude bits after normalization
  localparam int unsigned RailWidth = NormWidth + 4;  // CORDIC growth and sign
  localparam int unsigned Iterations = 15;
  localparam int unsigned Steps = (Iterations + PerCycle - 1) / PerCycle;
  localparam int unsigned StepWidth = $clog2(Steps + 1);
  localparam int unsigned WideWidth = InWidth + 1;
  localparam int unsigned LengthWidth = $clog2(WideWidth + 1);

  typedef logic signed [RailWidth-1:0] rail_t;
  typedef logic [AngleWidth-1:0] angle_t;
  typedef logic signed [WideWidth-1:0] wide_t;
  typedef logic [LengthWidth-1:0] length_t;

  // round(2^24 atan(2^-i) / (2 pi))
  localparam angle_t Atan[Iterations] = '{
      24'd2097152,
      24'd1238021,
      24'd654136,
      24'd332050,
      24'd166669,
      24'd83416,
      24'd41718,
      24'd20860,
      24'd10430,
      24'd5215,
      24'd2608,
      24'd1304,
      24'd652,
      24'd326,
      24'd163
  };

  // HALF PLANE AND LENGTH

  wide_t   flip_x;
  wide_t   flip_y;
  wide_t   magnitude;
  length_t length;
  angle_t  start_angle;

  // Flipping the vector leaves its rails' magnitudes, so the length is taken from the inputs.
  always_comb begin
    if (x_i < 0) begin
      flip_x = -wide_t'(x_i);
      flip_y = -wide_t'(y_i);
      start_angle = angle_t'(1) << (AngleWidth - 1);
    end else begin
      flip_x = wide_t'(x_i);
      flip_y = wide_t'(y_i);
      start_angle = '0;
    end
    magnitude = (x_i < 0 ? -wide_t'(x_i) : wide_t'(x_i)) | (y_i < 0 ? -wide_t'(y_i) : wide_t'(y_i));

    length = '0;
    for (int unsigned bit_index = 0; bit_index < WideWidth; bit_index++) begin
      if (magnitude[bit_index]) length = length_t'(bit_index + 1);
    end
  end

  // NORMALIZATION

  logic    prepare_q;  // the normalized vector is loaded this cycle
  wide_t   flip_x_q;
  wide_t   flip_y_q;
  // Yosys takes this register for a state machine, and its FSM pass then crashes when the coarse
  // synthesis runs twice, as in the layout flow's hierarchical synthesis, so extraction is off.
  (* fsm_encoding = "none" *)
  length_t length_q;
  rail_t   norm_x;
  rail_t   norm_y;

  always_comb begin
    if (length_q > length_t'(NormWidth)) begin
      norm_x = rail_t'(flip_x_q >>> (length_q - length_t'(NormWidth)));
      norm_y = rail_t'(flip_y_q >>> (length_q - length_t'(NormWidth)));
    end else begin
      norm_x = rail_t'(flip_x_q <<< (length_t'(NormWidth) - length_q));
      norm_y = rail_t'(flip_y_q <<< (length_t'(NormWidth) - length_q));
    end
  end

  // ITERATIONS

  logic                   running_q;
  logic   [StepWidth-1:0] step_q;
  logic                   done_q;
  logic                   zero_q;
  rail_t                  x_q;
  rail_t                  y_q;
  angle_t                 z_q;

  typedef struct packed {
    rail_t  x;
    rail_t  y;
    angle_t z;
  } vector_t;

  // One micro-rotation towards the x axis
  function automatic vector_t iterate(vector_t value, int unsigned shift);
    vector_t result;
    if (shift >= Iterations) begin
      result = value;
    end else if (!value.y[RailWidth-1]) begin
      result.x = value.x + (value.y >>> shift);
      result.y = value.y - (value.x >>> shift);
      result.z = value.z + Atan[shift];
    end else begin
      result.x = value.x - (value.y >>> shift);
      result.y = value.y + (value.x >>> shift);
      result.z = value.z - Atan[shift];
    end
    return result;
  endfunction

  // The micro-rotations of one cycle
  function automatic vector_t iterate_step(vector_t value, logic [StepWidth-1:0] step);
    vector_t result;
    result = value;
    for (int unsigned k = 0; k < PerCycle; k++) begin
      result = iterate(result, int'(step) * PerCycle + k);
    end
    return result;
  endfunction

  vector_t stepped;

  assign stepped = iterate_step('{x: x_q, y: y_q, z: z_q}, step_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prepare_q <= 1'b0;
      running_q <= 1'b0;
      step_q    <= '0;
      done_q    <= 1'b0;
    end else begin
      prepare_q <= start_i;
      done_q    <= running_q && step_q == StepWidth'(Steps - 1);
      if (prepare_q) begin
        running_q <= 1'b1;
        step_q    <= '0;
      end else if (running_q) begin
        running_q <= step_q != StepWidth'(Steps - 1);
        step_q    <= step_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      flip_x_q <= flip_x;
      flip_y_q <= flip_y;
      length_q <= length;
      z_q      <= start_angle;
      zero_q   <= length == '0;
    end else if (prepare_q) begin
      x_q <= norm_x;
      y_q <= norm_y;
    end else if (running_q) begin
      x_q <= stepped.x;
      y_q <= stepped.y;
      z_q <= stepped.z;
    end
  end

  assign done_o  = done_q;
  assign angle_o = zero_q ? '0 : z_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !running_q && !prepare_q);

  a_step_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running_q |-> step_q < StepWidth'(Steps));

  if (InWidth + 1 < NormWidth) begin : g_width_check
    $error("InWidth must be at least %0d", NormWidth - 1);
  end
`endif

endmodule
