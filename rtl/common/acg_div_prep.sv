// acg_div_prep: operand preparation of the radix-2 restoring dividers (acg_div, acg_div_iter).
// Function: N = |num_i| * 2^FRAC (NUM_W magnitude bits, |-2^(NUM_W-1)| fits, and FRAC zeros),
//   split into its high part n_hi_o (the bits above the Q_W quotient bits, 0 when there are
//   none) and the low part n_lo_o that the quotient steps shift in; neg_o is the sign of
//   num_i and dz_o flags den_i == 0.
// Latency: combinational.
// Handshakes: none.
module acg_div_prep #(
    parameter  int unsigned NUM_W = 32,
    parameter  int unsigned DEN_W = 32,
    parameter  int unsigned Q_W   = 32,
    parameter  int unsigned FRAC  = 16,
    localparam int unsigned N_W   = NUM_W + FRAC,
    localparam int unsigned HI_W  = (N_W > Q_W) ? N_W - Q_W : 1
) (
    // Operands
    input  logic signed [NUM_W-1:0] num_i,
    input  logic        [DEN_W-1:0] den_i,
    // Prepared operands
    output logic        [ HI_W-1:0] n_hi_o,
    output logic        [  Q_W-1:0] n_lo_o,
    output logic                    neg_o,
    output logic                    dz_o
);

  if ((NUM_W < 2) || (DEN_W < 1) || (Q_W < 2)) begin : g_param_check
    $error("acg_div_prep: need NUM_W >= 2, DEN_W >= 1, Q_W >= 2");
  end

  logic [  N_W-1:0] n_full;
  logic [NUM_W-1:0] num_mag;

  assign num_mag = num_i[NUM_W-1] ? NUM_W'(-num_i) : NUM_W'(num_i);
  assign n_full  = {num_mag, {FRAC{1'b0}}};
  assign neg_o   = num_i[NUM_W-1];
  assign dz_o    = (den_i == '0);

  if (N_W > Q_W) begin : g_split_hi
    assign n_hi_o = n_full[N_W-1:Q_W];
    assign n_lo_o = n_full[Q_W-1:0];
  end else begin : g_split_lo
    assign n_hi_o = '0;
    assign n_lo_o = Q_W'(n_full);
  end

endmodule
