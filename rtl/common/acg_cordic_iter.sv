// acg_cordic_iter: iterative vectoring CORDIC, atan2 and magnitude, one micro-rotation a cycle.
// Function: the results of acg_cordic_vec with the same parameters, bit for bit: for signed
//   (x_i, y_i) of IN_W bits, phase_o = atan2(y, x) as a two's complement fraction of a turn
//   (2^PH_W = 360 degrees), mag_o = K * |(x, y)| with the CORDIC gain not compensated. The
//   start cycle registers the pre-rotation into the right half-plane (scaled by 2^GUARD); the
//   next ITER cycles run the micro-rotations i = 0 .. ITER - 1 on one set of x, y, z registers
//   with arithmetic shifts (floor) by i and the arctangent table of acg_cordic_vec (rounded to
//   nearest at elaboration).
// Latency: ITER + 1 cycles from valid_i to valid_o (one cycle pulse); the results are held
//   until the next start. A start is accepted while no rotation runs (ready_o), including the
//   cycle of valid_o.
// Handshakes: valid_i only with ready_o (asserted); tag_i travels to tag_o.
module acg_cordic_iter #(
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
    output logic                    ready_o,
    input  logic signed [ IN_W-1:0] x_i,
    input  logic signed [ IN_W-1:0] y_i,
    input  tag_t                    tag_i,
    // Result (held until the next start)
    output logic                    valid_o,
    output logic        [MAG_W-1:0] mag_o,
    output logic signed [ PH_W-1:0] phase_o,
    output tag_t                    tag_o
);

  // Datapath width as acg_cordic_vec: the negation of the most negative input, the gain, GUARD
  // fraction bits.
  localparam int unsigned DW = IN_W + 2 + GUARD;
  localparam int unsigned MAX_ITER = acg_pkg::CORDIC_MAX_ITER;
  localparam int unsigned IDX_W = $clog2(MAX_ITER);
  localparam int unsigned SH_W = $clog2(DW);

  if ((IN_W < 2) || (ITER < 1) || (ITER > MAX_ITER) || (PH_W < 4) || (PH_W > 32))
  begin : g_param_check
    $error("acg_cordic_iter: need IN_W >= 2, 1 <= ITER <= 32, 4 <= PH_W <= 32");
  end

  // atan(2^-i) / (2 * pi), a fraction of a full turn (acg_pkg, shared by both CORDIC cells).
  localparam real ATAN_TURNS[MAX_ITER] = acg_pkg::CORDIC_ATAN_TURNS;

  typedef logic signed [DW-1:0] dp_t;
  typedef logic signed [PH_W-1:0] ph_t;

  localparam ph_t QUARTER_TURN = ph_t'(1) <<< (PH_W - 2);


  logic             run_q;
  logic [IDX_W-1:0] idx_q;
  logic             done_q;
  dp_t              x_q;
  dp_t              y_q;
  ph_t              z_q;
  tag_t             tag_q;
  logic             last;

  // ------------------------------------------------------------------------------------------
  // Control: run_q while the micro-rotations idx_q = 0 .. ITER - 1 run; done_q in the cycle
  // after the last one.
  // ------------------------------------------------------------------------------------------
  assign ready_o = !run_q;
  assign last    = run_q && (idx_q == IDX_W'(ITER - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q  <= 1'b0;
      idx_q  <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= last;
      if (valid_i) begin
        run_q <= 1'b1;
        idx_q <= '0;
      end else if (last) begin
        run_q <= 1'b0;
      end else if (run_q) begin
        idx_q <= idx_q + 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Start: scale by 2^GUARD and rotate into the right half-plane (stage 0 of acg_cordic_vec).
  //   x >= 0          : (x, y),  z = 0
  //   x <  0, y >= 0  : (y, -x), z = +1/4 turn
  //   x <  0, y <  0  : (-y, x), z = -1/4 turn
  // Micro-rotation i (stage i + 1 of acg_cordic_vec), direction from the sign of y:
  //   y >= 0: x += y >>> i, y -= x >>> i, z += atan_i
  //   y <  0: x -= y >>> i, y += x >>> i, z -= atan_i
  // ------------------------------------------------------------------------------------------
  dp_t x_ext;
  dp_t y_ext;
  dp_t x_pre;
  dp_t y_pre;
  ph_t z_pre;
  dp_t x_shift;
  dp_t y_shift;
  dp_t x_next;
  dp_t y_next;
  ph_t z_next;
  ph_t atan_i;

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

  // Arctangent table (constant ROM by iteration index): round to nearest of
  // atan(2^-i) / (2 * pi) * 2^PH_W, as acg_cordic_vec.
  ph_t atan_tab[MAX_ITER];

  for (genvar i = 0; i < MAX_ITER; i++) begin : g_atan
    localparam ph_t ATAN_I = ph_t'($rtoi(ATAN_TURNS[i] * (2.0 ** PH_W) + 0.5));
    assign atan_tab[i] = ATAN_I;
  end

  assign atan_i  = atan_tab[idx_q];

  assign x_shift = x_q >>> SH_W'(idx_q);
  assign y_shift = y_q >>> SH_W'(idx_q);

  always_comb begin
    if (!y_q[DW-1]) begin
      x_next = x_q + y_shift;
      y_next = y_q - x_shift;
      z_next = z_q + atan_i;
    end else begin
      x_next = x_q - y_shift;
      y_next = y_q + x_shift;
      z_next = z_q - atan_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      x_q   <= x_pre;
      y_q   <= y_pre;
      z_q   <= z_pre;
      tag_q <= tag_i;
    end else if (run_q) begin
      x_q <= x_next;
      y_q <= y_next;
      z_q <= z_next;
    end
  end

  // x never decreases from the start on and starts non-negative: the magnitude is x with the
  // guard bits dropped (floor).
  assign valid_o = done_q;
  assign mag_o   = MAG_W'(x_q >>> GUARD);
  assign phase_o = z_q;
  assign tag_o   = tag_q;

  // Assertions
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ready_o)
  else $error("acg_cordic_iter: start while a rotation runs");

  a_x_nonneg :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (run_q || done_q) |-> !x_q[DW-1])
  else $error("acg_cordic_iter: x negative during the rotations");
`endif

endmodule
