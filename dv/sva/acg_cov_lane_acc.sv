// acg_cov_lane_acc: cover point of the lane's finger accumulators (test plan, lane chapter),
//   bound into acg_lane_acc by the bind statement below; coverage builds only.
// Function: cp_acc_saturation counts a word whose sum clamps a finger accumulator at
//   +-(2^31 - 1) (a SAT flag set that the slot's start value or the previous word had not).
// Latency: none (observer).
// Handshakes: none.
module acg_cov_lane_acc (
    // Core clock and reset
    input logic clk_i,
    input logic rst_ni,
    // A new saturation at stage 5
    input logic sat_new_i
);

  cp_acc_saturation :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sat_new_i);

endmodule

bind acg_lane_acc acg_cov_lane_acc u_cov_lane_acc (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .sat_new_i(mix_valid_i && ((sat_d & ~(first_i ? init_sat_i[F-1:0] : sat_q)) != '0))
);
