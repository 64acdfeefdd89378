// acg_div_sat: sign and saturation of the radix-2 restoring dividers (acg_div, acg_div_iter).
// Function: from the Q_W-bit quotient magnitude mag_i, the sign neg_i, the divide-by-zero flag
//   dz_i and the overflow flag ovf_i (high part of N at or above den), quo_o is the signed
//   quotient saturated to [-2^(Q_W-1), 2^(Q_W-1) - 1]: a positive result saturates when the
//   magnitude exceeds 2^(Q_W-1) - 1, a negative one when it exceeds 2^(Q_W-1); dz_i and ovf_i
//   always saturate to the value of the sign. sat_o marks a saturated result.
// Latency: combinational.
// Handshakes: none.
module acg_div_sat #(
    parameter int unsigned Q_W = 32
) (
    // Quotient magnitude and flags
    input  logic        [Q_W-1:0] mag_i,
    input  logic                  neg_i,
    input  logic                  dz_i,
    input  logic                  ovf_i,
    // Result
    output logic signed [Q_W-1:0] quo_o,
    output logic                  sat_o
);

  if (Q_W < 2) begin : g_param_check
    $error("acg_div_sat: need Q_W >= 2");
  end

  localparam logic signed [Q_W-1:0] Q_MAX = {1'b0, {(Q_W - 1) {1'b1}}};
  localparam logic signed [Q_W-1:0] Q_MIN = {1'b1, {(Q_W - 1) {1'b0}}};

  logic mag_top;
  logic mag_rest_zero;
  logic pos_over;
  logic neg_over;

  assign mag_top       = mag_i[Q_W-1];
  assign mag_rest_zero = (mag_i[Q_W-2:0] == '0);
  assign pos_over      = mag_top;
  assign neg_over      = mag_top & ~mag_rest_zero;
  assign sat_o         = dz_i | ovf_i | (neg_i ? neg_over : pos_over);

  always_comb begin
    if (sat_o) begin
      quo_o = neg_i ? Q_MIN : Q_MAX;
    end else if (neg_i) begin
      quo_o = -$signed(mag_i);
    end else begin
      quo_o = $signed(mag_i);
    end
  end

endmodule
