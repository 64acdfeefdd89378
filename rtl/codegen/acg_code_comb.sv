// acg_code_comb: finger-function combiner (generator cycle C2).
// Function: R[f][n] = sum over the four taps t of w(WEIGHT_t) * (r[POS_t][n] ? -1 : +1),
//   -8 .. +8, for F fingers and L samples (doc/formats.rst, Finger functions; Eerola,
//   Design and Silicon Area Optimization of Time-Domain GNSS Receiver Baseband
//   Architectures, section 4.2.4, Table 9). Reserved weights act as 0.
// Latency: combinational; the generator registers rep_o.
// Handshakes: none.
module acg_code_comb
  import acg_codegen_pkg::*;
#(
    parameter  acg_pkg::acg_cfg_t CFG      = acg_pkg::ACG_CFG_MAIN,
    parameter  type               finger_t = acg_pkg::acg_finger_t,
    localparam int unsigned       L        = CFG.lane_smp,
    localparam int unsigned       F        = CFG.num_fingers
) (
    // Delay-line chips: pos_i[n][k] = r[k][n], 1 means -1
    input  logic        [L-1:0][NUM_POS-1:0]            pos_i,
    // Finger configuration
    input  finger_t     [F-1:0]                         finger_i,
    // Finger values
    output logic signed [F-1:0][      L-1:0][REP_W-1:0] rep_o
);

  import acg_pkg::*;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_code_comb: invalid configuration");
  end

  typedef logic signed [REP_W-1:0] rep_t;

  // Tap value for weight w and chip b: w * (b ? -1 : +1); reserved weights give 0.
  function automatic rep_t tap_value(logic [2:0] w, logic b);
    rep_t v;
    unique case (w)
      FW_PLUS1: v = 5'sd1;
      FW_PLUS2: v = 5'sd2;
      FW_MIN1:  v = -5'sd1;
      FW_MIN2:  v = -5'sd2;
      default:  v = 5'sd0;
    endcase
    return b ? -v : v;
  endfunction

  for (genvar f = 0; f < F; f++) begin : g_finger
    for (genvar n = 0; n < L; n++) begin : g_smp
      rep_t [NUM_TAPS-1:0] tap;
      rep_t                sum01;
      rep_t                sum23;

      for (genvar t = 0; t < NUM_TAPS; t++) begin : g_tap
        assign tap[t] = tap_value(finger_i[f][t].weight, pos_i[n][finger_i[f][t].pos]);
      end

      // Two-level adder tree: |sum| <= 8 fits 5 bits at every level.
      assign sum01       = tap[0] + tap[1];
      assign sum23       = tap[2] + tap[3];
      assign rep_o[f][n] = sum01 + sum23;
    end
  end

endmodule
