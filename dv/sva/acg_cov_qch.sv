// acg_cov_qch: cover points of the Q-Channel device (test plan, power control chapter),
//   bound into acg_qch_ctrl by the bind statement below; coverage builds only.
// Function: cp_qch_accept counts a request accepted (Q_REQUEST -> Q_STOPPED);
//   cp_qch_deny_job, cp_qch_deny_ring_full and cp_qch_deny_timeout a request denied with
//   that cause (the recorded one); cp_quiesce_job_running a request while a job runs with
//   QCH_CTRL.ABORT = 1 (the job is aborted instead of denying).
// Latency: none (observer).
// Handshakes: none.
module acg_cov_qch (
    // Bus clock and reset
    input logic       clk_i,
    input logic       rst_ni,
    // Decisions of Q_REQUEST
    input logic       accept_i,
    input logic       deny_i,
    input logic [1:0] cause_i,
    input logic       job_abort_i
);

  cp_qch_accept :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept_i);

  cp_qch_deny_job :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      deny_i && (cause_i == 2'(acg_regs_pkg::QD_JOB)));

  cp_qch_deny_ring_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      deny_i && (cause_i == 2'(acg_regs_pkg::QD_RING_FULL)));

  cp_qch_deny_timeout :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      deny_i && (cause_i == 2'(acg_regs_pkg::QD_TIMEOUT)));

  cp_quiesce_job_running :
  cover property (@(posedge clk_i) disable iff (!rst_ni) job_abort_i);

endmodule

bind acg_qch_ctrl acg_cov_qch u_cov_qch (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .accept_i   (acc_start),
    .deny_i     (deny_start),
    .cause_i    (2'(cause)),
    .job_abort_i(in_request && job_running_i && abort_i)
);
