// acg_cov_sched_issue: cover points of the scheduler's issue stage (test plan, scheduler
//   chapter), bound into acg_sched_issue by the bind statement below; coverage builds only.
// Function: cp_overrun_at_grant counts an overrun candidate granted (an OVERRUN slot);
//   cp_slot_max_grant a NORMAL grant of SLOT_MAX words (the limit not below it);
//   cp_stale_tree_skip a tree result skipped because its channel is no longer a candidate
//   (not READY or no longer eligible; not a park hold); cp_all_channels_ready every channel
//   eligible (or an overrun candidate) in the same cycle.
// Latency: none (observer).
// Handshakes: none.
module acg_cov_sched_issue (
    // Core clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Grants taken in this cycle
    input logic ovr_grant_i,
    input logic max_grant_i,
    // Tree result and candidates
    input logic stale_i,
    input logic all_ready_i
);

  cp_overrun_at_grant :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ovr_grant_i);

  cp_slot_max_grant :
  cover property (@(posedge clk_i) disable iff (!rst_ni) max_grant_i);

  cp_stale_tree_skip :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stale_i);

  cp_all_channels_ready :
  cover property (@(posedge clk_i) disable iff (!rst_ni) all_ready_i);

endmodule

bind acg_sched_issue acg_cov_sched_issue u_cov_sched_issue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .ovr_grant_i((take != '0) && tree_ovr_i),
    .max_grant_i((take != '0) && !tree_ovr_i && (slot_max_i != '0) && (words == smax)),
    .stale_i    (tree_valid_i && !hold_i[tree_idx_i] && !cand_ok),
    .all_ready_i((elig_i | ovr_i) == '1)
);
