// acg_cov_jobq_run: cover point of the job queue's job runner (test plan, job queue
//   chapter), bound into acg_jobq_run by the bind statement below; coverage builds only.
// Function: cp_jobq_stall_saturated counts a result record whose SRCH_STALL field saturates
//   (the engine's stall count above 2^15 - 1).
// Latency: none (observer).
// Handshakes: none.
module acg_cov_jobq_run (
    // Core clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Last beat of a record with a saturated stall count
    input logic stall_sat_i
);

  cp_jobq_stall_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stall_sat_i);

endmodule

bind acg_jobq_run acg_cov_jobq_run u_cov_jobq_run (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .stall_sat_i(rec_last && (res_q.srch_stall > 32'h7FFF))
);
