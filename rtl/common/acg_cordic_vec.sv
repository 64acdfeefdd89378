// acg_cordic_vec: pipelined vectoring CORDIC, atan2 and magnitude, one input a cycle.
// Function: for signed (x_i, y_i) of IN_W bits in any quadrant: phase_o = atan2(y, x) as a
//   two's complement fraction of a full turn (2^PH_W = 360 degrees), mag_o = K * |(x, y)|
//   with the CORDIC gain K (about 1.6468) not compensated. Stage 0 pre-rotates by +-90
//   degrees into the right half-plane; stages 1 .. ITER are the micro-rotations i = 0 ..
//   ITER - 1 with arithmetic shifts (floor) on GUARD extra fraction bits and an arctangent
//   table rounded to nearest at elaboration. The exact integer algorithm, which a model
//   matches bit for bit, is in the common-cells chapter of the documentation.
// Latency: ITER + 1 cycles from valid_i to valid_o; one input every cycle.
// Handshakes: valid only (no back-pressure); tag_i travels with its sample to tag_o.
// (0, 0) gives mag_o = 0 and the phase of the all-clockwise rotation sequence.
module acg_cordic_vec #(
    parameter  int unsigned IN_W  = 16,
    parameter  int unsigned ITER  = 16,
    parameter  int unsigned PH_W  = 16,
    parameter  int unsigned GUARD = 2,
    parameter  type         tag_t = logic,
    localparam int unsigned MAG_W = IN_W + 2
) (
    // Clock and reset
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Input vector
    input  logic                    valid_i,
    input  logic signed [ IN_W-1:0] x_i,
    input  logic signed [ IN_W-1:0] y_i,
    input  tag_t                    tag_i,
    // Result
    output logic                    valid_o,
    output logic        [MAG_W-1:0] mag_o,
    output logic signed [ PH_W-1:0] phase_o,
    output tag_t                    tag_o
);

  // Datapath width: one bit for the negation of the most negative input, one for the gain
  // (K * sqrt(2) * 2^(IN_W-1) < 2^(IN_W+1)), GUARD fraction bits.
  localparam int unsigned DW = IN_W + 2 + GUARD;
  localparam int unsigned MAX_ITER = acg_pkg::CORDIC_MAX_ITER;

  if ((IN_W < 2) || (ITER < 1) || (ITER > MAX_ITER) || (PH_W < 4) || (PH_W > 32))
  begin : g_param_check
    $error("acg_cordic_vec: need IN_W >= 2, 1 <= ITER <= 32, 4 <= PH_W <= 32");
  end

  // atan(2^-i) / (2 * pi), a fraction of a full turn (acg_pkg, shared by both CORDIC cells).
  localparam real ATAN_TURNS[MAX_ITER] = acg_pkg::CORDIC_ATAN_TURNS;

  typedef logic signed [DW-1:0] dp_t;
  typedef logic signed [PH_W-1:0] ph_t;


  localparam ph_t QUARTER_TURN = ph_t'(1) <<< (PH_W - 2);

  // Pipeline registers: index s holds the state after stage s (0 = pre-rotation).
  logic valid_q[ITER+1];
  dp_t  x_q    [ITER+1];
  dp_t  y_q    [ITER+1];
  ph_t  z_q    [ITER+1];
  tag_t tag_q  [ITER+1];

  // ------------------------------------------------------------------------------------------
  // Stage 0: scale by 2^GUARD and rotate into the right half-plane.
  //   x >= 0          : (x, y),  z = 0
  //   x <  0, y >= 0  : (y, -x), z = +1/4 turn  (rotation by -90 degrees)
  //   x <  0, y <  0  : (-y, x), z = -1/4 turn  (rotation by +90 degrees)
  // ------------------------------------------------------------------------------------------
  dp_t  x_ext;
  dp_t  y_ext;
  dp_t  x_pre;
  dp_t  y_pre;
  ph_t  z_pre;

  assign x_ext = dp_t'(x_i) <<< GUARD;
  assign y_ext = dp_t'(y_i) <<< GUARD;

  always_comb begin
    if (!x_i[IN_W-1]) begin
      x_pre = x_ext;
      y_pre = y_ext;
      z_pre = '0;
    end else if (!y_i[IN_W-1]) begin
      x_pre = y_ext;
      y_pre = -x_ext;
      z_pre = QUARTER_TURN;
    end else begin
      x_pre = -y_ext;
      y_pre = x_ext;
      z_pre = -QUARTER_TURN;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[0] <= 1'b0;
    end else begin
      valid_q[0] <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      x_q[0]   <= x_pre;
      y_q[0]   <= y_pre;
      z_q[0]   <= z_pre;
      tag_q[0] <= tag_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stages 1 .. ITER: micro-rotation i = s - 1, direction from the sign of y:
  //   y >= 0: x += y >>> i, y -= x >>> i, z += atan_i
  //   y <  0: x -= y >>> i, y += x >>> i, z -= atan_i
  // One add/subtract of DW bits per register stage.
  // ------------------------------------------------------------------------------------------
  for (genvar s = 1; s <= ITER; s++) begin : g_stage
    localparam int unsigned I = s - 1;
    // Table constant: round to nearest of atan(2^-i) / (2 * pi) * 2^PH_W.
    localparam ph_t ATAN_I = ph_t'($rtoi(ATAN_TURNS[I] * (2.0 ** PH_W) + 0.5));
    dp_t  x_shift;
    dp_t  y_shift;
    dp_t  x_next;
    dp_t  y_next;
    ph_t  z_next;
    logic y_neg;

    assign x_shift = x_q[s-1] >>> I;
    assign y_shift = y_q[s-1] >>> I;
    assign y_neg   = y_q[s-1][DW-1];

    always_comb begin
      if (!y_neg) begin
        x_next = x_q[s-1] + y_shift;
        y_next = y_q[s-1] - x_shift;
        z_next = z_q[s-1] + ATAN_I;
      end else begin
        x_next = x_q[s-1] - y_shift;
        y_next = y_q[s-1] + x_shift;
        z_next = z_q[s-1] - ATAN_I;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[s] <= 1'b0;
      end else begin
        valid_q[s] <= valid_q[s-1];
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_q[s-1]) begin
        x_q[s]   <= x_next;
        y_q[s]   <= y_next;
        z_q[s]   <= z_next;
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  // x never decreases from stage 0 on and starts non-negative, so the magnitude is the
  // non-negative x with the guard bits dropped (floor).
  assign valid_o = valid_q[ITER];
  assign mag_o   = MAG_W'(x_q[ITER] >>> GUARD);
  assign phase_o = z_q[ITER];
  assign tag_o   = tag_q[ITER];

  // Assertions
`ifndef SYNTHESIS
  for (genvar s = 0; s <= ITER; s++) begin : g_assert_stage
    a_x_nonneg :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[s] |-> !x_q[s][DW-1])
    else $error("acg_cordic_vec: x negative after stage %0d", s);
  end
`endif

endmodule
