// acg_fe: front-end conditioner of one RF port.
// Function: unpack (acg_fe_unpack), pulse blanking (acg_fe_blank), interference detection and
//   mitigation with the notch cascade, spectrum monitor, dump and jamming indicator
//   (acg_fe_intf), IF translation (acg_fe_mix), polyphase decimating FIR (acg_fe_fir),
//   requantization (acg_fe_requant), input and output AGC histograms (acg_fe_agc), packing of
//   eight samples with time tag (acg_fe_pack) and the crossing into the core domain
//   (acg_fe_cdc: sample-to-core asynchronous FIFO, output registers); registers in
//   acg_fe_regs (the interference registers in acg_fe_intf).
// Latency: from the edge that accepts the sample completing a word to the FIFO write edge,
//   10 sample cycles (the notch cascade shares the MIX cycle); then 3 to 4 core cycles to
//   word_valid_o (the core-side outputs are registered).
// Handshakes: the RF port has valid only (never back-pressured). The core side is
//   valid/ready, and the sample buffer keeps word_ready_i high (asserted in acg_fe_cdc); a
//   word that finds the FIFO full is dropped, counted and signalled on drop_evt_o (one sample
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
  logic                                             run;
  fe_stat_t                                         stat;
  fe_dyn_t                                          dyn_host;
  fe_dyn_t                                          dyn_snap;
  logic                                             apply_req;
  logic                                             apply_take;
  logic                                             apply_busy;
  logic                                             apply_done;
  logic                   [              IDX_W-1:0] apply_idx;
  // IN
  logic                                             in_valid;
  fe_side_t                                         in_side;
  logic signed            [              LVL_W-1:0] in_lvl_i;
  logic signed            [              LVL_W-1:0] in_lvl_q;
  logic                   [              MAG_W-1:0] in_mag_i;
  logic                   [              MAG_W-1:0] in_mag_q;
  logic                   [    acg_pkg::TIME_W-1:0] ttag;
  logic                                             ttag_cap;
  logic                                             ttag_use;
  // BLK
  logic                                             blk_valid;
  fe_side_t                                         blk_side;
  logic signed            [              LVL_W-1:0] blk_lvl_i;
  logic signed            [              LVL_W-1:0] blk_lvl_q;
  logic                                             blank_evt;
  // Update completion (GAIN and notch values)
  logic                                             apply_done_notch;
  logic                                             apply_done_gain;
  logic                                             gain_seen_q;
  logic                                             notch_seen_q;
  // Interference detection and mitigation: cascade output, dump beats, register sub-port
  logic                                             start_ready;
  logic signed            [               NF_W-1:0] nt_out_i;
  logic signed            [               NF_W-1:0] nt_out_q;
  logic                                             dwr_valid;
  logic                                             dwr_ready;
  acg_pkg::acg_rec_beat_t                           dwr_beat;
  logic                   [              OFF_W-1:0] sub_off;
  logic                   [acg_pkg::REG_DATA_W-1:0] sub_wr_val;
  logic                   [acg_pkg::REG_DATA_W-1:0] sub_w1c;
  logic                                             sub_wr_go;
  logic                                             sub_hit;
  logic                                             sub_ro;
  logic                   [acg_pkg::REG_DATA_W-1:0] sub_rd_val;
  logic                                             sub_wr_err;
  logic                                             cmd_clr;
  logic                                             cmd_dump;
  fe_ncfg_t                                         ncfg_host;
  fe_nhost_arr_t                                    notch_host;
  logic                                             mon_rd_en;
  logic                   [                   28:0] mon_rd_data;
  // MIX
  logic                                             mix_valid;
  fe_side_t                                         mix_side;
  logic signed            [              MIX_W-1:0] mix_y_i;
  logic signed            [              MIX_W-1:0] mix_y_q;
  // FIR
  logic                                             hc_rd_en;
  logic                   [              ROW_W-1:0] hc_rd_row;
  logic                   [             CROW_W-1:0] hc_rd_data;
  logic                                             hc_wr_en;
  logic                   [              ROW_W-1:0] hc_wr_row;
  logic                   [             CROW_W-1:0] hc_wr_data;
  logic                                             fo_valid;
  logic signed            [              ACC_W-1:0] fo_y_i;
  logic signed            [              ACC_W-1:0] fo_y_q;
  logic                                             fo_apply;
  // Requantized outputs
  logic                                             rq_valid;
  acg_pkg::acg_smp_code_t                           rq_code_i;
  acg_pkg::acg_smp_code_t                           rq_code_q;
  logic                                             sat_i_evt;
  logic                                             sat_q_evt;
  // Histograms
  fe_bins_t                                         hist_in;
  fe_bins_t                                         hist_out;
  logic                   [              CNT_W-1:0] agc_in_cnt;
  logic                   [              CNT_W-1:0] agc_out_cnt;
  // FIFO write side
  logic                                             wr_valid;
  logic                                             wr_ready;
  acg_pkg::acg_sword_t                              wr_data;
  logic                                             word_evt;
  logic                                             drop_evt;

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
  // Interference detection and mitigation: notch cascade between blanking and the mixer
  // (inside the MIX cycle), spectrum monitor, detector, dump, jamming indicator, registers.
  // ------------------------------------------------------------------------------------------
  acg_fe_intf #(
      .CFG (CFG),
      .PORT(32'(BASE[OFF_W+1:OFF_W]))
  ) u_intf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_i        (run),
      .sub_off_i    (sub_off),
      .sub_wr_val_i (sub_wr_val),
      .sub_w1c_i    (sub_w1c),
      .sub_wr_go_i  (sub_wr_go),
      .cmd_clr_i    (cmd_clr),
      .cmd_dump_i   (cmd_dump),
      .sub_hit_o    (sub_hit),
      .sub_ro_o     (sub_ro),
      .sub_rd_val_o (sub_rd_val),
      .sub_wr_err_o (sub_wr_err),
      .ncfg_o       (ncfg_host),
      .notch_o      (notch_host),
      .start_ready_o(start_ready),
      .mon_rd_en_i  (mon_rd_en),
      .mon_rd_data_o(mon_rd_data),
      .host_ncfg_i  (dyn_host.ncfg),
      .host_notch_i (dyn_host.notch),
      .snap_ncfg_i  (dyn_snap.ncfg),
      .snap_notch_i (dyn_snap.notch),
      .notch_done_o (apply_done_notch),
      .blk_valid_i  (blk_valid),
      .blk_apply_i  (blk_side.apply),
      .blk_lvl_i_i  (blk_lvl_i),
      .blk_lvl_q_i  (blk_lvl_q),
      .out_u_i_o    (nt_out_i),
      .out_u_q_o    (nt_out_q),
      .hist_out_i   (hist_out),
      .agc_out_cnt_i(agc_out_cnt),
      .dwr_valid_o  (dwr_valid),
      .dwr_beat_o   (dwr_beat),
      .dwr_ready_i  (dwr_ready),
      .intf_evt_o   (intf_evt_o)
  );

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
      .blk_lvl_i_i(nt_out_i),
      .blk_lvl_q_i(nt_out_q),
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

  // ------------------------------------------------------------------------------------------
  // Crossing into the core domain: word and dump-beat FIFOs, core-side output registers
  // ------------------------------------------------------------------------------------------
  acg_fe_cdc #(
      .CFG(CFG)
  ) u_cdc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_valid_i  (wr_valid),
      .wr_ready_o  (wr_ready),
      .wr_data_i   (wr_data),
      .drop_evt_i  (drop_evt),
      .drop_evt_o  (drop_evt_o),
      .dwr_valid_i (dwr_valid),
      .dwr_ready_o (dwr_ready),
      .dwr_beat_i  (dwr_beat),
      .core_clk_i  (core_clk_i),
      .core_rst_ni (core_rst_ni),
      .word_valid_o(word_valid_o),
      .word_o      (word_o),
      .word_ready_i(word_ready_i),
      .spec_valid_o(spec_valid_o),
      .spec_o      (spec_o),
      .spec_ready_i(spec_ready_i)
  );

  // The time tag capture and use flags serve the assertions only.
  logic unused_ttag_flags;
  assign unused_ttag_flags = ttag_cap ^ ttag_use;

  // Assertions
`ifndef SYNTHESIS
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
