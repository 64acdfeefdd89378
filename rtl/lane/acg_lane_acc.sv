// acg_lane_acc: lane stage 5, per-finger accumulation.
// Function: takes the stage-4 values M + 64 of each finger and component, rounds them
//   (V = rhu(M, 7) = (M + 64) >>> 7) and accumulates ACC = ssat_32(ACC + V) with symmetric
//   saturation at +-(2^31 - 1). SAT[f] is sticky over the slot's words and set when either
//   component of finger f clamps. The first word of a slot starts from the slot's loaded
//   accumulators and SAT flags (init_*), so consecutive words of different slots accumulate
//   with no bubble. Fingers at and above CFG.num_fingers read 0.
// Latency: 1 cycle: ACC registered at the end of the cycle in which mix_valid_i is high.
// Handshakes: none; first_i qualifies mix_valid_i. init_* must be stable in that cycle.
module acg_lane_acc #(
    parameter  acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       F   = CFG.num_fingers,
    localparam int unsigned       M_W = ((CFG.smp_bits == 4) ? 8 : 6) + $clog2(CFG.lane_smp) + 8
) (
    // Clock (the lane's gated datapath clock) and reset
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    // Stage 5 input: stage-4 values of one word
    input  logic                                                            mix_valid_i,
    input  logic                                                            first_i,
    input  logic signed [                   F-1:0][1:0][           M_W-1:0] mix_i,
    // Accumulators and SAT flags loaded with the slot's context
    input  logic        [acg_pkg::MAX_FINGERS-1:0][1:0][acg_pkg::ACC_W-1:0] init_acc_i,
    input  logic        [acg_pkg::MAX_FINGERS-1:0]                          init_sat_i,
    // Running accumulators after the last accumulated word
    output logic        [acg_pkg::MAX_FINGERS-1:0][1:0][acg_pkg::ACC_W-1:0] acc_o,
    output logic        [acg_pkg::MAX_FINGERS-1:0]                          sat_o
);

  import acg_pkg::*;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_lane_acc: invalid configuration");
  end

  localparam int unsigned V_W = M_W - 7;  // rounded value
  localparam int unsigned SUM_W = ACC_W + 1;
  localparam logic signed [SUM_W-1:0] ACC_MAX = SUM_W'((64'd1 << (ACC_W - 1)) - 64'd1);
  localparam logic signed [SUM_W-1:0] ACC_MIN = -ACC_MAX;

  logic [F-1:0][1:0][ACC_W-1:0] acc_q;
  logic [F-1:0][1:0][ACC_W-1:0] acc_d;
  logic [F-1:0]                 sat_q;
  logic [F-1:0]                 sat_d;

  // ACC = ssat_32(base + V); base is the loaded value for a slot's first word.
  always_comb begin
    logic signed [  V_W-1:0] v;
    logic signed [SUM_W-1:0] base;
    logic signed [SUM_W-1:0] sum;
    logic                    clamp;
    for (int f = 0; f < F; f++) begin
      sat_d[f] = first_i ? init_sat_i[f] : sat_q[f];
      for (int c = 0; c < 2; c++) begin
        v     = V_W'($signed(mix_i[f][c]) >>> 7);
        base  = first_i ? SUM_W'($signed(init_acc_i[f][c])) : SUM_W'($signed(acc_q[f][c]));
        sum   = base + SUM_W'(v);
        clamp = 1'b0;
        if (sum > ACC_MAX) begin
          sum   = ACC_MAX;
          clamp = 1'b1;
        end else if (sum < ACC_MIN) begin
          sum   = ACC_MIN;
          clamp = 1'b1;
        end
        acc_d[f][c] = sum[ACC_W-1:0];
        sat_d[f]    = sat_d[f] | clamp;
      end
    end
  end

  // Datapath registers: enabled by the word valid, not reset (the first word of every slot
  // loads them from the context).
  always_ff @(posedge clk_i) begin
    if (mix_valid_i) begin
      acc_q <= acc_d;
      sat_q <= sat_d;
    end
  end

  always_comb begin
    acc_o = '0;
    sat_o = '0;
    for (int f = 0; f < F; f++) begin
      acc_o[f] = acc_q[f];
      sat_o[f] = sat_q[f];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_first_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mix_valid_i |-> !$isunknown(first_i))
  else $error("acg_lane_acc: unknown first-word flag");

  // The accumulators never hold the asymmetric value -2^31.
  a_symmetric :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      mix_valid_i
  ) |-> (acc_q[0][0] != {1'b1, {(ACC_W - 1) {1'b0}}}))
  else $error("acg_lane_acc: accumulator outside the symmetric range");
`endif

endmodule
