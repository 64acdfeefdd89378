// acg_lock_det: phase-lock, false-lock and secondary-code detectors of one lock request
//   (doc/units/lock.rst).
// Function: runs the optimistic and pessimistic phase-lock detectors (acg_lock_pll), the
//   false-frequency-lock detector on the updated OPT_LOCK (acg_lock_fll) and the secondary-code
//   synchronization (acg_lock_ssync) on the channel's state, and merges their results with the
//   C/N0 estimator's block state into one register at C_MRG.
// Latency: phase-lock filter outputs (li_sh_o, lq_sh_o) at C_PLL + PLL_LAT, held 8 cycles;
//   mrg_o one cycle after mrg_v_i (C_MRG), held until the next request's merge.
// Handshakes: valid only (pll_v_i at C_PLL, fl_v_i at C_FL, ss_v_i at C_SS, mrg_v_i at
//   C_MRG); the request fields and state inputs are held from C_PLL to C_MRG - 1.
module acg_lock_det #(
    parameter acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN
) (
    // Clock and reset
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    // Schedule: request valid at each detector's start and at the merge
    input  logic                                                    pll_v_i,
    input  logic                                                    fl_v_i,
    input  logic                                                    ss_v_i,
    input  logic                                                    mrg_v_i,
    // Request fields and profile (held c1 .. c8)
    input  logic                                                    update_i,      // not OVERRUN
    input  logic                                                    fl_en_i,
    input  logic                                                    sc_en_i,
    input  logic                                                    neg_i,         // I_P < 0
    input  logic                           [                  31:0] code_corr_i,
    input  logic                           [                   6:0] sec_len_i,
    input  logic                           [                 127:0] sec_code_i,
    input  logic                           [                  15:0] k1_i,
    input  logic                           [                  15:0] k2_i,
    input  logic                           [                   7:0] lo_i,
    input  logic                           [                   7:0] lp_i,
    input  logic                           [                   3:0] fl_log2n_i,
    input  logic                           [                  10:0] fl_ratio_i,
    input  logic                           [                  30:0] fl_thr_i,
    input  logic                           [                   3:0] sc_err_i,
    input  logic                           [                   2:0] sc_confirm_i,
    // Channel state and flags after the FIRST reset, magnitudes of I_P, Q_P (held c2 .. c9)
    input  acg_lock_pkg::acg_lock_pll_st_t                          pll_st_i,
    input  acg_lock_pkg::acg_lock_fl_st_t                           fl_st_i,
    input  acg_lock_pkg::acg_lock_ss_st_t                           ss_st_i,
    input  logic                                                    opt_i,
    input  logic                                                    pess_i,
    input  logic                                                    sec_sync_i,
    input  logic                           [                  31:0] abs_i_i,
    input  logic                           [                  31:0] abs_q_i,
    // C/N0 estimator's block state (held from C_CN0 + CN0_EARLY_LAT)
    input  acg_lock_pkg::acg_lock_cn0_st_t                          cn0_st_i,
    // Results: LI, LQ >> 8 for bit synchronization, and the merged results
    output logic                           [acg_lock_pkg::LF_W-9:0] li_sh_o,
    output logic                           [acg_lock_pkg::LF_W-9:0] lq_sh_o,
    output acg_lock_pkg::acg_lock_mrg_t                             mrg_o
);

  import acg_pkg::*;
  import acg_lock_pkg::*;

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_lock_det: invalid configuration");
  end
  // Each result is read at the merge within the 8 cycles it is held.
  if ((C_PLL + PLL_LAT > C_MRG) || (C_MRG > C_PLL + PLL_LAT + 7) ||
      (C_FL + FL_LAT > C_MRG) || (C_MRG > C_FL + FL_LAT + 7) ||
      (C_SS + SS_LAT > C_MRG) || (C_MRG > C_SS + SS_LAT + 7) ||
      (C_CN0 + CN0_EARLY_LAT > C_MRG) || (C_MRG > C_CN0 + CN0_EARLY_LAT + 7)) begin : g_sched_check
    $error("acg_lock_det: merge outside the detectors' result windows (acg_lock_pkg)");
  end

  acg_lock_pll_st_t        pll_st;
  logic                    pll_opt;
  logic                    pll_pess;
  acg_lock_fl_st_t         fl_st;
  logic                    fl_false;
  logic             [31:0] fl_corr;
  acg_lock_ss_st_t         ss_st;
  logic                    ss_sync;
  logic                    ss_new;
  logic                    ss_neg;
  // The detectors' valid outputs: the fixed schedule times every stage; each detector checks
  // its own schedule.
  logic             [ 2:0] unused_valid;

  acg_lock_pll u_pll (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (pll_v_i),
      .update_i(update_i),
      .st_i    (pll_st_i),
      .opt_i   (opt_i),
      .pess_i  (pess_i),
      .abs_i_i (abs_i_i),
      .abs_q_i (abs_q_i),
      .k1_i    (k1_i),
      .k2_i    (k2_i),
      .lo_i    (lo_i),
      .lp_i    (lp_i),
      .valid_o (unused_valid[0]),
      .st_o    (pll_st),
      .opt_o   (pll_opt),
      .pess_o  (pll_pess)
  );

  acg_lock_fll u_fll (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (fl_v_i),
      .update_i    (update_i),
      .fl_en_i     (fl_en_i),
      .st_i        (fl_st_i),
      .code_corr_i (code_corr_i),
      .log2n_i     (fl_log2n_i),
      .ratio_i     (fl_ratio_i),
      .thr_i       (fl_thr_i),
      .opt_i       (pll_opt),
      .valid_o     (unused_valid[1]),
      .st_o        (fl_st),
      .false_lock_o(fl_false),
      .fl_corr_o   (fl_corr)
  );

  acg_lock_ssync u_ssync (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (ss_v_i),
      .update_i    (update_i),
      .sc_en_i     (sc_en_i),
      .st_i        (ss_st_i),
      .sec_sync_i  (sec_sync_i),
      .neg_i       (neg_i),
      .sec_len_i   (sec_len_i),
      .sec_code_i  (sec_code_i),
      .sc_err_i    (sc_err_i),
      .sc_confirm_i(sc_confirm_i),
      .valid_o     (unused_valid[2]),
      .st_o        (ss_st),
      .sec_sync_o  (ss_sync),
      .sec_new_o   (ss_new),
      .sec_neg_o   (ss_neg)
  );

  assign li_sh_o = pll_st.li[LF_W-1:8];
  assign lq_sh_o = pll_st.lq[LF_W-1:8];

  // ------------------------------------------------------------------------------------------
  // C_MRG: merged results (hold C_MRG + 1 .. C_MRG + 8)
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (mrg_v_i) begin
      mrg_o.pll        <= pll_st;
      mrg_o.opt        <= pll_opt;
      mrg_o.pess       <= pll_pess;
      mrg_o.fl         <= fl_st;
      mrg_o.false_lock <= fl_false;
      mrg_o.fl_corr    <= fl_corr;
      mrg_o.ss         <= ss_st;
      mrg_o.sec_sync   <= ss_sync;
      mrg_o.sec_new    <= ss_new;
      mrg_o.sec_neg    <= ss_neg;
      mrg_o.cn0        <= cn0_st_i;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // The merge reads every detector's result of the same request: it comes at the fixed
  // distance from each start (a start without its merge, or the reverse, is a schedule fault).
  a_merge_after_pll :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pll_v_i |-> ##(C_MRG-C_PLL) mrg_v_i)
  else $error("acg_lock_det: merge not C_MRG - C_PLL cycles after the phase-lock start");

  a_fl_with_pll :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pll_v_i |-> ##(C_FL-C_PLL) fl_v_i)
  else $error("acg_lock_det: false-lock start out of schedule");

  a_ss_with_pll :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pll_v_i |-> ##(C_SS-C_PLL) ss_v_i)
  else $error("acg_lock_det: secondary-code start out of schedule");
`endif

endmodule
