// acg_trk: tracking-loop engine (Costas PLL, cross-dot FLL, normalized E - L DLL, FLL-assisted
//   carrier and carrier-aided code filters, aiding and override, NCO write-back, lock request).
// Function: acg_trk_in fetches each close message (configuration, loop state). The datapath
//   form follows CFG.dp_iter[DPI_TRK]: pipelined (clear), the issue stage starts one message at
//   most every TRK_II = 8 cycles into a fixed-latency pipeline that never stalls (acg_trk_disc,
//   acg_trk_filt, acg_trk_out); iterative (set), acg_trk_iter runs one micro-sequence per
//   message on shared units, one issue per ITER_P = 96 cycles at most. Records on ring 0.
//   Per-message fields are written at issue into slot RAMs (acg_trk_slots) and read back at
//   the fixed cycles of their users. The active profile of the next message is read one
//   cycle before its issue. The loop state RAM is read at fetch and written at the
//   write-back. A channel cannot be fetched again before its write-back (it is not scheduled
//   again until then), so the state read never precedes the previous state write (asserted).
// Latency (k = cycles after issue), pipelined: lock request k = 47, lock response 143, NCO
//   write-back and loop state write 150, record beats 150 .. 157; iterative: 71, 167, 187,
//   187 .. 194. Acceptance to issue: fetch (one cycle to allocate, the configuration read,
//   one cycle).
// Handshakes: close_* valid/ready per lane; cfg_rd_* valid/ready, beats valid only;
//   nco_wb_o, lock_req_o, rec_o valid only; lock_rsp_i valid only, exactly LOCK_LAT cycles
//   after each request (checked when LOCK_PRESENT); acg_pkg register port. busy_o (a flop):
//   a message in a close FIFO, in fetch or in flight up to its last record beat.
module acg_trk #(
    parameter acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    parameter type req_t = acg_pkg::acg_reg_req_t,
    parameter type rsp_t = acg_pkg::acg_reg_rsp_t,
    parameter type close_t = acg_pkg::acg_epoch_close_t,
    parameter type cfg_rd_req_t = acg_pkg::acg_cfg_rd_req_t,
    parameter type cfg_beat_t = acg_pkg::acg_ctx_beat_t,
    parameter type nco_wb_t = acg_pkg::acg_nco_wb_t,
    parameter type lock_req_t = acg_pkg::acg_lock_req_t,
    parameter type lock_rsp_t = acg_pkg::acg_lock_rsp_t,
    parameter type rec_beat_t = acg_pkg::acg_rec_beat_t,
    parameter logic [acg_pkg::REG_ADDR_W-1:0] BASE_ADDR = 20'h9_0000,
    // 1: the lock unit answers every request (checked); 0: tied off, responses read as 0
    parameter bit LOCK_PRESENT = 1'b1,
    localparam int unsigned NL = CFG.num_lanes,
    localparam int unsigned NCH = CFG.num_chan
) (
    // Clock and reset (core clock, gated by CG_EN.TRK)
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Epoch-close messages from the lanes
    input  logic        [ NL-1:0] close_valid_i,
    output logic        [ NL-1:0] close_ready_o,
    input  close_t      [ NL-1:0] close_i,
    // Configuration read (channel unit)
    output logic                  cfg_rd_valid_o,
    input  logic                  cfg_rd_ready_i,
    output cfg_rd_req_t           cfg_rd_o,
    input  cfg_beat_t             cfg_rd_beat_i,
    // NCO write-back (channel unit and scheduler)
    output nco_wb_t               nco_wb_o,
    // Lock unit
    output lock_req_t             lock_req_o,
    input  lock_rsp_t             lock_rsp_i,
    input  logic        [NCH-1:0] pess_lock_i,
    // Epoch records to DMA ring 0
    output rec_beat_t             rec_o,
    // Power control: the engine (and so the lock unit) has work in flight
    output logic                  busy_o,
    // Register port
    input  req_t                  reg_req_i,
    output rsp_t                  reg_rsp_o
);

  import acg_pkg::*;
  import acg_trk_pkg::*;

  localparam int unsigned NPROF = (NCH >= 64) ? 8 : 4;
  localparam int unsigned PIDX_W = $clog2(NPROF);
  localparam int unsigned CH_W = $clog2(NCH);
  localparam int unsigned NF = CFG.num_fingers;
  localparam int unsigned FSEL_W = 3;  // FSEL_P, FSEL_E, FSEL_L of acg_trk_cfg_t
  // The state RAM is padded in depth to a RAM macro when smaller (acg_trk_pkg::ram_words).
  localparam int unsigned STATE_WORDS = ram_words(NCH, STATE_W);
  localparam int unsigned STATE_AW = $clog2(STATE_WORDS);
  // Datapath form: iterative when the configuration sets its bit
  localparam bit ITER = CFG.dp_iter[DPI_TRK];

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_trk: invalid configuration");
  end

  // Fetch and issue
  logic                      [      31:0] cycle_q;
  logic                                   fetch_ready;
  acg_trk_fetch_t                         fetch;
  logic                      [       3:0] head_prof;
  logic                                   issue;
  logic                                   eng_busy;
  logic                                   st_rd_en_fetch;
  logic                      [  CH_W-1:0] st_rd_addr_fetch;
  logic                                   st_rd_req_reg;
  logic                                   st_rd_gnt_reg;
  logic                      [  CH_W-1:0] st_rd_addr_reg;
  logic                                   st_rd_en;
  logic                      [  CH_W-1:0] st_rd_addr;
  acg_trk_state_t                         st_rd_data;
  logic                                   st_wr_en;
  logic                      [  CH_W-1:0] st_wr_addr;
  acg_trk_state_t                         st_wr_data;
  logic                      [    NL-1:0] fifo_nempty;
  logic                      [    NL-1:0] accept;
  logic                                   stall;
  logic                                   in_busy;

  // Issue-stage values
  acg_pkg::acg_epoch_close_t              msg;
  acg_trk_cfg_t                           tcfg;
  acg_trk_state_t                         st;
  acg_trk_prof_t                          prof;
  acg_trk_bank_t                          coef;
  logic                                   bank;
  logic signed               [      31:0] aid;
  logic                                   prev_ok;
  logic                                   hold;
  logic                      [FSEL_W-1:0] fsel             [3];
  logic signed               [      31:0] acc_i            [3];
  logic signed               [      31:0] acc_q            [3];
  acg_trk_slot_filt_t                     slot_filt_wr;
  acg_trk_slot_code_t                     slot_code_wr;
  acg_trk_slot_out_t                      slot_out_wr;


  // Datapath outputs
  logic                                   lat_valid;
  logic                      [      31:0] lat;
  logic                                   rec_done;
  logic                                   unused_rsvd;

  // ------------------------------------------------------------------------------------------
  // Free-running cycle count (acceptance times and latency measurement)
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 32'd1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Input FIFOs, arbiter and fetch
  // ------------------------------------------------------------------------------------------
  acg_trk_in #(
      .CFG         (CFG),
      .close_t     (close_t),
      .cfg_rd_req_t(cfg_rd_req_t),
      .cfg_beat_t  (cfg_beat_t)
  ) u_in (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cycle_i       (cycle_q),
      .close_valid_i (close_valid_i),
      .close_ready_o (close_ready_o),
      .close_i       (close_i),
      .cfg_rd_valid_o(cfg_rd_valid_o),
      .cfg_rd_ready_i(cfg_rd_ready_i),
      .cfg_rd_o      (cfg_rd_o),
      .cfg_rd_beat_i (cfg_rd_beat_i),
      .st_rd_en_o    (st_rd_en_fetch),
      .st_rd_addr_o  (st_rd_addr_fetch),
      .st_rd_data_i  (st_rd_data),
      .fetch_ready_o (fetch_ready),
      .fetch_o       (fetch),
      .head_prof_o   (head_prof),
      .issue_i       (issue),
      .fifo_nempty_o (fifo_nempty),
      .accept_o      (accept),
      .stall_o       (stall),
      .busy_o        (in_busy)
  );

  // ------------------------------------------------------------------------------------------
  // Issue-stage values: FIRST start values, bank, profile, finger selects.
  // ------------------------------------------------------------------------------------------
  assign msg         = fetch.msg.close;
  assign tcfg        = fetch.cfg;
  assign aid         = tcfg.aid_en ? $signed(tcfg.aid_fw) : '0;
  assign hold        = msg.resume | msg.overrun;
  // Reserved configuration fields; PROFILE bits above log2(NPROF) (PROFILE mod NPROF).
  assign unused_rsvd = ^{tcfg.rsvd0, tcfg.rsvd1, head_prof[3:PIDX_W]};

  always_comb begin
    st = fetch.state;
    if (msg.first) begin
      st.a          = '0;
      st.v          = {sat32(34'($signed(msg.car_fw)) - 34'(aid)), 32'd0};
      st.ci         = '0;
      st.prev_valid = 1'b0;
    end
  end

  // E_F needs a valid previous prompt: not at FIRST, not for RESUME (first after an idle).
  // Without one the previous prompt is replaced by 0 (the state word may be unwritten).
  assign prev_ok = st.prev_valid & ~msg.resume;

  // BANK_MODE: 0 (and 1) automatic from the pessimistic lock, 2 bank 0, 3 bank 1. A FIRST
  // epoch has no previous epoch: automatic selection gives bank 0, because pess_lock_i still
  // shows the previous generation's lock until this message's lock request resets it.
  assign bank = tcfg.bank_mode[1] ? tcfg.bank_mode[0] : (pess_lock_i[CH_W'(msg.chan)] & ~msg.first);

  always_comb begin
    coef = prof.bank[bank];
    if (!prof.order3) begin
      coef[C_KP3].m = '0;
      coef[C_KF2].m = '0;
    end
  end

  // Finger selects: only the configuration's NF fingers are read (FSEL at or above NF, which
  // the channel unit's configuration check refuses, reads zero sums), so the close FIFOs and
  // fetch buffers keep no flops for the fingers above NF.
  always_comb begin
    fsel[0] = tcfg.fsel_p;
    fsel[1] = tcfg.fsel_e;
    fsel[2] = tcfg.fsel_l;
    for (int k = 0; k < 3; k++) begin
      acc_i[k] = '0;
      acc_q[k] = '0;
      for (int f = 0; f < NF; f++) begin
        if (fsel[k] == FSEL_W'(f)) begin
          acc_i[k] = msg.acc[f][0];
          acc_q[k] = msg.acc[f][1];
        end
      end
    end
  end

  // Slot words written at issue.
  always_comb begin
    slot_filt_wr.a            = st.a;
    slot_filt_wr.v            = st.v;
    slot_filt_wr.kp1          = coef[C_KP1];
    slot_filt_wr.kp2          = coef[C_KP2];
    slot_filt_wr.kp3          = coef[C_KP3];
    slot_filt_wr.kf1          = coef[C_KF1];
    slot_filt_wr.kf2          = coef[C_KF2];
    slot_filt_wr.pll_en       = tcfg.pll_en;
    slot_filt_wr.ovr_carr     = tcfg.ovr_carr;
    slot_filt_wr.hold         = hold;
    slot_filt_wr.aid          = aid;
    slot_filt_wr.aid_dfw      = tcfg.aid_dfw;
    slot_filt_wr.carr_fw_host = tcfg.carr_fw_host;
  end

  always_comb begin
    slot_code_wr.ci       = st.ci;
    slot_code_wr.kd1      = coef[C_KD1];
    slot_code_wr.kd2      = coef[C_KD2];
    slot_code_wr.ovr_code = tcfg.ovr_code;
    slot_code_wr.hold     = hold;
    slot_code_wr.no_corr  = hold;
    slot_code_wr.chan     = msg.chan;
    slot_code_wr.gen      = msg.gen;
    slot_code_wr.first    = msg.first;
    slot_code_wr.overrun  = hold;
    slot_code_wr.bs_en    = tcfg.bs_en;
    slot_code_wr.sc_en    = tcfg.sc_en;
    slot_code_wr.fl_en    = tcfg.fl_en;
    slot_code_wr.cn0_en   = tcfg.cn0_en;
    slot_code_wr.sym_en   = tcfg.sym_en;
    slot_code_wr.i_p      = acc_i[0];
    slot_code_wr.q_p      = acc_q[0];
    slot_code_wr.sec_len  = fetch.sec_len;
    slot_code_wr.sec_code = fetch.sec_code;
    slot_code_wr.sec_idx  = msg.tag_sec_idx;
    slot_code_wr.prof     = prof.lock;
  end

  always_comb begin
    slot_out_wr.ts             = fetch.msg.ts;
    slot_out_wr.chan           = msg.chan;
    slot_out_wr.gen            = msg.gen;
    slot_out_wr.band           = msg.band;
    slot_out_wr.epoch_cnt      = msg.epoch_cnt;
    slot_out_wr.tag_sidx       = msg.tag_sidx;
    slot_out_wr.tag_cp_idx     = msg.tag_cp_idx;
    slot_out_wr.tag_cp_frac    = msg.tag_cp_frac;
    slot_out_wr.tag_sec_idx    = msg.tag_sec_idx;
    slot_out_wr.tag_car_phase  = msg.tag_car_phase;
    slot_out_wr.car_fw         = msg.car_fw;
    slot_out_wr.code_step      = msg.code_step;
    slot_out_wr.first          = msg.first;
    slot_out_wr.resume         = msg.resume;
    slot_out_wr.overrun        = msg.overrun;
    slot_out_wr.cfg_err        = msg.cfg_err;
    slot_out_wr.sat            = |msg.sat[NF-1:0];
    slot_out_wr.bank           = bank;
    slot_out_wr.ovr_carr       = tcfg.ovr_carr;
    slot_out_wr.ovr_code       = tcfg.ovr_code;
    slot_out_wr.aid            = aid;
    slot_out_wr.if_fw          = tcfg.if_fw;
    slot_out_wr.car_aid        = tcfg.car_aid;
    slot_out_wr.code_step_nom  = tcfg.code_step_nom;
    slot_out_wr.code_step_host = tcfg.code_step_host;
    slot_out_wr.carr_fw_host   = tcfg.carr_fw_host;
  end

  // ------------------------------------------------------------------------------------------
  // Loop state RAM: the fetch has the read port first; the register readback takes free
  // cycles. Written at the write-back (k = 150 pipelined, 187 iterative). A readback of the
  // channel whose state is written in the same cycle is not granted (the RAM returns no
  // defined word for a read of the address it writes); the register block retries it in the
  // next cycle and reads the new word.
  // ------------------------------------------------------------------------------------------
  assign st_rd_gnt_reg = !st_rd_en_fetch && !(st_wr_en && (st_wr_addr == st_rd_addr_reg));
  assign st_rd_en      = st_rd_en_fetch || (st_rd_req_reg && st_rd_gnt_reg);
  assign st_rd_addr    = st_rd_en_fetch ? st_rd_addr_fetch : st_rd_addr_reg;

  acg_ram_1r1w #(
      .WORDS(STATE_WORDS),
      .WIDTH(STATE_W)
  ) u_state (
      .clk_i    (clk_i),
      .wr_en_i  (st_wr_en),
      .wr_addr_i(STATE_AW'(st_wr_addr)),
      .wr_data_i(st_wr_data),
      .rd_en_i  (st_rd_en),
      .rd_addr_i(STATE_AW'(st_rd_addr)),
      .rd_data_o(st_rd_data)
  );

  // ------------------------------------------------------------------------------------------
  // Datapath: pipelined form (CFG.dp_iter[DPI_TRK] clear) or iterative form (set)
  // ------------------------------------------------------------------------------------------
  if (!ITER) begin : g_pipe
    logic               [     2:0] gap_q;
    logic               [K_LAST:1] stg_q;
    acg_trk_slot_filt_t            slot_filt_rd;
    acg_trk_slot_code_t            slot_code_rd;
    acg_trk_slot_out_t             slot_out_rd;
    acg_trk_slot_acc_t             slot_acc_rd;
    acg_trk_slot_cf_t              slot_cf_rd;
    acg_trk_slot_cd_t              slot_cd_rd;
    logic                          slot_free;
    logic signed        [    15:0] e_p;
    logic signed        [    15:0] e_f;
    logic                          fll_valid;
    logic                          d_valid;
    logic signed        [    16:0] d;
    logic signed        [    16:0] d_loop;
    logic                          cf_wr;
    acg_trk_slot_cf_t              cf_wr_data;
    logic                          cd_wr;
    acg_trk_slot_cd_t              cd_wr_data;

    assign eng_busy = |stg_q;

    // ------------------------------------------------------------------------------------------
    // Issue: a complete fetch, at least TRK_II cycles after the previous issue, with a free
    // slot. From here the pipeline has fixed latency; stg_q[k] is high k cycles after an issue.
    // ------------------------------------------------------------------------------------------
    assign issue    = fetch_ready && (gap_q == '0) && slot_free;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        gap_q <= '0;
        stg_q <= '0;
      end else begin
        gap_q <= issue ? 3'(TRK_II - 1) : ((gap_q != '0) ? gap_q - 3'd1 : gap_q);
        stg_q <= {stg_q[K_LAST-1:1], issue};
      end
    end

    // ------------------------------------------------------------------------------------------
    // Slot RAMs: per-message fields from issue to their fixed read cycles
    // ------------------------------------------------------------------------------------------
    acg_trk_slots #(
        .CFG(CFG)
    ) u_slots (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .issue_i    (issue),
        .slot_free_o(slot_free),
        .filt_i     (slot_filt_wr),
        .code_i     (slot_code_wr),
        .out_i      (slot_out_wr),
        .acc_i      (msg.acc[NF-1:0]),
        .cf_wr_i    (cf_wr),
        .cf_i       (cf_wr_data),
        .cd_wr_i    (cd_wr),
        .cd_i       (cd_wr_data),
        .filt_rd_i  (stg_q[K_FILT_RD]),
        .code_rd_i  (stg_q[K_CODE_RD]),
        .out_rd_i   (stg_q[K_OUT_RD]),
        .acc_rd_i   (stg_q[K_ACC_RD]),
        .filt_o     (slot_filt_rd),
        .code_o     (slot_code_rd),
        .out_o      (slot_out_rd),
        .acc_o      (slot_acc_rd),
        .cf_o       (slot_cf_rd),
        .cd_o       (slot_cd_rd)
    );

    // ------------------------------------------------------------------------------------------
    // Discriminators, filters, output
    // ------------------------------------------------------------------------------------------
    acg_trk_disc u_disc (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .valid_i    (issue),
        .i_p_i      (acc_i[0]),
        .q_p_i      (acc_q[0]),
        .i_e_i      (acc_i[1]),
        .q_e_i      (acc_q[1]),
        .i_l_i      (acc_i[2]),
        .q_l_i      (acc_q[2]),
        .prev_i_i   (prev_ok ? st.prev_i : '0),
        .prev_q_i   (prev_ok ? st.prev_q : '0),
        .fll_valid_i(tcfg.fll_en & prev_ok),
        .fll_fold_i (tcfg.fll_fold),
        .dll_en_i   (tcfg.dll_en),
        .e_p_o      (e_p),
        .e_f_o      (e_f),
        .fll_valid_o(fll_valid),
        .d_valid_o  (d_valid),
        .d_o        (d),
        .d_loop_o   (d_loop)
    );

    acg_trk_filt #(
        .lock_req_t(lock_req_t)
    ) u_filt (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .cf_start_i (stg_q[K_FILT]),
        .filt_i     (slot_filt_rd),
        .e_p_i      (e_p),
        .e_f_i      (e_f),
        .fll_valid_i(fll_valid),
        .cf_wr_o    (cf_wr),
        .cf_o       (cf_wr_data),
        .cd_start_i (stg_q[K_D]),
        .d_i        (d),
        .d_loop_i   (d_loop),
        .code_i     (slot_code_rd),
        .cd_wr_o    (cd_wr),
        .cd_o       (cd_wr_data),
        .lock_req_o (lock_req_o)
    );

    acg_trk_out #(
        .CFG         (CFG),
        .LOCK_PRESENT(LOCK_PRESENT),
        .lock_rsp_t  (lock_rsp_t),
        .nco_wb_t    (nco_wb_t),
        .rec_beat_t  (rec_beat_t)
    ) u_out (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .cycle_i     (cycle_q),
        .join_i      (stg_q[K_JOIN]),
        .out_i       (slot_out_rd),
        .cf_i        (slot_cf_rd),
        .cd_i        (slot_cd_rd),
        .acc_i       (slot_acc_rd),
        .lock_rsp_i  (lock_rsp_i),
        .nco_wb_o    (nco_wb_o),
        .st_wr_en_o  (st_wr_en),
        .st_wr_addr_o(st_wr_addr),
        .st_wr_data_o(st_wr_data),
        .rec_o       (rec_o),
        .lat_valid_o (lat_valid),
        .lat_o       (lat),
        .rec_done_o  (rec_done)
    );


    // Assertions
`ifndef SYNTHESIS
    a_issue_spacing :
    assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> (stg_q[TRK_II-1:1] == '0))
    else $error("acg_trk: issues closer than the initiation interval");

    a_d_schedule :
    assert property (@(posedge clk_i) disable iff (!rst_ni) d_valid == stg_q[K_D])
    else $error("acg_trk: divider output off the schedule");

    a_cf_schedule :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cf_wr == stg_q[K_CF_WR])
    else $error("acg_trk: carrier filter result off the schedule");

    a_cd_schedule :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cd_wr == stg_q[K_CD_WR])
    else $error("acg_trk: code filter result off the schedule");

    a_lock_req_schedule :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lock_req_o.valid == stg_q[K_LOCK_REQ])
    else $error("acg_trk: lock request off the schedule");

    a_wb_schedule :
    assert property (@(posedge clk_i) disable iff (!rst_ni) nco_wb_o.valid == stg_q[K_WB])
    else $error("acg_trk: write-back off the schedule");

`endif
  end else begin : g_iter
    acg_trk_disc_word_t disc_wr;

    // Discriminator inputs (the iterative form registers them at issue)
    always_comb begin
      disc_wr.i_p       = acc_i[0];
      disc_wr.q_p       = acc_q[0];
      disc_wr.i_e       = acc_i[1];
      disc_wr.q_e       = acc_q[1];
      disc_wr.i_l       = acc_i[2];
      disc_wr.q_l       = acc_q[2];
      disc_wr.prev_i    = prev_ok ? st.prev_i : '0;
      disc_wr.prev_q    = prev_ok ? st.prev_q : '0;
      disc_wr.fll_valid = tcfg.fll_en & prev_ok;
      disc_wr.fll_fold  = tcfg.fll_fold;
      disc_wr.dll_en    = tcfg.dll_en;
    end

    acg_trk_iter #(
        .CFG         (CFG),
        .LOCK_PRESENT(LOCK_PRESENT),
        .lock_req_t  (lock_req_t),
        .lock_rsp_t  (lock_rsp_t),
        .nco_wb_t    (nco_wb_t),
        .rec_beat_t  (rec_beat_t)
    ) u_iter (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .cycle_i      (cycle_q),
        .fetch_ready_i(fetch_ready),
        .issue_o      (issue),
        .filt_i       (slot_filt_wr),
        .code_i       (slot_code_wr),
        .out_i        (slot_out_wr),
        .acc_i        (msg.acc[NF-1:0]),
        .disc_i       (disc_wr),
        .lock_req_o   (lock_req_o),
        .lock_rsp_i   (lock_rsp_i),
        .nco_wb_o     (nco_wb_o),
        .st_wr_en_o   (st_wr_en),
        .st_wr_addr_o (st_wr_addr),
        .st_wr_data_o (st_wr_data),
        .rec_o        (rec_o),
        .lat_valid_o  (lat_valid),
        .lat_o        (lat),
        .rec_done_o   (rec_done),
        .busy_o       (eng_busy)
    );
  end

  // ------------------------------------------------------------------------------------------
  // Registers and profiles
  // ------------------------------------------------------------------------------------------
  acg_trk_regs #(
      .CFG      (CFG),
      .req_t    (req_t),
      .rsp_t    (rsp_t),
      .BASE_ADDR(BASE_ADDR),
      .NPROF    (NPROF),
      .INFO_II  (ITER ? ITER_P : TRK_II),
      .INFO_WB  (ITER ? IK_WB : K_WB)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .reg_req_i    (reg_req_i),
      .reg_rsp_o    (reg_rsp_o),
      .prof_sel_i   (PIDX_W'(head_prof)),
      .prof_o       (prof),
      .st_rd_req_o  (st_rd_req_reg),
      .st_rd_addr_o (st_rd_addr_reg),
      .st_rd_gnt_i  (st_rd_gnt_reg),
      .st_rd_data_i (st_rd_data),
      .busy_i       (in_busy | eng_busy),
      .fifo_nempty_i(fifo_nempty),
      .accept_i     (accept),
      .stall_i      (stall),
      .issue_i      (issue),
      .lat_valid_i  (lat_valid),
      .lat_i        (lat),
      .rec_done_i   (rec_done)
  );

  // Power control: work in flight (close FIFOs, fetch, pipeline up to the last record beat)
  logic busy_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= in_busy || eng_busy || (|fifo_nempty);
    end
  end

  assign busy_o = busy_q;

  // Assertions
`ifndef SYNTHESIS
  // Channels between their fetch (state read) and their write-back (state write).
  logic [NCH-1:0] in_flight_q;
  logic [    3:0] rec_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      for (int c = 0; c < NCH; c++) begin
        if (st_rd_en_fetch && (st_rd_addr_fetch == CH_W'(c))) begin
          in_flight_q[c] <= 1'b1;
        end else if (nco_wb_o.valid && (CH_W'(nco_wb_o.chan) == CH_W'(c))) begin
          in_flight_q[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_beat_q <= '0;
    end else if (rec_o.valid) begin
      rec_beat_q <= rec_o.last ? 4'd0 : rec_beat_q + 4'd1;
    end
  end

  a_state_hazard :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      st_rd_en_fetch |-> !in_flight_q[st_rd_addr_fetch])
  else $error("acg_trk: channel fetched again before its write-back");

  a_state_rd_wr_same :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (st_rd_en && st_wr_en) |-> (st_rd_addr != st_wr_addr))
  else $error("acg_trk: loop state read of the channel written in the same cycle");

  // The profile read in the cycle before an issue is the issued message's profile.
  logic [PIDX_W-1:0] prof_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prof_sel_q <= '0;
    end else begin
      prof_sel_q <= PIDX_W'(head_prof);
    end
  end

  a_prof_sel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue |-> (prof_sel_q == PIDX_W'(tcfg.profile)))
  else $error("acg_trk: profile read before the issue is not the message's profile");

  a_record_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_o.valid |-> (rec_o.last == (rec_beat_q == 4'(REC_BEATS - 1))))
  else $error("acg_trk: record without last on beat 7");

  // Record beat 0 comes with the write-back (both forms).
  a_record_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rec_o.valid && (rec_beat_q == '0)) |-> nco_wb_o.valid)
  else $error("acg_trk: record beat 0 off the write-back");

  a_record_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rec_beat_q != '0) |-> rec_o.valid)
  else $error("acg_trk: gap inside a record");

  // Time tags never decrease per channel within a generation (a FIRST message starts anew):
  // a record's tag is above the previous one, except that an OVERRUN record of an epoch that
  // took no sample (an OVERRUN grant, or an overrun word first at an epoch start) repeats it.
  logic [acg_pkg::SIDX_W-1:0] last_tag_q [NCH];
  logic [            NCH-1:0] tag_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_seen_q <= '0;
    end else if (issue) begin
      tag_seen_q[CH_W'(msg.chan)] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      last_tag_q[CH_W'(msg.chan)] <= msg.tag_sidx;
    end
  end

  a_tag_monotonic :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (issue && !msg.first && tag_seen_q[CH_W'(msg.chan)]) |->
      ((msg.tag_sidx > last_tag_q[CH_W'(msg.chan)]) ||
       (msg.overrun && (msg.tag_sidx == last_tag_q[CH_W'(msg.chan)]))))
  else $error("acg_trk: time tag of a channel decreasing, or repeated by a record not OVERRUN");

  // Cover points
  logic [NCH-1:0] last_bank_q;

  always_ff @(posedge clk_i) begin
    if (issue) begin
      last_bank_q[CH_W'(msg.chan)] <= bank;
    end
  end

  cp_first_epoch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue && msg.first);

  cp_fll_prev_invalid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue && tcfg.fll_en && !prev_ok);

  cp_costas_q_axis :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      issue && (acc_i[0] == '0) && (acc_q[0] != '0));

  cp_bank_switch :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      issue && !msg.first && tag_seen_q[CH_W'(msg.chan)] &&
      (last_bank_q[CH_W'(msg.chan)] != bank));

  cp_first_pess_lock :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      issue && msg.first && !tcfg.bank_mode[1] && pess_lock_i[CH_W'(msg.chan)]);

  cp_overrun_tag_repeated :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      issue && msg.overrun && !msg.first && tag_seen_q[CH_W'(msg.chan)] &&
      (msg.tag_sidx == last_tag_q[CH_W'(msg.chan)]));

  cp_order2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue && !prof.order3);

  cp_order3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue && prof.order3);

  cp_override_carr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue && tcfg.ovr_carr);

  cp_override_code :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue && tcfg.ovr_code);

  cp_aid_fw :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue && (aid != '0));

  cp_aid_dfw :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue && (tcfg.aid_dfw != '0));
`endif

endmodule
