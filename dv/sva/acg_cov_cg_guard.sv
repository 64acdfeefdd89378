// acg_cov_cg_guard: cover point of the register guard of clock-gated units (test plan, power
//   control chapter), bound into acg_reg_cg_guard by the bind statement below; coverage
//   builds only.
// Function: cp_cg_gated_access counts a register access to a gated unit answered here with
//   SLVERR.
// Latency: none (observer).
// Handshakes: none.
module acg_cov_cg_guard (
    // Bus clock and reset
    input logic clk_i,
    input logic rst_ni,
    // A new request blocked by a clock-gate enable
    input logic blocked_i
);

  cp_cg_gated_access :
  cover property (@(posedge clk_i) disable iff (!rst_ni) blocked_i);

endmodule

bind acg_reg_cg_guard acg_cov_cg_guard u_cov_cg_guard (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .blocked_i(start && blocked)
);
