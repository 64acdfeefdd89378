// acg_acq_ctl: control of the group-correlator acquisition engine (formats chapter, section
//   Acquisition engine; acquisition chapter).
// Function: accepts a job while idle; acg_acq_jlat latches it with its start sample and the
//   settings registers it reads; acg_acq_jseq sequences it (job checks of acg_acq_jset,
//   STATUS 7 at once). The NW x DOP_PASSES search passes (p = d NW + w) and the
//   verification pass are built, issued and searched by acg_acq_pseq (pass buffers, map-dump
//   interlock); acg_acq_jset counts MP mod LC. After the last search: NOISE and RATIO
//   (acg_acq_fin), detection, the verification pass and its confirmation, the handover start
//   values from acg_acq_ho (acg_acq_hosel), HO_STEP, the result (acg_acq_res). Abort and
//   overrun drain the datapath and the search, then report STATUS 5 or 6; the result never
//   waits for a map dump.
// Latency: job checks 2 cycles; per-job modulo set-up 7 cycles (main); NOISE and RATIO 35
//   cycles each; the result 1 cycle after the last step.
// Handshakes: job_valid_i / job_ready_o (ready while idle); pass and search valid/ready with
//   the payload held until accepted; res_valid_o one cycle; dp_abort_o, post_abort_o,
//   ho_start_o and ho_stop_o one-cycle commands.
module acg_acq_ctl #(
    parameter  acg_pkg::acg_cfg_t CFG   = acg_pkg::ACG_CFG_MAIN,
    parameter  type               job_t = acg_pkg::acg_acq_job_t,
    parameter  type               res_t = acg_pkg::acg_acq_res_t,
    localparam int unsigned       S     = CFG.acq_sections,
    localparam int unsigned       NP    = CFG.num_ports,
    localparam int unsigned       SW    = acg_pkg::SIDX_W,
    localparam int unsigned       TOP   = acg_pkg::ACQ_TOP
) (
    // Clock and reset
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Job queue
    input  logic                                           job_valid_i,
    output logic                                           job_ready_o,
    input  job_t                                           job_i,
    input  logic                                           abort_i,
    output logic                                           res_valid_o,
    output res_t                                           res_o,
    output logic                                           busy_o,
    // Writer status
    input  acg_pkg::acg_sbuf_wstat_t     [ NP-1:0]         wstat_i,
    // Datapath
    output logic                                           pass_valid_o,
    input  logic                                           pass_ready_i,
    output acg_acq_pkg::acg_acq_pass_t                     pass_o,
    output logic                                           dp_abort_o,
    input  logic                                           pass_done_i,
    input  acg_acq_pkg::acg_acq_rd_end_t                   rd_end_i,
    input  logic                                           overrun_i,
    input  logic                                           wait_i,
    input  logic                                           blk_i,
    input  acg_acq_pkg::acg_acq_pi_t                       pi_i,
    // Post-integrator and search
    input  logic                                           pi_done_i,
    output logic                                           srch_valid_o,
    input  logic                                           srch_ready_i,
    output acg_acq_pkg::acg_acq_srch_t                     srch_o,
    input  logic                                           srch_done_i,
    input  acg_pkg::acg_acq_peak_t       [TOP-1:0]         list_i,
    input  logic                         [    3:0]         peaks_i,
    input  acg_pkg::acg_acq_peak_t       [  S-1:0]         gbest_i,
    input  acg_pkg::acg_acq_peak_t                         best_i,
    input  logic                         [   31:0]         stall_i,
    input  logic                         [   63:0]         sum_i,
    input  logic                         [   31:0]         cnt_i,
    input  acg_pkg::acg_acq_peak_t                         vbest_i,
    input  logic                                           sat_i,
    input  logic                                           nc_sat_i,
    output logic                                           post_abort_o,
    input  logic                                           dump_busy_i,
    input  logic                                           dump_pbuf_i,
    // Handover trackers
    output logic                                           ho_start_o,
    output logic                         [ SW-1:0]         ho_sv_o,
    output logic                         [    2:0][  13:0] ho_ci_o,
    output logic                         [    2:0][  31:0] ho_cf_o,
    output logic                         [   31:0]         ho_code_step_o,
    output logic                         [   13:0]         ho_code_len_o,
    output logic                         [    1:0]         ho_band_o,
    output logic                                           ho_stop_o,
    input  logic                         [    2:0]         ho_seen_i,
    input  logic                         [    2:0][SW-1:0] ho_ep_sidx_i,
    input  logic                         [    2:0][  31:0] ho_ep_cf_i,
    input  logic                         [ SW-1:0]         ho_pos_i,
    // Registers
    input  logic                         [   23:0]         car_aid_i,
    input  logic                         [  S-1:0][  13:0] grp_l2_init_i,
    input  logic                         [  S-1:0][  13:0] grp_l2_out_i,
    input  logic                         [  S-1:0][ 127:0] sec_code_i,
    input  logic                         [  S-1:0][   6:0] sec_len_i,
    input  logic                         [  S-1:0][   6:0] sec_start_i,
    input  logic                         [    2:0]         peak_zc_i,
    input  logic                         [    1:0]         peak_zb_i,
    input  logic                         [   31:0]         peak_floor_i,
    output logic                                           st_search_o,
    output logic                                           st_verify_o,
    output logic                         [    7:0]         st_pass_o,
    output logic                         [    7:0]         st_job_id_o,
    output logic                         [   31:0]         cyc_busy_o,
    output logic                         [   31:0]         cyc_job_o,
    output logic                         [   31:0]         cyc_wait_o
);

  import acg_pkg::*;
  import acg_acq_pkg::*;

  localparam int unsigned N = CFG.acq_taps;
  localparam int unsigned B = CFG.acq_bins;
  localparam int unsigned LOG2S = (S > 1) ? $clog2(S) : 0;
  localparam int unsigned LOG2N = $clog2(N);
  localparam int unsigned LOG2B = $clog2(B);
  localparam int unsigned LC_W = 16;  // replica samples per period, at most 4 x 16383
  localparam int unsigned GN_W = LOG2S + LOG2N + 1;  // G N, at most S N
  localparam int unsigned NW_W = 17;  // phase windows
  localparam int unsigned PASS_W = 9;  // pass counts 0 .. 256

  typedef logic [LC_W-1:0] ph_t;
  typedef logic [PASS_W-1:0] pcnt_t;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_acq_ctl: invalid configuration");
  end
  localparam bit SIZES_OK = is_pow2(
      S
  ) && (S <= MAX_SEC) && is_pow2(
      N
  ) && (N >= 4) && (N <= MAX_TAPS) && is_pow2(
      B
  ) && (B >= 4) && (B <= MAX_BINS);

  if (!SIZES_OK) begin : g_acq_check
    $error("acg_acq_ctl: sections, taps and bins must be powers of two within the package");
  end

  // ------------------------------------------------------------------------------------------
  // Job state (acg_acq_jseq)
  // ------------------------------------------------------------------------------------------
  acg_acq_jst_e    state_q;
  acg_acq_status_e status_q;
  logic            accept;  // a job is accepted
  logic            active;
  logic            step_go;  // first cycle of a state
  logic            vp_start;
  logic            abort_evt;
  logic            flush;  // abort or overrun event
  logic            ho_ready;

  assign accept = job_valid_i && job_ready_o;

  // ------------------------------------------------------------------------------------------
  // Job latch (acg_acq_jlat)
  // ------------------------------------------------------------------------------------------
  job_t                          job_q;
  logic          [SW-1:0]        start_sidx_q;
  logic          [SW-1:0]        wr_cur_band;
  logic          [  23:0]        car_aid_q;
  logic          [ S-1:0][ 13:0] grp_l2_init_q;
  logic          [ S-1:0][ 13:0] grp_l2_out_q;
  logic          [ S-1:0][127:0] sec_code_q;
  logic          [ S-1:0][  6:0] sec_len_q;
  logic          [ S-1:0][  6:0] sec_start_q;
  acg_acq_srch_t                 srch_pq;  // search command of acg_acq_pseq

  acg_acq_jlat #(
      .CFG  (CFG),
      .job_t(job_t)
  ) u_jlat (
      .clk_i        (clk_i),
      .accept_i     (accept),
      .job_i        (job_i),
      .wstat_i      (wstat_i),
      .car_aid_i    (car_aid_i),
      .grp_l2_init_i(grp_l2_init_i),
      .grp_l2_out_i (grp_l2_out_i),
      .sec_code_i   (sec_code_i),
      .sec_len_i    (sec_len_i),
      .sec_start_i  (sec_start_i),
      .peak_zc_i    (peak_zc_i),
      .peak_zb_i    (peak_zb_i),
      .peak_floor_i (peak_floor_i),
      .job_o        (job_q),
      .start_sidx_o (start_sidx_q),
      .car_aid_o    (car_aid_q),
      .grp_l2_init_o(grp_l2_init_q),
      .grp_l2_out_o (grp_l2_out_q),
      .sec_code_o   (sec_code_q),
      .sec_len_o    (sec_len_q),
      .sec_start_o  (sec_start_q),
      .srch_i       (srch_pq),
      .srch_o       (srch_o),
      .wr_cur_o     (wr_cur_band)
  );

  // ------------------------------------------------------------------------------------------
  // Job checks, derived sizes, N mod LC, G N mod LC and MP mod LC (acg_acq_jset)
  // ------------------------------------------------------------------------------------------
  ph_t                    lc;
  logic  [     31:0]      ds;
  logic  [ NW_W-1:0]      nw;
  logic  [ GN_W-1:0]      gn;
  logic  [      3:0]      rmask;
  pcnt_t                  npass;
  logic  [NCO_W-1:0]      bstep;
  logic                   jset_err;
  logic                   mod_last;
  logic  [ LC_W-1:0]      nmod;
  logic  [ LC_W-1:0]      gnmod;
  logic  [ LC_W-1:0]      mp;
  logic                   mp_busy;
  logic  [    S-1:0][7:0] sl;  // secondary code per code group
  logic  [    S-1:0][6:0] sstart;
  logic  [    S-1:0][6:0] nq;
  logic  [    S-1:0][6:0] gnq;
  logic  [    S-1:0][6:0] mpq;

  assign bstep = job_q.dop_step << LOG2B;

  acg_acq_jset #(
      .CFG  (CFG),
      .job_t(job_t)
  ) u_jset (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_i      (job_q),
      .check_i    (state_q == ACQ_J_CHECK),
      .check2_i   (state_q == ACQ_J_CHECK2),
      .mod_i      (state_q == ACQ_J_MOD),
      .stop_i     (!active),
      .sec_len_i  (sec_len_q),
      .sec_start_i(sec_start_q),
      .err_o      (jset_err),
      .lc_o       (lc),
      .ds_o       (ds),
      .nw_o       (nw),
      .gn_o       (gn),
      .rmask_o    (rmask),
      .npass_o    (npass),
      .mod_last_o (mod_last),
      .nmod_o     (nmod),
      .gnmod_o    (gnmod),
      .mp_o       (mp),
      .mp_busy_o  (mp_busy),
      .sl_o       (sl),
      .sstart_o   (sstart),
      .nq_o       (nq),
      .gnq_o      (gnq),
      .mpq_o      (mpq)
  );

  // ------------------------------------------------------------------------------------------
  // Pass and search sequencing (acg_acq_pseq)
  // ------------------------------------------------------------------------------------------
  logic                      pass_acc;
  pcnt_t                     n_sdn_q;
  logic                      srch_busy_q;
  logic                      pi_empty;
  logic          [   SW-1:0] sv_q;  // reader end state of the first pass
  logic          [NCO_W-1:0] resv_q;
  logic          [      7:0] cur_pass_q;
  ph_t                       u0_q;
  logic          [      6:0] u0_sec;
  logic          [NCO_W-1:0] fwv_q;
  acg_acq_peak_t             lst0_q;  // the search's best entry, taken for NOISE
  acg_acq_peak_t             vbest_q;  // the verification winner, taken for its RATIO

  acg_acq_pseq #(
      .CFG  (CFG),
      .job_t(job_t)
  ) u_pseq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_start_i    (accept),
      .job_i          (job_q),
      .start_sidx_i   (start_sidx_q),
      .grp_l2_init_i  (grp_l2_init_q),
      .grp_l2_out_i   (grp_l2_out_q),
      .sec_code_i     (sec_code_q),
      .lc             (lc),
      .ds             (ds),
      .nw             (nw),
      .gn             (gn),
      .rmask          (rmask),
      .npass          (npass),
      .nmod           (nmod),
      .gnmod          (gnmod),
      .sl             (sl),
      .sstart         (sstart),
      .nq             (nq),
      .gnq            (gnq),
      .bstep          (bstep),
      .chk2_i         (state_q == ACQ_J_CHECK2),
      .run_i          (state_q == ACQ_J_RUN),
      .vrun_i         (state_q == ACQ_J_VRUN),
      .active_i       (active),
      .count_i        (active && (state_q != ACQ_J_DRAIN)),
      .flush_i        (flush),
      .vp_start_i     (vp_start),
      .u0_i           (u0_q),
      .u0_sec_i       (u0_sec),
      .fwv_i          (fwv_q),
      .best_phase_i   (lst0_q.phase),
      .best_section_i (lst0_q.section),
      .pass_valid_o   (pass_valid_o),
      .pass_ready_i   (pass_ready_i),
      .pass_o         (pass_o),
      .pass_done_i    (pass_done_i),
      .rd_end_i       (rd_end_i),
      .pi_i           (pi_i),
      .pi_done_i      (pi_done_i),
      .srch_valid_o   (srch_valid_o),
      .srch_ready_i   (srch_ready_i),
      .srch_o         (srch_pq),
      .srch_done_i    (srch_done_i),
      .dump_busy_i    (dump_busy_i),
      .dump_pbuf_i    (dump_pbuf_i),
      .pass_acc_o     (pass_acc),
      .srch_done_cnt_o(n_sdn_q),
      .srch_busy_o    (srch_busy_q),
      .pi_empty_o     (pi_empty),
      .sv_o           (sv_q),
      .resv_o         (resv_q),
      .cur_pass_o     (cur_pass_q)
  );

  // ------------------------------------------------------------------------------------------
  // Final computations (acg_acq_fin): NOISE, RATIO, carrier words, verification start phases,
  // HO_STEP; each computing state starts its step in its first cycle
  // ------------------------------------------------------------------------------------------
  logic             fin_busy;
  logic             fin_done;
  logic             fin_noise_go;
  logic             fin_vratio_go;
  logic [     31:0] noise;
  logic [     31:0] ratio;
  logic [     31:0] ratio_v;
  logic [NCO_W-1:0] car_fw_v;
  logic [NCO_W-1:0] ho_step;

  assign fin_noise_go  = (state_q == ACQ_J_NOISE) && step_go;
  assign fin_vratio_go = (state_q == ACQ_J_VRATIO) && step_go;

  always_ff @(posedge clk_i) begin
    if (fin_noise_go) begin
      lst0_q <= best_i;
    end
    if (fin_vratio_go) begin
      vbest_q <= vbest_i;
    end
  end

  // The verification runs the code of the best entry's group, with its secondary code.
  localparam int unsigned GSEL_W = (S > 1) ? $clog2(S) : 1;
  logic [GSEL_W-1:0] g_best;

  assign g_best = GSEL_W'(lst0_q.section);

  acg_acq_fin #(
      .CFG  (CFG),
      .job_t(job_t)
  ) u_fin (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_i      (job_q),
      .lc_i       (lc),
      .ds_i       (ds),
      .nw_i       (nw),
      .mp_i       (mp),
      .resv_i     (resv_q),
      .car_aid_i  (car_aid_q),
      .sl_i       (sl[g_best]),
      .sstart_i   (sstart[g_best]),
      .mpq_i      (mpq[g_best]),
      .noise_go_i (fin_noise_go),
      .sum_i      (sum_i),
      .cnt_i      (cnt_i),
      .ratio_go_i ((state_q == ACQ_J_RATIO) && step_go),
      .best_i     (lst0_q),
      .vprep_go_i ((state_q == ACQ_J_VPREP) && step_go),
      .vratio_go_i(fin_vratio_go),
      .vbest_i    (vbest_i),
      .step_go_i  ((state_q == ACQ_J_HOWAIT) && step_go),
      .flush_i    (flush),
      .busy_o     (fin_busy),
      .done_o     (fin_done),
      .noise_o    (noise),
      .ratio_o    (ratio),
      .fw_best_o  (fwv_q),
      .u0_o       (u0_q),
      .u0_sec_o   (u0_sec),
      .ho_ci_o    (ho_ci_o),
      .ho_cf_o    (ho_cf_o),
      .ratio_v_o  (ratio_v),
      .car_fw_v_o (car_fw_v),
      .ho_step_o  (ho_step)
  );

  // ------------------------------------------------------------------------------------------
  // Job sequence and status (acg_acq_jseq)
  // ------------------------------------------------------------------------------------------
  acg_acq_jseq #(
      .CFG(CFG)
  ) u_jseq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_valid_i    (job_valid_i),
      .job_ready_o    (job_ready_o),
      .abort_i        (abort_i),
      .verify_en_i    (job_q.verify_en),
      .det_thr_i      (job_q.det_thr),
      .conf_thr_i     (job_q.conf_thr),
      .err_i          (jset_err),
      .mod_last_i     (mod_last),
      .mp_busy_i      (mp_busy),
      .npass_i        (npass),
      .overrun_i      (overrun_i),
      .pass_ready_i   (pass_ready_i),
      .pi_empty_i     (pi_empty),
      .srch_ready_i   (srch_ready_i),
      .srch_done_cnt_i(n_sdn_q),
      .fin_busy_i     (fin_busy),
      .fin_done_i     (fin_done),
      .ratio_i        (ratio),
      .ratio_v_i      (ratio_v),
      .ho_ready_i     (ho_ready),
      .state_o        (state_q),
      .busy_o         (busy_o),
      .active_o       (active),
      .go_o           (step_go),
      .vp_start_o     (vp_start),
      .abort_o        (abort_evt),
      .flush_o        (flush),
      .status_o       (status_q)
  );

  assign dp_abort_o   = abort_evt;
  assign post_abort_o = flush;

  // ------------------------------------------------------------------------------------------
  // Handover trackers and selection (acg_acq_hosel): started with the verification pass, read
  // after the confirmation once they have processed every sample below the writer index taken
  // at the confirmation
  // ------------------------------------------------------------------------------------------
  logic          ho_valid;
  logic [SW-1:0] ho_sidx;
  logic [  31:0] ho_cp_frac;

  acg_acq_hosel #(
      .CFG  (CFG),
      .job_t(job_t)
  ) u_hosel (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .accept_i      (accept),
      .job_i         (job_q),
      .state_i       (state_q),
      .wr_cur_i      (wr_cur_band),
      .pass_acc_i    (pass_acc),
      .sv_i          (sv_q),
      .best_phase_i  (lst0_q.phase),
      .win_phase_i   (vbest_q.phase),
      .ho_start_o    (ho_start_o),
      .ho_sv_o       (ho_sv_o),
      .ho_code_step_o(ho_code_step_o),
      .ho_code_len_o (ho_code_len_o),
      .ho_band_o     (ho_band_o),
      .ho_stop_o     (ho_stop_o),
      .ho_seen_i     (ho_seen_i),
      .ho_ep_sidx_i  (ho_ep_sidx_i),
      .ho_ep_cf_i    (ho_ep_cf_i),
      .ho_pos_i      (ho_pos_i),
      .ho_ready_o    (ho_ready),
      .ho_valid_o    (ho_valid),
      .ho_sidx_o     (ho_sidx),
      .ho_cp_frac_o  (ho_cp_frac)
  );

  // ------------------------------------------------------------------------------------------
  // Result, cycle counters and status (acg_acq_res)
  // ------------------------------------------------------------------------------------------
  acg_acq_res #(
      .CFG  (CFG),
      .job_t(job_t),
      .res_t(res_t)
  ) u_res (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .accept_i     (accept),
      .job_i        (job_q),
      .start_sidx_i (start_sidx_q),
      .grp_l2_init_i(grp_l2_init_q),
      .grp_l2_out_i (grp_l2_out_q),
      .state_i      (state_q),
      .busy_i       (busy_o),
      .active_i     (active),
      .status_i     (status_q),
      .npass_i      (npass),
      .pi_valid_i   (pi_i.valid),
      .wait_i       (wait_i),
      .blk_i        (blk_i),
      .srch_busy_i  (srch_busy_q),
      .cur_pass_i   (cur_pass_q),
      .list_i       (list_i),
      .peaks_i      (peaks_i),
      .gbest_i      (gbest_i),
      .stall_i      (stall_i),
      .sat_i        (sat_i),
      .nc_sat_i     (nc_sat_i),
      .best_i       (lst0_q),
      .vbest_i      (vbest_q),
      .noise_i      (noise),
      .ratio_i      (ratio),
      .fw_best_i    (fwv_q),
      .ratio_v_i    (ratio_v),
      .car_fw_v_i   (car_fw_v),
      .ho_step_i    (ho_step),
      .ho_valid_i   (ho_valid),
      .ho_sidx_i    (ho_sidx),
      .ho_cp_frac_i (ho_cp_frac),
      .res_valid_o  (res_valid_o),
      .res_o        (res_o),
      .st_search_o  (st_search_o),
      .st_verify_o  (st_verify_o),
      .st_pass_o    (st_pass_o),
      .st_job_id_o  (st_job_id_o),
      .cyc_busy_o   (cyc_busy_o),
      .cyc_job_o    (cyc_job_o),
      .cyc_wait_o   (cyc_wait_o)
  );

endmodule
