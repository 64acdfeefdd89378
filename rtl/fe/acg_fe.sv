// acg_fe: front-end conditioner of one RF port.
// Function: unpack (acg_fe_unpack), pulse blanking (acg_fe_blank), notch cascade
//   (acg_fe_notch x CFG.fe_notches, control acg_fe_nctl), IF translation (acg_fe_mix),
//   polyphase decimating FIR (acg_fe_fir), requantization (acg_fe_requant), input and output
//   AGC histograms (acg_fe_agc), jamming indicator (acg_fe_jam), packing of eight samples
//   with time tag (acg_fe_pack) and the sample-to-core asynchronous FIFO; registers in
//   acg_fe_regs and acg_fe_iregs.
// Latency: from the edge that accepts the sample completing a word to the FIFO write edge,
//   10 sample cycles (the notch cascade shares the MIX cycle); then 3 to 4 core cycles to
//   word_valid_o (the core-side outputs are registered).
// Handshakes: the RF port has valid only (never back-pressured). The core side is
//   valid/ready, and the sample buffer keeps word_ready_i high (asserted); a word that finds
//   the FIFO full is dropped, counted and signalled on drop_evt_o (one sample
//   cycle, registered: the cycle after the drop).
// Reset: rst_ni (sample) and core_rst_ni (core) must overlap (the FIFO is reset from both).
module acg_fe #(
    parameter acg_pkg::acg_cfg_t                           CFG   = acg_pkg::ACG_CFG_MAIN,
    parameter type                                         req_t = acg_pkg::acg_reg_req_t,
    parameter type                                         rsp_t = acg_pkg::acg_reg_rsp_t,
    parameter logic              [acg_pkg::REG_ADDR_W-1:0] BASE  = 20'h1_0000
) (
    // Sample clock and reset
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    // RF sample port
    input  logic                                             rf_valid_i,
    input  logic                   [acg_pkg::SMP_CODE_W-1:0] rf_i_i,
    input  logic                   [acg_pkg::SMP_CODE_W-1:0] rf_q_i,
    // Time base
    input  logic                   [    acg_pkg::TIME_W-1:0] time_i,
    // Register port (sample domain)
    input  req_t                                             reg_req_i,
    output rsp_t                                             reg_rsp_o,
    // Events (sample domain)
    output logic                                             drop_evt_o,
    output logic                                             intf_evt_o,
    // Core clock and reset
    input  logic                                             core_clk_i,
    input  logic                                             core_rst_ni,
    // Words to the sample buffer (core domain)
    output logic                                             word_valid_o,
    output acg_pkg::acg_sword_t                              word_o,
    input  logic                                             word_ready_i,
    // Spectrum-dump beats to the record merger (core domain)
    output logic                                             spec_valid_o,
    output acg_pkg::acg_rec_beat_t                           spec_o,
    input  logic                                             spec_ready_i
);

  import acg_fe_pkg::*;

  localparam int unsigned P = CFG.fe_taps_per_phase;
  localparam int unsigned CROW_W = P * COEF_W;
  localparam int unsigned NN = CFG.fe_notches;
  localparam int unsigned NM = (NN > 0) ? NN : 1;
  localparam int unsigned MON_L = $clog2(CFG.fe_mon_points);

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_fe: invalid configuration");
  end
  if ((P < 1) || (P > P_MAX) || (CFG.fe_max_decim > DECIM_LIMIT)) begin : g_fir_check
    $error("acg_fe: taps per phase must be 1 .. 16 and the largest decimation at most 32");
  end
  if ((NN > NOTCH_MAX) || (CFG.fe_mon_points < 16) || (CFG.fe_mon_points > 1024))
  begin : g_intf_check
    $error("acg_fe: at most four notches, 16 .. 1024 monitor points");
  end

  // Control
  logic                                                          run;
  fe_stat_t                                                      stat;
  fe_dyn_t                                                       dyn_host;
  fe_dyn_t                                                       dyn_snap;
  logic                                                          apply_req;
  logic                                                          apply_take;
  logic                                                          apply_busy;
  logic                                                          apply_done;
  logic                   [              IDX_W-1:0]              apply_idx;
  // IN
  logic                                                          in_valid;
  fe_side_t                                                      in_side;
  logic signed            [              LVL_W-1:0]              in_lvl_i;
  logic signed            [              LVL_W-1:0]              in_lvl_q;
  logic                   [              MAG_W-1:0]              in_mag_i;
  logic                   [              MAG_W-1:0]              in_mag_q;
  logic                   [    acg_pkg::TIME_W-1:0]              ttag;
  logic                                                          ttag_cap;
  logic                                                          ttag_use;
  // BLK
  logic                                                          blk_valid;
  fe_side_t                                                      blk_side;
  logic signed            [              LVL_W-1:0]              blk_lvl_i;
  logic signed            [              LVL_W-1:0]              blk_lvl_q;
  logic                                                          blank_evt;
  // Notch cascade: stage j input at index j, the cascade output at index NN
  logic                   [             NBLK_W-1:0]              nt_pos;
  logic signed            [                   NN:0][   NF_W-1:0] nt_u_i;
  logic signed            [                   NN:0][   NF_W-1:0] nt_u_q;
  logic                   [                 NM-1:0]              nt_sat;
  logic                   [                 NM-1:0]              cs_start;
  logic                   [                 NM-1:0][PHASE_W-1:0] cs_theta;
  logic                   [               NK_W-1:0]              cs_k;
  logic                   [                 NM-1:0]              eng_next;
  logic                   [                 NM-1:0]              cs_busy;
  logic                   [                 NM-1:0]              d_valid;
  logic                   [                 NM-1:0][        1:0] d_sign;
  logic                                                          start_ready;
  logic                                                          apply_done_notch;
  logic                                                          apply_done_gain;
  logic                                                          gain_seen_q;
  logic                                                          notch_seen_q;
  logic                   [                 NM-1:0]              n_eng;
  logic                   [                 NM-1:0][PHASE_W-1:0] n_theta;
  logic                   [                 NM-1:0][        1:0] n_mode;
  logic                   [                 NM-1:0][  NHC_W-1:0] n_engc;
  logic                   [                 NM-1:0][  NHC_W-1:0] n_relc;
  logic                   [                 NM-1:0][        9:0] n_bin;
  logic                                                          engage_evt;
  logic                                                          release_evt;
  logic                                                          nsat_evt;
  // Interference registers
  logic                   [              OFF_W-1:0]              sub_off;
  logic                   [acg_pkg::REG_DATA_W-1:0]              sub_wr_val;
  logic                   [acg_pkg::REG_DATA_W-1:0]              sub_w1c;
  logic                                                          sub_wr_go;
  logic                                                          sub_hit;
  logic                                                          sub_ro;
  logic                   [acg_pkg::REG_DATA_W-1:0]              sub_rd_val;
  logic                                                          sub_wr_err;
  logic                                                          cmd_clr;
  logic                                                          cmd_dump;
  fe_ncfg_t                                                      ncfg_host;
  fe_nhost_arr_t                                                 notch_host;
  logic                                                          mon_en;
  logic                   [                    2:0]              mon_avg;
  logic                   [          MON_INT_W-1:0]              mon_int;
  logic                   [            RATIO_W-1:0]              det_ratio;
  logic                                                          jam_en;
  logic                   [        JAM_RATIO_W-1:0]              jam_ratio;
  logic                   [           JAM_TC_W-1:0]              jam_tc;
  logic                   [                    9:0]              mon_idx;
  logic                                                          mon_rd_en;
  logic                   [                   28:0]              mon_rd_data;
  logic                   [             INTF_W-1:0]              cause_evt;
  // Monitor and detector results
  logic                                                          dec_trig;
  logic                   [                    2:0]              dec_num;
  logic                   [                    3:0][        9:0] dec_bin;
  logic                   [                    3:0][RATIO_W-1:0] dec_ratio;
  logic                   [              CNT_W-1:0]              mon_cnt;
  logic                   [              CNT_W-1:0]              mon_res_cnt;
  logic                   [                   28:0]              det_floor;
  logic                   [                    2:0]              det_ndet;
  logic                   [                    3:0][       31:0] det_word;
  logic                                                          detect_evt;
  // Jamming indicator and dump
  logic                   [            JAM_E_W-1:0]              jam_e;
  logic                   [            JAM_E_W-1:0]              jam_ref;
  logic                                                          jam_now;
  logic                                                          jam_evt;
  logic                                                          dump_busy;
  logic                   [              CNT_W-1:0]              dump_cnt;
  // MIX
  logic                                                          mix_valid;
  fe_side_t                                                      mix_side;
  logic signed            [              MIX_W-1:0]              mix_y_i;
  logic signed            [              MIX_W-1:0]              mix_y_q;
  // FIR
  logic                                                          hc_rd_en;
  logic                   [              ROW_W-1:0]              hc_rd_row;
  logic                   [             CROW_W-1:0]              hc_rd_data;
  logic                                                          hc_wr_en;
  logic                   [              ROW_W-1:0]              hc_wr_row;
  logic                   [             CROW_W-1:0]              hc_wr_data;
  logic                                                          fo_valid;
  logic signed            [              ACC_W-1:0]              fo_y_i;
  logic signed            [              ACC_W-1:0]              fo_y_q;
  logic                                                          fo_apply;
  // Requantized outputs
  logic                                                          rq_valid;
  acg_pkg::acg_smp_code_t                                        rq_code_i;
  acg_pkg::acg_smp_code_t                                        rq_code_q;
  logic                                                          sat_i_evt;
  logic                                                          sat_q_evt;
  // Histograms
  fe_bins_t                                                      hist_in;
  fe_bins_t                                                      hist_out;
  logic                   [              CNT_W-1:0]              agc_in_cnt;
  logic                   [              CNT_W-1:0]              agc_out_cnt;
  // FIFO write side
  logic                                                          wr_valid;
  logic                                                          wr_ready;
  acg_pkg::acg_sword_t                                           wr_data;
  logic                                                          word_evt;
  logic                                                          drop_evt;
  logic                                                          drop_evt_q;
  // FIFO read sides and the core-side output registers
  logic                                                          word_fifo_valid;
  logic                                                          word_fifo_ready;
  acg_pkg::acg_sword_t                                           word_fifo_data;
  logic                                                          word_out_valid_q;
  acg_pkg::acg_sword_t                                           word_out_q;
  logic                                                          spec_fifo_valid;
  logic                                                          spec_fifo_ready;
  acg_pkg::acg_rec_beat_t                                        spec_fifo_beat;
  logic                                                          spec_out_valid_q;
  acg_pkg::acg_rec_beat_t                                        spec_out_q;

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  acg_fe_regs #(
      .CFG  (CFG),
      .req_t(req_t),
      .rsp_t(rsp_t),
      .BASE (BASE)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .reg_req_i    (reg_req_i),
      .reg_rsp_o    (reg_rsp_o),
      .run_o        (run),
      .stat_o       (stat),
      .dyn_o        (dyn_host),
      .apply_req_o  (apply_req),
      .apply_take_i (apply_take),
      .apply_busy_i (apply_busy),
      .apply_idx_i  (apply_idx),
      .blank_evt_i  (blank_evt),
      .sat_i_evt_i  (sat_i_evt),
      .sat_q_evt_i  (sat_q_evt),
      .drop_evt_i   (drop_evt),
      .word_evt_i   (word_evt),
      .fifo_full_i  (~wr_ready),
      .hist_in_i    (hist_in),
      .hist_out_i   (hist_out),
      .agc_in_cnt_i (agc_in_cnt),
      .agc_out_cnt_i(agc_out_cnt),
      .sub_off_o    (sub_off),
      .sub_wr_val_o (sub_wr_val),
      .sub_w1c_o    (sub_w1c),
      .sub_wr_go_o  (sub_wr_go),
      .cmd_clr_o    (cmd_clr),
      .cmd_dump_o   (cmd_dump),
      .sub_hit_i    (sub_hit),
      .sub_ro_i     (sub_ro),
      .sub_rd_val_i (sub_rd_val),
      .sub_wr_err_i (sub_wr_err),
      .start_ready_i(start_ready),
      .ncfg_i       (ncfg_host),
      .notch_i      (notch_host),
      .mon_rd_en_o  (mon_rd_en),
      .mon_rd_data_i(mon_rd_data),
      .hc_rd_en_o   (hc_rd_en),
      .hc_rd_row_o  (hc_rd_row),
      .hc_rd_data_i (hc_rd_data),
      .hc_wr_en_o   (hc_wr_en),
      .hc_wr_row_o  (hc_wr_row),
      .hc_wr_data_o (hc_wr_data)
  );

  acg_fe_iregs #(
      .CFG(CFG)
  ) u_iregs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .off_i        (sub_off),
      .wr_val_i     (sub_wr_val),
      .w1c_i        (sub_w1c),
      .en_i         (run),
      .wr_go_i      (sub_wr_go),
      .cmd_clr_i    (cmd_clr),
      .hit_o        (sub_hit),
      .ro_o         (sub_ro),
      .rd_val_o     (sub_rd_val),
      .wr_err_o     (sub_wr_err),
      .ncfg_o       (ncfg_host),
      .notch_o      (notch_host),
      .mon_en_o     (mon_en),
      .mon_avg_o    (mon_avg),
      .mon_int_o    (mon_int),
      .det_ratio_o  (det_ratio),
      .jam_en_o     (jam_en),
      .jam_ratio_o  (jam_ratio),
      .jam_tc_o     (jam_tc),
      .mon_idx_o    (mon_idx),
      .eng_i        (n_eng),
      .theta_i      (n_theta),
      .mode_i       (n_mode),
      .engc_i       (n_engc),
      .relc_i       (n_relc),
      .bin_i        (n_bin),
      .mon_cnt_i    (mon_cnt),
      .mon_res_cnt_i(mon_res_cnt),
      .det_floor_i  (det_floor),
      .det_num_i    (dec_num),
      .det_ndet_i   (det_ndet),
      .det_word_i   (det_word),
      .jam_e_i      (jam_e),
      .jam_ref_i    (jam_ref),
      .jam_now_i    (jam_now),
      .dump_busy_i  (dump_busy),
      .dump_cnt_i   (dump_cnt),
      .cause_evt_i  (cause_evt),
      .nsat_evt_i   (nsat_evt),
      .intf_evt_o   (intf_evt_o)
  );

  always_comb begin
    cause_evt                = '0;
    cause_evt[INTFB_ENGAGE]  = engage_evt;
    cause_evt[INTFB_RELEASE] = release_evt;
    cause_evt[INTFB_DETECT]  = detect_evt;
    cause_evt[INTFB_JAM]     = jam_evt;
    cause_evt[INTFB_NSAT]    = nsat_evt;
  end

  // ------------------------------------------------------------------------------------------
  // Sample path
  // ------------------------------------------------------------------------------------------
  acg_fe_unpack #(
      .CFG(CFG)
  ) u_unpack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .run_i       (run),
      .fmt2_i      (stat.fmt2),
      .decim_i     (stat.decim),
      .rf_valid_i  (rf_valid_i),
      .rf_i_i      (rf_i_i),
      .rf_q_i      (rf_q_i),
      .time_i      (time_i),
      .apply_req_i (apply_req),
      .dyn_host_i  (dyn_host),
      .apply_done_i(apply_done),
      .apply_take_o(apply_take),
      .apply_busy_o(apply_busy),
      .apply_idx_o (apply_idx),
      .dyn_snap_o  (dyn_snap),
      .in_valid_o  (in_valid),
      .in_side_o   (in_side),
      .in_lvl_i_o  (in_lvl_i),
      .in_lvl_q_o  (in_lvl_q),
      .in_mag_i_o  (in_mag_i),
      .in_mag_q_o  (in_mag_q),
      .ttag_o      (ttag),
      .ttag_cap_o  (ttag_cap)
  );

  acg_fe_blank u_blank (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .run_i      (run),
      .blank_en_i (stat.blank_en),
      .win_i      (stat.blank_win),
      .thr_host_i (dyn_host.thr),
      .ext_host_i (dyn_host.ext),
      .thr_snap_i (dyn_snap.thr),
      .ext_snap_i (dyn_snap.ext),
      .in_valid_i (in_valid),
      .in_side_i  (in_side),
      .in_lvl_i_i (in_lvl_i),
      .in_lvl_q_i (in_lvl_q),
      .blk_valid_o(blk_valid),
      .blk_side_o (blk_side),
      .blk_lvl_i_o(blk_lvl_i),
      .blk_lvl_q_o(blk_lvl_q),
      .blank_evt_o(blank_evt)
  );

  // ------------------------------------------------------------------------------------------
  // Notch cascade between blanking and the mixer, inside the MIX cycle: u_0 = 256 * x, notch
  // j maps u_j to u_{j+1} combinationally from its state registers.
  // ------------------------------------------------------------------------------------------
  acg_fe_nctl #(
      .CFG(CFG)
  ) u_nctl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_i        (run),
      .host_ncfg_i  (dyn_host.ncfg),
      .host_notch_i (dyn_host.notch),
      .snap_ncfg_i  (dyn_snap.ncfg),
      .snap_notch_i (dyn_snap.notch),
      .start_ready_o(start_ready),
      .apply_done_o (apply_done_notch),
      .blk_valid_i  (blk_valid),
      .blk_apply_i  (blk_side.apply),
      .blk_pos_o    (nt_pos),
      .cs_start_o   (cs_start),
      .cs_theta_o   (cs_theta),
      .cs_k_o       (cs_k),
      .eng_next_o   (eng_next),
      .cs_busy_i    (cs_busy),
      .d_valid_i    (d_valid),
      .d_i          (d_sign),
      .dec_trig_i   (dec_trig),
      .dec_num_i    (dec_num),
      .dec_bin_i    (dec_bin),
      .dec_ratio_i  (dec_ratio),
      .eng_o        (n_eng),
      .theta_o      (n_theta),
      .mode_o       (n_mode),
      .engc_o       (n_engc),
      .relc_o       (n_relc),
      .bin_o        (n_bin),
      .engage_evt_o (engage_evt),
      .release_evt_o(release_evt)
  );

  assign nt_u_i[0] = NF_W'(blk_lvl_i) <<< NF_FRAC;
  assign nt_u_q[0] = NF_W'(blk_lvl_q) <<< NF_FRAC;

  for (genvar j = 0; j < NN; j++) begin : g_notch
    acg_fe_notch u_notch (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .run_i     (run),
        .cs_start_i(cs_start[j]),
        .cs_theta_i(cs_theta[j]),
        .cs_k_i    (cs_k),
        .eng_next_i(eng_next[j]),
        .cs_busy_o (cs_busy[j]),
        .in_valid_i(blk_valid),
        .in_pos_i  (nt_pos),
        .in_u_i_i  (nt_u_i[j]),
        .in_u_q_i  (nt_u_q[j]),
        .out_u_i_o (nt_u_i[j+1]),
        .out_u_q_o (nt_u_q[j+1]),
        .out_sat_o (nt_sat[j]),
        .d_valid_o (d_valid[j]),
        .d_o       (d_sign[j])
    );
  end

  if (NN == 0) begin : g_no_notch
    assign nt_sat  = '0;
    assign cs_busy = '0;
    assign d_valid = '0;
    assign d_sign  = '0;
    // Nothing uses the notch requests or the block position without a notch.
    logic unused_notch_ctl;
    assign unused_notch_ctl = ^{cs_start, cs_theta, cs_k, eng_next, nt_pos};
  end

  // A sample saturated in at least one notch: one count per sample (the notches of the
  // cascade take the sample in the same cycle).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nsat_evt <= 1'b0;
    end else begin
      nsat_evt <= run & (|nt_sat);
    end
  end

  // The update completes when the new GAIN has been requantized and the notch block that
  // first uses the new notch values has started (either may come first).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_seen_q  <= 1'b0;
      notch_seen_q <= 1'b0;
    end else if (!run || apply_done) begin
      gain_seen_q  <= 1'b0;
      notch_seen_q <= 1'b0;
    end else begin
      if (apply_done_gain) gain_seen_q <= 1'b1;
      if (apply_done_notch) notch_seen_q <= 1'b1;
    end
  end

  assign apply_done = apply_busy & (apply_done_gain | gain_seen_q) &
      (apply_done_notch | notch_seen_q);

  acg_fe_mix u_mix (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .run_i      (run),
      .mix_en_i   (stat.mix_en),
      .freq_host_i(dyn_host.freq),
      .freq_snap_i(dyn_snap.freq),
      .blk_valid_i(blk_valid),
      .blk_side_i (blk_side),
      .blk_lvl_i_i(nt_u_i[NN]),
      .blk_lvl_q_i(nt_u_q[NN]),
      .mix_valid_o(mix_valid),
      .mix_side_o (mix_side),
      .mix_y_i_o  (mix_y_i),
      .mix_y_q_o  (mix_y_q)
  );

  acg_fe_fir #(
      .CFG(CFG)
  ) u_fir (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .run_i       (run),
      .decim_i     (stat.decim),
      .mix_valid_i (mix_valid),
      .mix_side_i  (mix_side),
      .mix_y_i_i   (mix_y_i),
      .mix_y_q_i   (mix_y_q),
      .hc_rd_en_i  (hc_rd_en),
      .hc_rd_row_i (hc_rd_row),
      .hc_rd_data_o(hc_rd_data),
      .hc_wr_en_i  (hc_wr_en),
      .hc_wr_row_i (hc_wr_row),
      .hc_wr_data_i(hc_wr_data),
      .fo_valid_o  (fo_valid),
      .fo_y_i_o    (fo_y_i),
      .fo_y_q_o    (fo_y_q),
      .fo_apply_o  (fo_apply)
  );

  acg_fe_requant #(
      .CFG(CFG)
  ) u_requant (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .run_i       (run),
      .gain_host_i (dyn_host.gain),
      .shift_host_i(dyn_host.shift),
      .gain_snap_i (dyn_snap.gain),
      .shift_snap_i(dyn_snap.shift),
      .fo_valid_i  (fo_valid),
      .fo_y_i_i    (fo_y_i),
      .fo_y_q_i    (fo_y_q),
      .fo_apply_i  (fo_apply),
      .rq_valid_o  (rq_valid),
      .rq_code_i_o (rq_code_i),
      .rq_code_q_o (rq_code_q),
      .sat_i_evt_o (sat_i_evt),
      .sat_q_evt_o (sat_q_evt),
      .apply_done_o(apply_done_gain)
  );

  acg_fe_pack u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .run_i      (run),
      .rq_valid_i (rq_valid),
      .rq_code_i_i(rq_code_i),
      .rq_code_q_i(rq_code_q),
      .ttag_i     (ttag),
      .ttag_use_o (ttag_use),
      .wr_valid_o (wr_valid),
      .wr_ready_i (wr_ready),
      .wr_data_o  (wr_data),
      .drop_evt_o (drop_evt),
      .word_evt_o (word_evt)
  );

  // ------------------------------------------------------------------------------------------
  // AGC histograms: input magnitude codes at IN, output codes at RQ2.
  // ------------------------------------------------------------------------------------------
  acg_fe_agc u_agc_in (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .run_i  (run),
      .win_i  (stat.agc_in_win),
      .valid_i(in_valid),
      .mag_i_i(in_mag_i),
      .mag_q_i(in_mag_q),
      .bins_o (hist_in),
      .wcnt_o (agc_in_cnt)
  );

  acg_fe_agc u_agc_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .run_i  (run),
      .win_i  (stat.agc_out_win),
      .valid_i(rq_valid),
      .mag_i_i(rq_code_i.mag),
      .mag_q_i(rq_code_q.mag),
      .bins_o (hist_out),
      .wcnt_o (agc_out_cnt)
  );

  acg_fe_jam #(
      .CFG(CFG)
  ) u_jam (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .run_i    (run),
      .en_i     (jam_en),
      .ratio_i  (jam_ratio),
      .tc_i     (jam_tc),
      .bins_i   (hist_out),
      .wcnt_i   (agc_out_cnt),
      .e_o      (jam_e),
      .ref_o    (jam_ref),
      .now_o    (jam_now),
      .jam_evt_o(jam_evt)
  );

  // ------------------------------------------------------------------------------------------
  // Spectrum monitor (blanked samples, before the notches) and detector
  // ------------------------------------------------------------------------------------------
  logic                               pw_valid;
  logic                   [MON_L-1:0] pw_k;
  logic                   [     28:0] pw_p;
  logic                               mon_int_start;
  logic                               res_wr;

  logic                               dump_rd_en;
  logic                   [MON_L-1:0] dump_rd_idx;
  logic                               dump_lock;
  logic                               pub;
  logic                               pub_stored;
  logic                               dwr_valid;
  logic                               dwr_ready;
  acg_pkg::acg_rec_beat_t             dwr_beat;

  acg_fe_mon #(
      .CFG(CFG)
  ) u_mon (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .run_i      (run),
      .en_i       (mon_en),
      .avg_i      (mon_avg),
      .int_i      (mon_int),
      .blk_valid_i(blk_valid),
      .blk_lvl_i_i(blk_lvl_i),
      .blk_lvl_q_i(blk_lvl_q),
      .int_start_o(mon_int_start),
      .pw_valid_o (pw_valid),
      .pw_k_o     (pw_k),
      .pw_p_o     (pw_p),
      .rd_en_i    (mon_rd_en | dump_rd_en),
      .rd_idx_i   (mon_rd_en ? mon_idx[MON_L-1:0] : dump_rd_idx),
      .rd_data_o  (mon_rd_data),
      .res_lock_i (dump_lock),
      .res_wr_o   (res_wr)
  );

  acg_fe_det #(
      .CFG(CFG)
  ) u_det (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_i        (run),
      .det_ratio_i  (det_ratio),
      .pw_valid_i   (pw_valid),
      .pw_k_i       (pw_k),
      .pw_p_i       (pw_p),
      .res_wr_i     (res_wr),
      .int_start_i  (mon_int_start),
      .dec_trig_o   (dec_trig),
      .dec_num_o    (dec_num),
      .dec_bin_o    (dec_bin),
      .dec_ratio_o  (dec_ratio),
      .mon_cnt_o    (mon_cnt),
      .mon_res_cnt_o(mon_res_cnt),
      .floor_o      (det_floor),
      .ndet_o       (det_ndet),
      .det_word_o   (det_word),
      .detect_evt_o (detect_evt),
      .pub_o        (pub),
      .pub_stored_o (pub_stored)
  );

  // ------------------------------------------------------------------------------------------
  // Spectrum dump: sequencer on the result RAM's read port (after host reads) and the
  // crossing FIFO of record beats into the core domain.
  // ------------------------------------------------------------------------------------------
  acg_fe_dump #(
      .CFG (CFG),
      .PORT(32'(BASE[OFF_W+1:OFF_W]))
  ) u_dump (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .run_i       (run),
      .cmd_dump_i  (cmd_dump),
      .busy_o      (dump_busy),
      .cnt_o       (dump_cnt),
      .pub_i       (pub),
      .pub_stored_i(pub_stored),
      .group_i     (mon_res_cnt),
      .floor_i     (det_floor),
      .host_rd_i   (mon_rd_en),
      .rd_en_o     (dump_rd_en),
      .rd_idx_o    (dump_rd_idx),
      .rd_data_i   (mon_rd_data),
      .lock_o      (dump_lock),
      .wr_valid_o  (dwr_valid),
      .wr_beat_o   (dwr_beat),
      .wr_ready_i  (dwr_ready)
  );

  if (MON_L < 10) begin : g_idx_unused
    // The bin index register is 10 bits wide; only L bits address the result RAM.
    logic unused_idx_msb;
    assign unused_idx_msb = ^mon_idx[9:MON_L];
  end

  acg_fifo_async #(
      .data_t(acg_pkg::acg_rec_beat_t),
      .DEPTH (FIFO_DEPTH)
  ) u_spec_fifo (
      .wr_clk_i  (clk_i),
      .wr_rst_ni (rst_ni),
      .wr_valid_i(dwr_valid),
      .wr_ready_o(dwr_ready),
      .wr_data_i (dwr_beat),
      .rd_clk_i  (core_clk_i),
      .rd_rst_ni (core_rst_ni),
      .rd_valid_o(spec_fifo_valid),
      .rd_ready_i(spec_fifo_ready),
      .rd_data_o (spec_fifo_beat)
  );

  // ------------------------------------------------------------------------------------------
  // Sample-to-core FIFO. The write side never waits: pack drops a word on a full FIFO.
  // ------------------------------------------------------------------------------------------
  acg_fifo_async #(
      .data_t(acg_pkg::acg_sword_t),
      .DEPTH (FIFO_DEPTH)
  ) u_fifo (
      .wr_clk_i  (clk_i),
      .wr_rst_ni (rst_ni),
      .wr_valid_i(wr_valid),
      .wr_ready_o(wr_ready),
      .wr_data_i (wr_data),
      .rd_clk_i  (core_clk_i),
      .rd_rst_ni (core_rst_ni),
      .rd_valid_o(word_fifo_valid),
      .rd_ready_i(word_fifo_ready),
      .rd_data_o (word_fifo_data)
  );

  // ------------------------------------------------------------------------------------------
  // Core-side output registers: word_o, spec_o and their valids come from flops, not from the
  // FIFOs' read multiplexers (whose select is the read pointer), so that the consumer's logic
  // starts a new core cycle. Each register takes the FIFO's oldest entry when it is empty or
  // its entry is taken in this cycle (one entry a cycle, no bubble); ready passes through to
  // the FIFO's read side. A word or beat reaches the output one core cycle after the FIFO
  // presents it.
  // ------------------------------------------------------------------------------------------
  assign word_fifo_ready = ~word_out_valid_q | word_ready_i;
  assign spec_fifo_ready = ~spec_out_valid_q | spec_ready_i;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      word_out_valid_q <= 1'b0;
      spec_out_valid_q <= 1'b0;
    end else begin
      if (word_fifo_ready) word_out_valid_q <= word_fifo_valid;
      if (spec_fifo_ready) spec_out_valid_q <= spec_fifo_valid;
    end
  end

  always_ff @(posedge core_clk_i) begin
    if (word_fifo_ready && word_fifo_valid) word_out_q <= word_fifo_data;
    if (spec_fifo_ready && spec_fifo_valid) spec_out_q <= spec_fifo_beat;
  end

  assign word_valid_o = word_out_valid_q;
  assign word_o       = word_out_q;
  assign spec_valid_o = spec_out_valid_q;
  assign spec_o       = spec_out_q;

  // The drop event leaves from a flop one sample cycle after the drop (CNT_DROP counts the
  // unregistered event in the cycle of the drop).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_evt_q <= 1'b0;
    end else begin
      drop_evt_q <= drop_evt;
    end
  end

  assign drop_evt_o = drop_evt_q;

  // The time tag capture and use flags serve the assertions only.
  logic unused_ttag_flags;
  assign unused_ttag_flags = ttag_cap ^ ttag_use;

  // Assertions
`ifndef SYNTHESIS
  // The sample buffer never back-pressures the conditioner.
  a_word_ready :
  assert property (@(posedge core_clk_i) disable iff (!core_rst_ni) word_valid_o |-> word_ready_i)
  else $error("acg_fe: word_ready_i low while a word is presented");

  // An output register holds its entry until it is taken.
  a_spec_out_held :
  assert property (@(posedge core_clk_i) disable iff (!core_rst_ni)
      (spec_valid_o && !spec_ready_i) |=> (spec_valid_o && $stable(
      spec_o
  )))
  else $error("acg_fe: spectrum beat changed before the merger took it");

  a_word_out_held :
  assert property (@(posedge core_clk_i) disable iff (!core_rst_ni)
      (word_valid_o && !word_ready_i) |=> (word_valid_o && $stable(
      word_o
  )))
  else $error("acg_fe: word changed before the sample buffer took it");

  // The time tag register holds one word's tag from its capture at IN until pack takes it.
  logic ttag_pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ttag_pend_q <= 1'b0;
    end else if (!run) begin
      ttag_pend_q <= 1'b0;
    end else if (ttag_cap || ttag_use) begin
      ttag_pend_q <= ttag_cap;
    end
  end

  a_ttag_no_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (run && ttag_cap) |-> !ttag_pend_q)
  else $error("acg_fe: time tag captured again before the previous word took it");

  a_ttag_used_after_capture :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (run && ttag_use) |-> ttag_pend_q)
  else $error("acg_fe: word started without a captured time tag");
`endif

endmodule
