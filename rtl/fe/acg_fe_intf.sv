// acg_fe_intf: narrowband interference detection and mitigation of one front-end port
//   (sample clock).
// Function: the interference registers (acg_fe_iregs, behind acg_fe_regs' decode), the notch
//   cascade between blanking and the mixer (acg_fe_notch x CFG.fe_notches, control
//   acg_fe_nctl), the spectrum monitor on the blanked samples (acg_fe_mon) and its detector
//   (acg_fe_det), the spectrum dump sequencer (acg_fe_dump), the jamming indicator on the
//   output histogram (acg_fe_jam) and the port's interference event from their causes.
// Latency: the cascade is combinational from the notch state registers (out_u_*_o in the
//   cycle of blk_valid_i, inside the MIX cycle); monitor, detector and dump as their modules.
// Handshakes: register sub-port as acg_fe_iregs (one access per wr_go); the dump's record
//   beats valid/ready (dwr_*; the crossing FIFO in acg_fe); samples valid only.
module acg_fe_intf #(
    parameter  acg_pkg::acg_cfg_t CFG   = acg_pkg::ACG_CFG_MAIN,
    parameter  int unsigned       PORT  = 0,
    localparam int unsigned       MON_L = $clog2(CFG.fe_mon_points)
) (
    // Clock, reset and enable (sample domain)
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                run_i,
    // Register sub-port (acg_fe_regs decode) and the values acg_fe_regs reads back
    input  logic                      [  acg_fe_pkg::OFF_W-1:0] sub_off_i,
    input  logic                      [acg_pkg::REG_DATA_W-1:0] sub_wr_val_i,
    input  logic                      [acg_pkg::REG_DATA_W-1:0] sub_w1c_i,
    input  logic                                                sub_wr_go_i,
    input  logic                                                cmd_clr_i,
    input  logic                                                cmd_dump_i,
    output logic                                                sub_hit_o,
    output logic                                                sub_ro_o,
    output logic                      [acg_pkg::REG_DATA_W-1:0] sub_rd_val_o,
    output logic                                                sub_wr_err_o,
    output acg_fe_pkg::fe_ncfg_t                                ncfg_o,
    output acg_fe_pkg::fe_nhost_arr_t                           notch_o,
    output logic                                                start_ready_o,
    // Host reads of the monitor's result RAM (acg_fe_regs)
    input  logic                                                mon_rd_en_i,
    output logic                      [                   28:0] mon_rd_data_o,
    // Notch registers: host values and the snapshot taken at an update
    input  acg_fe_pkg::fe_ncfg_t                                host_ncfg_i,
    input  acg_fe_pkg::fe_nhost_arr_t                           host_notch_i,
    input  acg_fe_pkg::fe_ncfg_t                                snap_ncfg_i,
    input  acg_fe_pkg::fe_nhost_arr_t                           snap_notch_i,
    output logic                                                notch_done_o,   // update done
    // Blanked samples in, cascade output to the mixer
    input  logic                                                blk_valid_i,
    input  logic                                                blk_apply_i,
    input  logic signed               [  acg_fe_pkg::LVL_W-1:0] blk_lvl_i_i,
    input  logic signed               [  acg_fe_pkg::LVL_W-1:0] blk_lvl_q_i,
    output logic signed               [   acg_fe_pkg::NF_W-1:0] out_u_i_o,
    output logic signed               [   acg_fe_pkg::NF_W-1:0] out_u_q_o,
    // Output histogram (jamming indicator)
    input  acg_fe_pkg::fe_bins_t                                hist_out_i,
    input  logic                      [  acg_fe_pkg::CNT_W-1:0] agc_out_cnt_i,
    // Spectrum-dump record beats (to the crossing FIFO)
    output logic                                                dwr_valid_o,
    output acg_pkg::acg_rec_beat_t                              dwr_beat_o,
    input  logic                                                dwr_ready_i,
    // Interference event
    output logic                                                intf_evt_o
);

  import acg_fe_pkg::*;

  localparam int unsigned NN = CFG.fe_notches;
  localparam int unsigned NM = (NN > 0) ? NN : 1;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_fe_intf: invalid configuration");
  end
  if ((NN > NOTCH_MAX) || (CFG.fe_mon_points < 16) || (CFG.fe_mon_points > 1024))
  begin : g_intf_check
    $error("acg_fe_intf: at most four notches, 16 .. 1024 monitor points");
  end
  if (PORT >= acg_pkg::MAX_PORTS) begin : g_port_check
    $error("acg_fe_intf: PORT beyond the largest number of RF ports");
  end

  // ------------------------------------------------------------------------------------------
  // Signals
  // ------------------------------------------------------------------------------------------
  // Notch cascade: stage j input at index j, the cascade output at index NN
  logic        [     NBLK_W-1:0]              nt_pos;
  logic signed [           NN:0][   NF_W-1:0] nt_u_i;
  logic signed [           NN:0][   NF_W-1:0] nt_u_q;
  logic        [         NM-1:0]              nt_sat;
  logic        [         NM-1:0]              cs_start;
  logic        [         NM-1:0][PHASE_W-1:0] cs_theta;
  logic        [       NK_W-1:0]              cs_k;
  logic        [         NM-1:0]              eng_next;
  logic        [         NM-1:0]              cs_busy;
  logic        [         NM-1:0]              d_valid;
  logic        [         NM-1:0][        1:0] d_sign;
  logic        [         NM-1:0]              n_eng;
  logic        [         NM-1:0][PHASE_W-1:0] n_theta;
  logic        [         NM-1:0][        1:0] n_mode;
  logic        [         NM-1:0][  NHC_W-1:0] n_engc;
  logic        [         NM-1:0][  NHC_W-1:0] n_relc;
  logic        [         NM-1:0][        9:0] n_bin;
  logic                                       engage_evt;
  logic                                       release_evt;
  logic                                       nsat_evt;
  // Interference registers
  logic                                       mon_en;
  logic        [            2:0]              mon_avg;
  logic        [  MON_INT_W-1:0]              mon_int;
  logic        [    RATIO_W-1:0]              det_ratio;
  logic                                       jam_en;
  logic        [JAM_RATIO_W-1:0]              jam_ratio;
  logic        [   JAM_TC_W-1:0]              jam_tc;
  logic        [            9:0]              mon_idx;
  logic        [     INTF_W-1:0]              cause_evt;
  // Monitor and detector results
  logic                                       dec_trig;
  logic        [            2:0]              dec_num;
  logic        [            3:0][        9:0] dec_bin;
  logic        [            3:0][RATIO_W-1:0] dec_ratio;
  logic        [      CNT_W-1:0]              mon_cnt;
  logic        [      CNT_W-1:0]              mon_res_cnt;
  logic        [           28:0]              det_floor;
  logic        [            2:0]              det_ndet;
  logic        [            3:0][       31:0] det_word;
  logic                                       detect_evt;
  // Jamming indicator and dump
  logic        [    JAM_E_W-1:0]              jam_e;
  logic        [    JAM_E_W-1:0]              jam_ref;
  logic                                       jam_now;
  logic                                       jam_evt;
  logic                                       dump_busy;
  logic        [      CNT_W-1:0]              dump_cnt;

  // ------------------------------------------------------------------------------------------
  // Interference registers
  // ------------------------------------------------------------------------------------------
  acg_fe_iregs #(
      .CFG(CFG)
  ) u_iregs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .off_i        (sub_off_i),
      .wr_val_i     (sub_wr_val_i),
      .w1c_i        (sub_w1c_i),
      .en_i         (run_i),
      .wr_go_i      (sub_wr_go_i),
      .cmd_clr_i    (cmd_clr_i),
      .hit_o        (sub_hit_o),
      .ro_o         (sub_ro_o),
      .rd_val_o     (sub_rd_val_o),
      .wr_err_o     (sub_wr_err_o),
      .ncfg_o       (ncfg_o),
      .notch_o      (notch_o),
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
  // Notch cascade between blanking and the mixer, inside the MIX cycle: u_0 = 256 * x, notch
  // j maps u_j to u_{j+1} combinationally from its state registers.
  // ------------------------------------------------------------------------------------------
  acg_fe_nctl #(
      .CFG(CFG)
  ) u_nctl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_i        (run_i),
      .host_ncfg_i  (host_ncfg_i),
      .host_notch_i (host_notch_i),
      .snap_ncfg_i  (snap_ncfg_i),
      .snap_notch_i (snap_notch_i),
      .start_ready_o(start_ready_o),
      .apply_done_o (notch_done_o),
      .blk_valid_i  (blk_valid_i),
      .blk_apply_i  (blk_apply_i),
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

  assign nt_u_i[0] = NF_W'(blk_lvl_i_i) <<< NF_FRAC;
  assign nt_u_q[0] = NF_W'(blk_lvl_q_i) <<< NF_FRAC;

  for (genvar j = 0; j < NN; j++) begin : g_notch
    acg_fe_notch u_notch (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .run_i     (run_i),
        .cs_start_i(cs_start[j]),
        .cs_theta_i(cs_theta[j]),
        .cs_k_i    (cs_k),
        .eng_next_i(eng_next[j]),
        .cs_busy_o (cs_busy[j]),
        .in_valid_i(blk_valid_i),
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
      nsat_evt <= run_i & (|nt_sat);
    end
  end

  assign out_u_i_o = nt_u_i[NN];
  assign out_u_q_o = nt_u_q[NN];

  // ------------------------------------------------------------------------------------------
  // Jamming indicator on the output histogram
  // ------------------------------------------------------------------------------------------
  acg_fe_jam #(
      .CFG(CFG)
  ) u_jam (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .run_i    (run_i),
      .en_i     (jam_en),
      .ratio_i  (jam_ratio),
      .tc_i     (jam_tc),
      .bins_i   (hist_out_i),
      .wcnt_i   (agc_out_cnt_i),
      .e_o      (jam_e),
      .ref_o    (jam_ref),
      .now_o    (jam_now),
      .jam_evt_o(jam_evt)
  );

  // ------------------------------------------------------------------------------------------
  // Spectrum monitor (blanked samples, before the notches) and detector
  // ------------------------------------------------------------------------------------------
  logic             pw_valid;
  logic [MON_L-1:0] pw_k;
  logic [     28:0] pw_p;
  logic             mon_int_start;
  logic             res_wr;

  logic             dump_rd_en;
  logic [MON_L-1:0] dump_rd_idx;
  logic             dump_lock;
  logic             pub;
  logic             pub_stored;

  acg_fe_mon #(
      .CFG(CFG)
  ) u_mon (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .run_i      (run_i),
      .en_i       (mon_en),
      .avg_i      (mon_avg),
      .int_i      (mon_int),
      .blk_valid_i(blk_valid_i),
      .blk_lvl_i_i(blk_lvl_i_i),
      .blk_lvl_q_i(blk_lvl_q_i),
      .int_start_o(mon_int_start),
      .pw_valid_o (pw_valid),
      .pw_k_o     (pw_k),
      .pw_p_o     (pw_p),
      .rd_en_i    (mon_rd_en_i | dump_rd_en),
      .rd_idx_i   (mon_rd_en_i ? mon_idx[MON_L-1:0] : dump_rd_idx),
      .rd_data_o  (mon_rd_data_o),
      .res_lock_i (dump_lock),
      .res_wr_o   (res_wr)
  );

  acg_fe_det #(
      .CFG(CFG)
  ) u_det (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_i        (run_i),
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
  // Spectrum dump: sequencer on the result RAM's read port (after host reads); its record
  // beats go to the crossing FIFO into the core domain.
  // ------------------------------------------------------------------------------------------
  acg_fe_dump #(
      .CFG (CFG),
      .PORT(PORT)
  ) u_dump (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .run_i       (run_i),
      .cmd_dump_i  (cmd_dump_i),
      .busy_o      (dump_busy),
      .cnt_o       (dump_cnt),
      .pub_i       (pub),
      .pub_stored_i(pub_stored),
      .group_i     (mon_res_cnt),
      .floor_i     (det_floor),
      .host_rd_i   (mon_rd_en_i),
      .rd_en_o     (dump_rd_en),
      .rd_idx_o    (dump_rd_idx),
      .rd_data_i   (mon_rd_data_o),
      .lock_o      (dump_lock),
      .wr_valid_o  (dwr_valid_o),
      .wr_beat_o   (dwr_beat_o),
      .wr_ready_i  (dwr_ready_i)
  );

  if (MON_L < 10) begin : g_idx_unused
    // The bin index register is 10 bits wide; only L bits address the result RAM.
    logic unused_idx_msb;
    assign unused_idx_msb = ^mon_idx[9:MON_L];
  end

  // Assertions
`ifndef SYNTHESIS
  // The monitor's result RAM has one read port: the dump reads only in cycles without a host
  // read.
  a_mon_rd_one_user :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(mon_rd_en_i && dump_rd_en))
  else $error("acg_fe_intf: host and dump read the monitor result RAM in one cycle");
`endif

endmodule
