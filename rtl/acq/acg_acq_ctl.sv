// acg_acq_ctl: control of the group-correlator acquisition engine (formats chapter, section
//   Acquisition engine; acquisition chapter).
// Function: accepts a job while idle, latches its start sample and makes the job checks
//   (STATUS 7 at once). Sequences the NW x DOP_PASSES search passes (p = d NW + w), each
//   built by acg_acq_pcmd and issued to the datapath as soon as it is idle and the pass
//   buffer is free; issues the search of each pass when its last post-integrator write is
//   done. A computation into a pass buffer never overlaps a search of it, and with
//   split_pbuf(CFG) = 0 a search never overlaps any computation. Counts MP mod LC and keeps
//   the reader end state of the first pass. After the last search: NOISE and RATIO (acg_div),
//   detection, the verification pass and its confirmation, the handover start values from
//   acg_acq_ho, HO_STEP, the result. Abort and overrun drain the datapath and the search, then
//   report STATUS 5 or 6.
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
    input  logic                         [   63:0]         sum_i,
    input  logic                         [   31:0]         cnt_i,
    input  acg_pkg::acg_acq_peak_t                         vbest_i,
    input  logic                                           sat_i,
    input  logic                                           nc_sat_i,
    output logic                                           post_abort_o,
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
    input  logic                         [  127:0]         sec_code_i,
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

  always_ff @(posedge clk_i) begin
    if (job_valid_i && job_ready_o) begin
      job_q        <= job_i;
      start_sidx_q <= job_i.start_now ? wr_job_band : job_i.start_sidx;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Job checks, derived sizes, N mod LC, G N mod LC and MP mod LC (acg_acq_jset)
  // ------------------------------------------------------------------------------------------
  logic            jset_err;
  logic            mod_last;
  logic [LC_W-1:0] nmod;
  logic [LC_W-1:0] gnmod;
  logic [LC_W-1:0] mp;
  logic            mp_busy;
  logic [     7:0] sl;
  logic [     6:0] sstart;
  logic [     6:0] nq;
  logic [     6:0] gnq;
  logic [     6:0] mpq;

  acg_acq_jset #(
      .CFG  (CFG),
      .job_t(job_t)
  ) u_jset (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .job_i     (job_q),
      .check_i   (state_q == J_CHECK),
      .check2_i  (state_q == J_CHECK2),
      .mod_i     (state_q == J_MOD),
      .stop_i    (!active),
      .err_o     (jset_err),
      .lc_o      (lc),
      .ds_o      (ds),
      .nw_o      (nw),
      .gn_o      (gn),
      .rmask_o   (rmask),
      .npass_o   (npass),
      .mod_last_o(mod_last),
      .nmod_o    (nmod),
      .gnmod_o   (gnmod),
      .mp_o      (mp),
      .mp_busy_o (mp_busy),
      .sl_o      (sl),
      .sstart_o  (sstart),
      .nq_o      (nq),
      .gnq_o     (gnq),
      .mpq_o     (mpq)
  );

  // ------------------------------------------------------------------------------------------
  // Pass bookkeeping: n_iss passes issued, n_pid last writes done, n_sst searches started,
  // n_sdn searches done. Pass p uses pass buffer p mod 2.
  // ------------------------------------------------------------------------------------------
  pcnt_t             n_iss_q;
  pcnt_t             n_pid_q;
  pcnt_t             n_sst_q;
  pcnt_t             n_sdn_q;
  logic              srch_busy_q;
  logic              pass_acc;
  logic              srch_acc;
  logic              issue_ok;
  logic              pi_last;
  logic  [      1:0] pi_out_q;  // passes whose last partial correlation went out, write not done
  logic              pass0_done_q;
  logic  [   SW-1:0] sv_q;  // reader end state of the first pass
  logic  [NCO_W-1:0] resv_q;
  logic              in_pass_phase;

  assign in_pass_phase = (state_q == J_RUN) || (state_q == J_VRUN);
  assign pass_acc = pass_valid_o && pass_ready_i;
  assign srch_acc = srch_valid_o && srch_ready_i;
  assign pi_last = pi_i.valid && pi_i.coh_last && pi_i.nc_last && (pi_i.j == $bits(pi_i.j)'(N - 1));

  // The control counts partial-correlation cycles and the passes' last beats only.
  logic unused_pi;
  assign unused_pi = ^{pi_i.coh_first, pi_i.nc_first, pi_i.pbuf};

  // A held pass command is offered only in a cycle in which the datapath is ready (ready does
  // not depend on valid), so it is accepted at once and an abort or an overrun never has to
  // withdraw an offered command (the datapath requires an offered command to stay).
  // The next pass may go when its buffer is free: with split pass buffers the search of pass
  // p - 2 is done; otherwise every earlier search is done (no search overlaps a computation).
  if (split_pbuf(CFG)) begin : g_split
    assign issue_ok = (n_iss_q < pcnt_t'(2)) || (n_sdn_q + pcnt_t'(1) >= n_iss_q);
  end else begin : g_shared
    assign issue_ok = (n_sdn_q == n_iss_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      n_iss_q      <= '0;
      n_pid_q      <= '0;
      n_sst_q      <= '0;
      n_sdn_q      <= '0;
      srch_busy_q  <= 1'b0;
      pass0_done_q <= 1'b0;
    end else if (job_valid_i && job_ready_o) begin
      n_iss_q      <= '0;
      n_pid_q      <= '0;
      n_sst_q      <= '0;
      n_sdn_q      <= '0;
      srch_busy_q  <= 1'b0;
      pass0_done_q <= 1'b0;
    end else if (abort_evt || overrun_evt) begin
      srch_busy_q <= 1'b0;
    end else if (active && (state_q != J_DRAIN)) begin
      if (pass_acc) begin
        n_iss_q <= n_iss_q + 1'b1;
      end
      if (pi_done_i) begin
        n_pid_q <= n_pid_q + 1'b1;
      end
      if (srch_acc) begin
        n_sst_q     <= n_sst_q + 1'b1;
        srch_busy_q <= 1'b1;
      end else if (srch_done_i) begin
        n_sdn_q     <= n_sdn_q + 1'b1;
        srch_busy_q <= 1'b0;
      end
      if (pass_done_i) begin
        pass0_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (active && pass_done_i && !pass0_done_q) begin
      sv_q   <= rd_end_i.next_sidx;
      resv_q <= rd_end_i.res;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pi_out_q <= '0;
    end else if (pi_last && !pi_done_i) begin
      pi_out_q <= pi_out_q + 1'b1;
    end else if (!pi_last && pi_done_i && (pi_out_q != '0)) begin
      pi_out_q <= pi_out_q - 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Pass commands (acg_acq_pcmd): search passes in order, then the verification pass
  // ------------------------------------------------------------------------------------------
  logic                      pb_start;
  logic                      pb_verify;
  ph_t                       pb_ws;
  logic          [      6:0] pb_wss;
  logic          [   SW-1:0] pb_sidx;
  logic          [NCO_W-1:0] pb_res0;
  logic          [NCO_W-1:0] pb_fw;
  logic                      pb_pbuf;
  logic          [      3:0] pb_gbest;
  logic                      pb_ready;
  pcnt_t                     b_cnt_q;  // search passes built
  logic          [ NW_W-1:0] b_w_q;  // window of the next search pass
  ph_t                       b_ws_q;  // its first replica sample, (PHASE_START + W) mod LC
  logic          [      6:0] b_wss_q;  // its secondary index
  logic          [      7:0] b_wss_sum;
  logic          [      6:0] u0_sec;
  logic          [NCO_W-1:0] b_fw_q;  // its carrier word
  logic          [   LC_W:0] b_ws_sum;
  logic                      vp_start;
  ph_t                       u0_q;
  logic          [NCO_W-1:0] fwv_q;
  acg_acq_peak_t             lst0_q;

  assign b_ws_sum = (LC_W + 1)'(b_ws_q) + (LC_W + 1)'(gnmod);
  // Every term below SL: one conditional subtraction. The sum with the window start's wrap
  // added is formed beside the one without, and the wrap selects.
  logic [6:0] b_wss_nowrap;
  logic [6:0] b_wss_wrap;

  assign b_wss_sum    = 8'(b_wss_q) + 8'(gnq);
  assign b_wss_nowrap = (b_wss_sum >= sl) ? 7'(b_wss_sum - sl) : 7'(b_wss_sum);
  assign b_wss_wrap   = (b_wss_sum + 8'd1 >= sl) ? 7'(b_wss_sum + 8'd1 - sl) : 7'(b_wss_sum + 8'd1);

  always_comb begin
    pb_start  = 1'b0;
    pb_verify = 1'b0;
    pb_ws     = b_ws_q;
    pb_wss    = b_wss_q;
    pb_sidx   = start_sidx_q;
    pb_res0   = '0;
    pb_fw     = b_fw_q;
    pb_pbuf   = b_cnt_q[0];
    pb_gbest  = '0;
    if (vp_start) begin
      pb_start  = 1'b1;
      pb_verify = 1'b1;
      pb_ws     = u0_q;
      pb_wss    = u0_sec;
      pb_sidx   = sv_q;
      pb_res0   = resv_q;
      pb_fw     = fwv_q;
      pb_pbuf   = npass[0];
      pb_gbest  = lst0_q.section;
    end else if ((state_q == J_RUN) && pb_ready && (b_cnt_q < npass) && !pass_valid_o) begin
      pb_start = 1'b1;
    end
  end

  acg_acq_pcmd #(
      .CFG  (CFG),
      .job_t(job_t)
  ) u_pcmd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_i        (job_q),
      .ds_i         (ds),
      .lc_i         (lc),
      .nmod_i       (nmod),
      .rmask_i      (rmask),
      .grp_l2_init_i(grp_l2_init_i),
      .grp_l2_out_i (grp_l2_out_i),
      .sec_code_i   (sec_code_i),
      .sl_i         (sl),
      .nq_i         (nq),
      .start_i      (pb_start),
      .verify_i     (pb_verify),
      .ws_i         (pb_ws),
      .wss_i        (pb_wss),
      .start_sidx_i (pb_sidx),
      .res0_i       (pb_res0),
      .fw_i         (pb_fw),
      .pbuf_i       (pb_pbuf),
      .gbest_i      (pb_gbest),
      .flush_i      (abort_evt || overrun_evt || !active),
      .idle_o       (pb_ready),
      .cmd_valid_o  (pass_valid_o),
      .issue_ok_i   (issue_ok && in_pass_phase && !abort_evt && !overrun_evt && pass_ready_i),
      .cmd_ready_i  (pass_ready_i),
      .cmd_o        (pass_o)
  );

  // Window and carrier word of the next search pass.
  always_ff @(posedge clk_i) begin
    if (state_q == J_CHECK2) begin
      b_cnt_q <= '0;
      b_w_q   <= '0;
      b_ws_q  <= job_q.phase_start;
      b_wss_q <= sstart;
      b_fw_q  <= job_q.dop_centre;
    end else if (pb_start && !pb_verify) begin
      b_cnt_q <= b_cnt_q + 1'b1;
      if (b_w_q + 1'b1 == nw) begin
        b_w_q   <= '0;
        b_ws_q  <= job_q.phase_start;
        b_wss_q <= sstart;
        b_fw_q  <= b_fw_q + bstep;
      end else begin
        b_w_q <= b_w_q + 1'b1;
        b_ws_q <= (b_ws_sum >= (LC_W + 1)'(lc)) ? LC_W'(b_ws_sum - (LC_W + 1)'(lc)) :
            LC_W'(b_ws_sum);
        b_wss_q <= (b_ws_sum >= (LC_W + 1)'(lc)) ? b_wss_wrap : b_wss_nowrap;
      end
    end
  end

  logic [7:0] cur_pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_pass_q <= '0;
    end else if (job_valid_i && job_ready_o) begin
      cur_pass_q <= '0;
    end else if (pass_acc) begin
      cur_pass_q <= n_iss_q[7:0];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Searches: in pass order, each once its pass's last write is done
  // ------------------------------------------------------------------------------------------
  logic [    NW_W-1:0] s_w_q;
  logic [ACQ_PH_W-1:0] s_win_q;
  logic                s_verify;

  assign s_verify = (n_sst_q == npass);
  assign srch_valid_o = in_pass_phase && !srch_busy_q && (n_sst_q < n_pid_q) && !abort_evt &&
      !overrun_evt;

  always_comb begin
    srch_o             = '0;
    srch_o.pbuf        = n_sst_q[0];
    srch_o.pass        = n_sst_q[7:0];
    srch_o.win         = s_verify ? (lst0_q.phase - 1'b1) : s_win_q;
    srch_o.group       = s_verify ? 3'(LOG2S) : job_q.group;
    srch_o.phase_count = (ACQ_PH_W + 1)'(job_q.phase_count);
    srch_o.verify      = s_verify;
    srch_o.first       = (n_sst_q == '0);
    srch_o.map_dump    = job_q.map_dump && !s_verify;
    srch_o.job_id      = job_q.job_id;
  end

  always_ff @(posedge clk_i) begin
    if (state_q == J_CHECK2) begin
      s_w_q   <= '0;
      s_win_q <= '0;
    end else if (srch_acc && !s_verify) begin
      if (s_w_q + 1'b1 == nw) begin
        s_w_q   <= '0;
        s_win_q <= '0;
      end else begin
        s_w_q   <= s_w_q + 1'b1;
        s_win_q <= s_win_q + ACQ_PH_W'(gn);
      end
    end
  end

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
      lst0_q <= list_i[0];
    end
    if (fin_vratio_go) begin
      vbest_q <= vbest_i;
    end
  end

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
      .car_aid_i  (car_aid_i),
      .sl_i       (sl),
      .sstart_i   (sstart),
      .mpq_i      (mpq),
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

  assign drained = pass_ready_i && (pi_out_q == '0) && !pi_last && srch_ready_i && !fin_busy;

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
        l2_init_res = grp_l2_init_i[g];
        l2_out_res  = grp_l2_out_i[g];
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

  a_pass_offer_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_valid_o |-> pass_ready_i)
  else $error("acg_acq_ctl: pass command offered while the datapath is busy");

  a_res_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_o |=> !res_valid_o)
  else $error("acg_acq_ctl: result valid for more than one cycle");

  a_srch_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_evt || overrun_evt)
      (srch_valid_o && !srch_ready_i) |=> (srch_valid_o && $stable(
      srch_o
  )))
  else $error("acg_acq_ctl: search command withdrawn or changed before it was accepted");

  a_srch_done_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (srch_done_i && active && (state_q != J_DRAIN)) |-> srch_busy_q)
  else $error("acg_acq_ctl: search done without a search");

  a_pi_done_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pi_done_i |-> (pi_out_q != '0))
  else $error("acg_acq_ctl: last write done without a last partial correlation");

  a_pi_out_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pi_out_q <= 2'd2)
  else $error("acg_acq_ctl: more than two passes in the post-integrator");

  // A search of pass buffer X never overlaps a computation into X; with shared pass buffers a
  // search never overlaps any computation. Passes n_pid .. n_iss - 1 are computing.
  if (split_pbuf(CFG)) begin : g_chk_split
    logic srch_pbuf_q;  // pass buffer of the running search

    always_ff @(posedge clk_i) begin
      if (srch_acc) begin
        srch_pbuf_q <= n_sst_q[0];
      end
    end

    a_buffer_conflict :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (active && srch_busy_q && (n_iss_q > n_pid_q)) |->
        ((n_iss_q == n_pid_q + 1'b1) && (n_pid_q[0] != srch_pbuf_q)))
    else $error("acg_acq_ctl: a search overlaps a computation into its pass buffer");
  end else begin : g_chk_shared
    a_buffer_conflict :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(active && srch_busy_q && (n_iss_q > n_pid_q)))
    else $error("acg_acq_ctl: a search overlaps a computation with shared pass buffers");
  end

  a_issue_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active |-> ((n_sdn_q <= n_sst_q) && (n_sst_q <= n_pid_q) && (n_pid_q <= n_iss_q)))
  else $error("acg_acq_ctl: pass bookkeeping out of order");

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
