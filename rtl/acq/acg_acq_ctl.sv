// acg_acq_ctl: control of the group-correlator acquisition engine (formats chapter, section
//   Acquisition engine; acquisition chapter).
// Function: accepts a job while idle, latches its start sample and the settings registers
//   it reads (ACQ_GRP_L2, ACQ_SEC_CODE, ACQ_SEC_CFG, ACQ_CAR_AID) and makes the job checks
//   (STATUS 7 at
//   once). The NW x DOP_PASSES search passes (p = d NW + w) and the verification pass are
//   built, issued and searched by acg_acq_pseq (pass buffers, map-dump interlock). Counts MP
//   mod LC. After the last search: NOISE and RATIO (acg_div), detection, the verification
//   pass and its confirmation, the handover start values from acg_acq_ho, HO_STEP, the
//   result. Abort and overrun drain the datapath and the search, then report STATUS 5 or 6;
//   the result never waits for a map dump.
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
  localparam logic [SW-1:0] DEPTH = SW'(CFG.sbuf_words) * SW'(SMP_PER_WORD);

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
  // Job state
  // ------------------------------------------------------------------------------------------
  typedef enum logic [4:0] {
    J_IDLE    = 5'd0,   // no job
    J_CHECK   = 5'd1,   // descriptor checks, derived sizes
    J_CHECK2  = 5'd2,   // pass count check
    J_MOD     = 5'd3,   // N mod LC and G N mod LC
    J_RUN     = 5'd4,   // search passes and their searches
    J_NOISE   = 5'd5,   // NOISE = SUM / CNT
    J_RATIO   = 5'd6,   // RATIO of the best entry
    J_DECIDE  = 5'd7,   // detection
    J_VPREP   = 5'd8,   // verification start phases
    J_VRUN    = 5'd9,   // verification pass and its search
    J_VRATIO  = 5'd10,  // RATIO of the verification winner
    J_VDECIDE = 5'd11,  // confirmation
    J_HOWAIT  = 5'd12,  // trackers reach the writer index, HO_STEP product
    J_HOSEL   = 5'd13,  // winner's tracker
    J_HOCHK   = 5'd14,  // handover values still in the buffer
    J_DRAIN   = 5'd15,  // abort or overrun: datapath, post-integrator and divider empty
    J_RESULT  = 5'd16,  // result, one cycle
    J_VWAIT   = 5'd17   // MP mod LC count done
  } job_e;

  job_e                        state_q;
  job_e                        state_d;
  job_t                        job_q;
  logic            [   SW-1:0] start_sidx_q;
  acg_acq_status_e             status_q;
  logic                        abort_evt;
  logic                        overrun_evt;
  logic                        active;

  // Derived job sizes (acg_acq_jset)
  ph_t                         lc;
  logic            [     31:0] ds;
  logic            [ NW_W-1:0] nw;
  logic            [ GN_W-1:0] gn;
  logic            [      3:0] rmask;
  pcnt_t                       npass;
  logic            [NCO_W-1:0] bstep;

  assign active      = (state_q != J_IDLE) && (state_q != J_RESULT);
  assign abort_evt   = abort_i && active && (state_q != J_DRAIN);
  assign overrun_evt = overrun_i && active && (state_q != J_DRAIN) && !abort_i;
  assign bstep       = job_q.dop_step << LOG2B;

  // ------------------------------------------------------------------------------------------
  // Job acceptance and start sample
  // ------------------------------------------------------------------------------------------
  logic [SW-1:0] wr_job_band;
  logic [SW-1:0] wr_cur_band;
  logic [NP-1:0] unused_active;

  always_comb begin
    wr_job_band = '0;
    wr_cur_band = '0;
    for (int unsigned b = 0; b < NP; b++) begin
      if (32'(job_i.band) == b) begin
        wr_job_band = wstat_i[b].wr_sidx;
      end
      if (32'(job_q.band) == b) begin
        wr_cur_band = wstat_i[b].wr_sidx;
      end
    end
  end

  for (genvar b = 0; b < NP; b++) begin : g_unused
    assign unused_active[b] = wstat_i[b].active;
  end

  assign job_ready_o = (state_q == J_IDLE);

  // The settings registers the job reads (pass commands, the result, HO_STEP) are latched
  // with the job, so software may write them for the next job while this one runs.
  logic [ 23:0]        car_aid_q;
  logic [S-1:0][ 13:0] grp_l2_init_q;
  logic [S-1:0][ 13:0] grp_l2_out_q;
  logic [S-1:0][127:0] sec_code_q;
  logic [S-1:0][  6:0] sec_len_q;
  logic [S-1:0][  6:0] sec_start_q;
  logic [  2:0]        peak_zc_q;
  logic [  1:0]        peak_zb_q;
  logic [ 31:0]        peak_floor_q;

  always_ff @(posedge clk_i) begin
    if (job_valid_i && job_ready_o) begin
      peak_zc_q     <= peak_zc_i;
      peak_zb_q     <= peak_zb_i;
      peak_floor_q  <= peak_floor_i;
      job_q         <= job_i;
      start_sidx_q  <= job_i.start_now ? wr_job_band : job_i.start_sidx;
      car_aid_q     <= car_aid_i;
      grp_l2_init_q <= grp_l2_init_i;
      grp_l2_out_q  <= grp_l2_out_i;
      sec_code_q    <= sec_code_i;
      sec_len_q     <= sec_len_i;
      sec_start_q   <= sec_start_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Job checks, derived sizes, N mod LC, G N mod LC and MP mod LC (acg_acq_jset)
  // ------------------------------------------------------------------------------------------
  logic                 jset_err;
  logic                 mod_last;
  logic [LC_W-1:0]      nmod;
  logic [LC_W-1:0]      gnmod;
  logic [LC_W-1:0]      mp;
  logic                 mp_busy;
  logic [   S-1:0][7:0] sl;  // secondary code per code group
  logic [   S-1:0][6:0] sstart;
  logic [   S-1:0][6:0] nq;
  logic [   S-1:0][6:0] gnq;
  logic [   S-1:0][6:0] mpq;

  acg_acq_jset #(
      .CFG  (CFG),
      .job_t(job_t)
  ) u_jset (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_i      (job_q),
      .check_i    (state_q == J_CHECK),
      .check2_i   (state_q == J_CHECK2),
      .mod_i      (state_q == J_MOD),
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
  logic                      vp_start;
  ph_t                       u0_q;
  logic          [      6:0] u0_sec;
  logic          [NCO_W-1:0] fwv_q;
  acg_acq_peak_t             lst0_q;
  acg_acq_srch_t             srch_pq;

  // The search command with the job's peak list settings.
  always_comb begin
    srch_o       = srch_pq;
    srch_o.zc    = peak_zc_q;
    srch_o.zb    = peak_zb_q;
    srch_o.floor = peak_floor_q;
  end

  acg_acq_pseq #(
      .CFG  (CFG),
      .job_t(job_t)
  ) u_pseq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_start_i    (job_valid_i && job_ready_o),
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
      .chk2_i         (state_q == J_CHECK2),
      .run_i          (state_q == J_RUN),
      .vrun_i         (state_q == J_VRUN),
      .active_i       (active),
      .count_i        (active && (state_q != J_DRAIN)),
      .flush_i        (abort_evt || overrun_evt),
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
  // HO_STEP
  // ------------------------------------------------------------------------------------------
  logic                      fin_busy;
  logic                      fin_noise_go;
  logic                      fin_ratio_go;
  logic                      fin_vratio_go;
  logic                      fin_vprep_go;
  logic                      fin_step_go;
  logic                      fin_done;
  logic          [     31:0] noise;
  logic          [     31:0] ratio;
  logic          [     31:0] ratio_v;
  logic          [NCO_W-1:0] car_fw_v;
  logic          [NCO_W-1:0] ho_step;
  acg_acq_peak_t             vbest_q;
  logic                      fin_go_q;

  // Each computing state starts its step once, in its first cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_go_q <= 1'b0;
    end else begin
      fin_go_q <= (state_d != state_q);
    end
  end

  assign fin_noise_go  = (state_q == J_NOISE) && fin_go_q;
  assign fin_ratio_go  = (state_q == J_RATIO) && fin_go_q;
  assign fin_vprep_go  = (state_q == J_VPREP) && fin_go_q;
  assign fin_vratio_go = (state_q == J_VRATIO) && fin_go_q;
  assign fin_step_go   = (state_q == J_HOWAIT) && fin_go_q;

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

  // The verification winner's section and pass are those of the verification pass.
  logic unused_vbest;
  assign unused_vbest = ^{vbest_q.section, vbest_q.pass};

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
      .ratio_go_i (fin_ratio_go),
      .best_i     (lst0_q),
      .vprep_go_i (fin_vprep_go),
      .vratio_go_i(fin_vratio_go),
      .vbest_i    (vbest_i),
      .step_go_i  (fin_step_go),
      .flush_i    (abort_evt || overrun_evt),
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

  assign vp_start = (state_q == J_VPREP) && fin_done && !fin_go_q;

  // ------------------------------------------------------------------------------------------
  // Handover trackers: started with the verification pass, read after the confirmation once
  // they have processed every sample below the writer index taken at the confirmation.
  // ------------------------------------------------------------------------------------------
  logic [SW-1:0] wc_q;
  logic [   1:0] win_idx;
  logic          sel_seen_q;
  logic [SW-1:0] sel_ep_sidx_q;
  logic [  31:0] sel_ep_cf_q;
  logic [SW-1:0] wr_now_q;
  logic          ho_valid_q;
  logic [SW-1:0] ho_dist;

  assign ho_start_o     = pass_acc && (state_q == J_VRUN);
  assign ho_sv_o        = sv_q;
  assign ho_code_step_o = job_q.code_step;
  assign ho_code_len_o  = job_q.code_len;
  assign ho_band_o      = job_q.band;
  assign ho_stop_o      = (state_q == J_RESULT);
  assign win_idx        = 2'(vbest_q.phase - (lst0_q.phase - 1'b1));
  assign ho_dist        = wr_now_q - sel_ep_sidx_q;

  always_ff @(posedge clk_i) begin
    if (state_q == J_VDECIDE) begin
      wc_q <= wr_cur_band;
    end
    if (state_q == J_HOSEL) begin
      sel_seen_q    <= ho_seen_i[win_idx];
      sel_ep_sidx_q <= ho_ep_sidx_i[win_idx];
      sel_ep_cf_q   <= ho_ep_cf_i[win_idx];
      wr_now_q      <= wr_cur_band;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ho_valid_q <= 1'b0;
    end else if (job_valid_i && job_ready_o) begin
      ho_valid_q <= 1'b0;
    end else if (state_q == J_HOCHK) begin
      ho_valid_q <= sel_seen_q && (ho_dist <= DEPTH);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Job sequence
  // ------------------------------------------------------------------------------------------
  logic drained;

  assign drained = pass_ready_i && pi_empty && srch_ready_i && !fin_busy;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      J_IDLE: begin
        if (job_valid_i) begin
          state_d = J_CHECK;
        end
      end
      J_CHECK:   state_d = J_CHECK2;
      J_CHECK2:  state_d = jset_err ? J_RESULT : J_MOD;
      J_MOD: begin
        if (mod_last) begin
          state_d = J_RUN;
        end
      end
      J_RUN: begin
        if (n_sdn_q == npass) begin
          state_d = J_NOISE;
        end
      end
      J_NOISE: begin
        if (fin_done && !fin_go_q) begin
          state_d = J_RATIO;
        end
      end
      J_RATIO: begin
        if (fin_done && !fin_go_q) begin
          state_d = J_DECIDE;
        end
      end
      J_DECIDE: begin
        if ((ratio < 32'(job_q.det_thr)) || !job_q.verify_en) begin
          state_d = J_RESULT;
        end else begin
          state_d = J_VWAIT;
        end
      end
      J_VWAIT: begin
        if (!mp_busy) begin
          state_d = J_VPREP;
        end
      end
      J_VPREP: begin
        if (vp_start) begin
          state_d = J_VRUN;
        end
      end
      J_VRUN: begin
        if (n_sdn_q == npass + 1'b1) begin
          state_d = J_VRATIO;
        end
      end
      J_VRATIO: begin
        if (fin_done && !fin_go_q) begin
          state_d = J_VDECIDE;
        end
      end
      J_VDECIDE: state_d = (ratio_v >= 32'(job_q.conf_thr)) ? J_HOWAIT : J_RESULT;
      J_HOWAIT: begin
        if (fin_done && !fin_go_q && (ho_pos_i >= wc_q)) begin
          state_d = J_HOSEL;
        end
      end
      J_HOSEL:   state_d = J_HOCHK;
      J_HOCHK:   state_d = J_RESULT;
      J_DRAIN: begin
        if (drained) begin
          state_d = J_RESULT;
        end
      end
      J_RESULT:  state_d = J_IDLE;
      default:   state_d = J_IDLE;
    endcase
    if (abort_evt || overrun_evt) begin
      state_d = J_DRAIN;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= J_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= ACQ_ST_NONE;
    end else if (abort_evt) begin
      status_q <= ACQ_ST_ABORTED;
    end else if (overrun_evt) begin
      status_q <= ACQ_ST_OVERRUN;
    end else begin
      unique case (state_q)
        J_IDLE:    status_q <= ACQ_ST_NONE;
        J_CHECK2:  status_q <= (state_d == J_RESULT) ? ACQ_ST_DESC_ERR : ACQ_ST_NONE;
        J_DECIDE:  status_q <= (ratio < 32'(job_q.det_thr)) ? ACQ_ST_NONE : ACQ_ST_DETECTED;
        J_VDECIDE: status_q <= (state_d == J_HOWAIT) ? ACQ_ST_CONFIRMED : ACQ_ST_DETECTED;
        default:   ;
      endcase
    end
  end

  assign dp_abort_o   = abort_evt;
  assign post_abort_o = abort_evt || overrun_evt;
  assign busy_o       = (state_q != J_IDLE);

  // ------------------------------------------------------------------------------------------
  // Cycle counters
  // ------------------------------------------------------------------------------------------
  logic [31:0] cyc_busy_q;
  logic [31:0] cyc_job_q;
  logic [31:0] cyc_wait_q;
  logic [31:0] blocks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cyc_busy_q <= '0;
      cyc_job_q  <= '0;
      cyc_wait_q <= '0;
      blocks_q   <= '0;
    end else if (job_valid_i && job_ready_o) begin
      cyc_busy_q <= '0;
      cyc_job_q  <= '0;
      cyc_wait_q <= '0;
      blocks_q   <= '0;
    end else if (active) begin
      cyc_busy_q <= cyc_busy_q + 32'(pi_i.valid);
      cyc_job_q  <= cyc_job_q + 32'(!wait_i);
      cyc_wait_q <= cyc_wait_q + 32'(wait_i);
      blocks_q   <= blocks_q + 32'(blk_i);
    end
  end

  assign cyc_busy_o = cyc_busy_q;
  assign cyc_job_o  = cyc_job_q;
  assign cyc_wait_o = cyc_wait_q;

  // ------------------------------------------------------------------------------------------
  // Status and result
  // ------------------------------------------------------------------------------------------
  logic        res_peaks;
  logic        confirmed;
  logic [ 3:0] g_res;
  logic [13:0] l2_init_res;
  logic [13:0] l2_out_res;

  assign st_search_o = srch_busy_q;
  assign st_verify_o = (state_q inside {J_VWAIT, J_VPREP, J_VRUN, J_VRATIO, J_VDECIDE,
                                         J_HOWAIT, J_HOSEL, J_HOCHK});
  // Pass and JOB_ID of the running job; 0 while idle (the job register has no reset).
  assign st_pass_o = busy_o ? cur_pass_q : '0;
  assign st_job_id_o = busy_o ? job_q.job_id : '0;

  assign res_peaks = (status_q inside {ACQ_ST_NONE, ACQ_ST_DETECTED, ACQ_ST_CONFIRMED});
  assign confirmed = (status_q == ACQ_ST_CONFIRMED);
  assign g_res = lst0_q.section;

  always_comb begin
    l2_init_res = job_q.l2_init;
    l2_out_res  = job_q.l2_out;
    for (int unsigned g = 1; g < S; g++) begin
      if (!job_q.code_src && (32'(g_res) == g)) begin
        l2_init_res = grp_l2_init_q[g];
        l2_out_res  = grp_l2_out_q[g];
      end
    end
  end

  assign res_valid_o = (state_q == J_RESULT);

  always_comb begin
    res_o            = '0;
    res_o.valid      = res_valid_o;
    res_o.status     = status_q;
    res_o.start_sidx = start_sidx_q;
    res_o.cyc_busy   = cyc_busy_q;
    res_o.cyc_job    = cyc_job_q;
    res_o.blocks     = blocks_q;
    if (res_peaks) begin
      res_o.sat        = sat_i;
      res_o.nc_sat     = nc_sat_i;
      res_o.noise      = noise;
      res_o.top        = list_i;
      res_o.peaks      = peaks_i;
      res_o.srch_stall = stall_i;
      for (int g = 0; g < S; g++) begin
        res_o.gbest[g] = gbest_i[g];
      end
      res_o.best       = lst0_q;
      res_o.best_fw    = fwv_q;
      res_o.best_ratio = ratio;
      if (confirmed) begin
        res_o.ho_mem_slot = job_q.code_src ? job_q.mem_slot + 6'(g_res) : job_q.mem_slot;
        res_o.ho_l2_init  = l2_init_res;
        res_o.ho_l2_out   = l2_out_res;
        res_o.best.phase  = vbest_q.phase;
        res_o.best.bin    = lst0_q.bin + vbest_q.bin;
        res_o.best.pass   = npass[7:0];
        res_o.best.mag    = vbest_q.mag;
        res_o.best_fw     = car_fw_v;
        res_o.best_ratio  = ratio_v;
        if (ho_valid_q) begin
          res_o.ho_valid   = 1'b1;
          res_o.ho_sidx    = sel_ep_sidx_q;
          res_o.ho_cp_frac = sel_ep_cf_q;
          res_o.ho_step    = ho_step;
          res_o.ho_fw      = car_fw_v;
        end
      end
    end
    if (!res_valid_o) begin
      res_o = '0;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_job_accept_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (job_valid_i && job_ready_o) |-> (state_q == J_IDLE))
  else $error("acg_acq_ctl: job accepted while busy");

  a_res_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_o |=> !res_valid_o)
  else $error("acg_acq_ctl: result valid for more than one cycle");

  // Every block of a pass is N cycles of partial correlations.
  a_busy_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (res_valid_o && res_peaks) |-> (cyc_busy_q == (blocks_q << LOG2N)))
  else $error("acg_acq_ctl: partial-correlation cycles differ from N per block");

  a_win_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == J_HOSEL) |-> (win_idx <= 2'd2))
  else $error("acg_acq_ctl: verification winner outside the three candidates");

  // Cover points
  cp_acq_multi_pass :
  cover property (@(posedge clk_i) disable iff (!rst_ni) res_valid_o && (npass > pcnt_t'(1)));
  cp_acq_wait_writer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) active && wait_i);
  cp_acq_overwritten :
  cover property (@(posedge clk_i) disable iff (!rst_ni) overrun_evt);
  cp_acq_abort :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_evt && (state_q == J_RUN));
  cp_acq_detect_no_confirm :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == J_VDECIDE) && (state_d == J_RESULT));
  cp_acq_confirm :
  cover property (@(posedge clk_i) disable iff (!rst_ni) res_valid_o && confirmed);
`endif

endmodule
