// acg_sched: channel scheduler (core clock).
// Function: per channel a scheduling state (OFF, READY, ACTIVE, WB_WAIT, STOPPING, STOPPED),
//   generation, band and continuation flag in flops; read pointer START, epoch start and
//   EPS (BEST = epoch start + EPS) in RAM banks (acg_sched_store) read by the eligibility
//   refresh sweep (acg_sched_elig); earliest-deadline-first comparator tree
//   (acg_sched_tree), per-lane next-grant registers deciding one slot ahead
//   (acg_sched_issue), registers and counters (acg_sched_regs). A channel behind the overrun
//   limit gets an OVERRUN slot and is stopped at its slot end, flagged in OVR_MASK and raises
//   overrun_evt_o (IRQB_CHAN_OVERRUN). A NORMAL grant has cont = 1 when the channel's START
//   is its last slot end's next_sidx, 0 for its first slot after a START or PROP event.
//   Park (power control): while park_i is high only channels in the middle of an epoch (OPEN)
//   are granted; parked_o (a flop) says every channel is at its boundary with nothing open.
//   A lane whose lane_en_i bit is 0 (clock gated by CG_EN) is given no new grant.
// Latency: chan_ev_i, done_i and nco_wb_i are registered on entry and act one cycle later;
//   idle_o follows two cycles after an event. From the eligibility registers to a grant:
//   tree latency log2(NCH) + 1 plus one issue cycle (main 9, smallest 5 cycles); refresh
//   adds up to NCH / E + 3 cycles (E channels refreshed a cycle: main 4, smallest 1).
// Handshakes: grant_valid_o / grant_ready_i per lane (payload held until taken); done_i,
//   chan_ev_i, nco_wb_i valid only; register port as acg_pkg.
module acg_sched #(
    parameter  acg_pkg::acg_cfg_t                           CFG       = acg_pkg::ACG_CFG_MAIN,
    parameter  type                                         req_t     = acg_pkg::acg_reg_req_t,
    parameter  type                                         rsp_t     = acg_pkg::acg_reg_rsp_t,
    parameter  logic              [acg_pkg::REG_ADDR_W-1:0] BASE_ADDR = 20'h6_0000,
    parameter  type                                         wstat_t   = acg_pkg::acg_sbuf_wstat_t,
    parameter  type                                         ev_t      = acg_pkg::acg_chan_ev_t,
    parameter  type                                         grant_t   = acg_pkg::acg_slot_grant_t,
    parameter  type                                         done_t    = acg_pkg::acg_slot_done_t,
    parameter  type                                         nco_wb_t  = acg_pkg::acg_nco_wb_t,
    localparam int unsigned                                 NCH       = CFG.num_chan,
    localparam int unsigned                                 NL        = CFG.num_lanes,
    localparam int unsigned                                 NP        = CFG.num_ports
) (
    // Clock and reset
    input  logic              clk_i,
    input  logic              rst_ni,
    // Writer status of each band (every cycle)
    input  wstat_t  [ NP-1:0] wstat_i,
    // Channel events (channel unit)
    input  ev_t               chan_ev_i,
    // Slot grants and slot ends (lanes)
    output logic    [ NL-1:0] grant_valid_o,
    input  logic    [ NL-1:0] grant_ready_i,
    output grant_t  [ NL-1:0] grant_o,
    input  done_t   [ NL-1:0] done_i,
    // Loop engine write-back (the channel may run again)
    input  nco_wb_t           nco_wb_i,
    // Lane enables (core-domain copy of the CG_EN lane bits): a lane with 0 gets no grant
    input  logic    [ NL-1:0] lane_en_i,
    // Lane status for the counters
    input  logic    [ NL-1:0] lane_busy_i,
    input  logic    [ NL-1:0] lane_word_i,
    // To the channel unit: no slot open or reserved, no write-back outstanding
    output logic    [NCH-1:0] idle_o,
    // Interrupt event IRQB_CHAN_OVERRUN
    output logic              overrun_evt_o,
    // Power control: park every channel at its epoch boundary
    input  logic              park_i,
    output logic              parked_o,
    // Register port
    input  req_t              reg_req_i,
    output rsp_t              reg_rsp_o
);

  import acg_pkg::*;

  localparam int unsigned IDXW = (NCH > 1) ? $clog2(NCH) : 1;
  localparam int unsigned LW = (NL > 1) ? $clog2(NL) : 1;
  localparam int unsigned TREE_LAT = $clog2(NCH) + 1;
  localparam int unsigned LIMW = SBUF_LEN_W;
  // Channels refreshed a cycle: a refresh round of 32 cycles from 32 channels up (main: 4
  // channels a cycle), every channel once in NCH cycles below (smallest: one a cycle).
  localparam int unsigned E = (NCH >= 32) ? NCH / 32 : 1;
  localparam int unsigned NG = NCH / E;  // refresh groups
  localparam int unsigned GRPW = (NG > 1) ? $clog2(NG) : 1;
  // Refresh rounds of at most this many groups keep the storage in flops (acg_sched_store_ff).
  localparam int unsigned STORE_FF_GROUPS = 8;
  // Deadline key: the deadline in units of 2^KEY_SHIFT sample-clock cycles, modulo 2^KEY_W
  // (scheduler chapter, Deadline key).
  localparam int unsigned KEY_W = 16;
  localparam int unsigned KEY_SHIFT = 8;

  typedef enum logic [2:0] {
    SST_OFF      = 3'd0,
    SST_READY    = 3'd1,
    SST_ACTIVE   = 3'd2,
    SST_WB_WAIT  = 3'd3,
    SST_STOPPING = 3'd4,
    SST_STOPPED  = 3'd5
  } sched_st_e;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_sched: invalid configuration");
  end
  if (NCH < 2) begin : g_nch_check
    $error("acg_sched: at least two channels");
  end

  // Entry registers
  ev_t                                      ev_q;
  done_t     [       NL-1:0]                done_q;
  logic                                     wb_vld_q;
  logic      [CHAN_ID_W-1:0]                wb_chan_q;
  logic      [    GEN_W-1:0]                wb_gen_q;
  // Per-channel registers (flags; START, epoch start and EPS are in acg_sched_store)
  sched_st_e [      NCH-1:0]                st_q;
  logic      [      NCH-1:0][    GEN_W-1:0] gen_q;
  logic      [      NCH-1:0][PORT_ID_W-1:0] band_q;
  logic      [      NCH-1:0]                slot_open_q;
  logic      [      NCH-1:0]                wb_pend_q;
  logic      [      NCH-1:0]                open_q;  // in the middle of an epoch
  logic      [      NCH-1:0]                cont_q;  // START is the last slot end's next_sidx
  // Next state
  sched_st_e [      NCH-1:0]                st_d;
  logic      [      NCH-1:0][    GEN_W-1:0] gen_d;
  logic      [      NCH-1:0][PORT_ID_W-1:0] band_d;
  logic      [      NCH-1:0]                slot_open_d;
  logic      [      NCH-1:0]                wb_pend_d;
  logic      [      NCH-1:0]                open_d;
  logic      [      NCH-1:0]                cont_d;
  logic      [      NCH-1:0]                mod;
  logic      [      NCH-1:0]                ovr_stop;
  // Store updates
  logic      [      NCH-1:0][       NL-1:0] done_hit;
  logic      [      NCH-1:0]                ev_start_hit;
  logic      [      NCH-1:0]                ev_eps_hit;
  logic      [       NL-1:0]                done_wr;
  logic      [       NL-1:0][     IDXW-1:0] done_chan;
  logic      [       NL-1:0]                done_close;
  logic      [       NL-1:0][   SIDX_W-1:0] done_sidx;
  logic      [      NCH-1:0]                wr_late;
  logic      [      NCH-1:0]                init;
  // Store reads
  logic      [     GRPW-1:0]                sw_grp;
  logic      [        E-1:0][   SIDX_W-1:0] sw_start;
  logic      [        E-1:0][   SIDX_W-1:0] sw_estart;
  logic      [        E-1:0][  EPSMP_W-1:0] sw_eps;
  logic      [        E-1:0]                gs_wr;
  logic      [     GRPW-1:0]                gs_wr_grp;
  logic      [        E-1:0][   SIDX_W-1:0] gs_wr_start;
  logic      [        E-1:0][   SIDX_W-1:0] gs_wr_best;
  logic      [        E-1:0][     LIMW-1:0] gs_wr_lim;
  logic                                     iss_rd;
  logic      [     IDXW-1:0]                iss_chan;
  logic                                     regs_rd;
  logic      [     IDXW-1:0]                regs_chan;
  logic                                     regs_ack;
  logic                                     iss_block;
  logic      [   SIDX_W-1:0]                gs_start;
  logic      [   SIDX_W-1:0]                gs_best;
  logic      [     LIMW-1:0]                gs_lim;
  // Refresh, tree and issue
  logic      [      NCH-1:0]                ready;
  logic      [      NCH-1:0]                elig;
  logic      [      NCH-1:0]                ovr;
  logic      [      NCH-1:0][    KEY_W-1:0] key;
  logic                                     tree_valid;
  logic                                     tree_ovr;
  logic      [     IDXW-1:0]                tree_idx;
  logic                                     dec_valid;
  logic      [     IDXW-1:0]                dec_chan;
  logic                                     dec_ovr;
  logic      [       LW-1:0]                dec_lane;
  // Settings
  logic      [         15:0]                slot_min;
  logic      [         15:0]                slot_max;
  logic      [         15:0]                ovr_margin;
  logic      [          3:0]                bnd_margin;
  logic      [       NP-1:0][          5:0] decim;
  logic      [       NP-1:0][         31:0] t0;
  logic      [      NCH-1:0][          2:0] st_bits;
  // Park
  logic      [      NCH-1:0]                park_hold;
  logic      [      NCH-1:0]                unparked;
  logic                                     parked_q;

  // ------------------------------------------------------------------------------------------
  // Entry registers: events act one cycle after they arrive.
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q      <= '0;
      done_q    <= '0;
      wb_vld_q  <= 1'b0;
      wb_chan_q <= '0;
      wb_gen_q  <= '0;
    end else begin
      ev_q      <= chan_ev_i;
      done_q    <= done_i;
      wb_vld_q  <= nco_wb_i.valid;
      wb_chan_q <= nco_wb_i.chan;
      wb_gen_q  <= nco_wb_i.gen;
    end
  end

  // The NCO words and actions are for the channel unit; the scheduler needs only the event.
  logic unused_wb_words;
  assign unused_wb_words = ^{nco_wb_i.car_fw, nco_wb_i.code_step, nco_wb_i.phase_flip,
                             nco_wb_i.sec_reset, nco_wb_i.no_update};

  // ------------------------------------------------------------------------------------------
  // Per-channel next state. Order inside a cycle: slot end, write-back, grant decision,
  // channel event; a STOPPING channel with nothing outstanding becomes OFF.
  // ------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NCH; c++) begin : g_chan
    logic [NL-1:0] hit_done;
    logic          hit_wb;
    logic          hit_dec;
    logic          hit_ev;

    always_comb begin
      for (int unsigned l = 0; l < NL; l++) begin
        hit_done[l] = done_q[l].valid && (32'(done_q[l].chan) == c) &&
            (done_q[l].gen == gen_q[c]) && slot_open_q[c];
      end
      hit_wb  = wb_vld_q && (32'(wb_chan_q) == c) && (wb_gen_q == gen_q[c]) && wb_pend_q[c];
      hit_dec = dec_valid && (32'(dec_chan) == c);
      hit_ev  = ev_q.valid && (32'(ev_q.chan) == c);
    end

    always_comb begin
      st_d[c]         = st_q[c];
      gen_d[c]        = gen_q[c];
      band_d[c]       = band_q[c];
      slot_open_d[c]  = slot_open_q[c];
      wb_pend_d[c]    = wb_pend_q[c];
      open_d[c]       = open_q[c];
      cont_d[c]       = cont_q[c];
      ovr_stop[c]     = 1'b0;
      ev_start_hit[c] = 1'b0;
      ev_eps_hit[c]   = 1'b0;
      // Slot end
      for (int unsigned l = 0; l < NL; l++) begin
        if (hit_done[l]) begin
          slot_open_d[c] = 1'b0;
          open_d[c]      = !done_q[l].overrun && !done_q[l].closed;
          // START becomes next_sidx: the channel's next slot continues this one's read.
          cont_d[c]      = 1'b1;
          if (done_q[l].overrun) begin
            ovr_stop[c]  = 1'b1;
            wb_pend_d[c] = 1'b1;
            if (st_q[c] == SST_ACTIVE) begin
              st_d[c] = SST_STOPPED;
            end
          end else if (done_q[l].closed) begin
            wb_pend_d[c] = 1'b1;
            if (st_q[c] == SST_ACTIVE) begin
              st_d[c] = SST_WB_WAIT;
            end
          end else if (st_q[c] == SST_ACTIVE) begin
            st_d[c] = SST_READY;
          end
        end
      end
      // Loop engine write-back
      if (hit_wb) begin
        wb_pend_d[c] = 1'b0;
        if (st_d[c] == SST_WB_WAIT) begin
          st_d[c] = SST_READY;
        end
      end
      // Grant decision (the issue stage checked READY in this cycle)
      if (hit_dec) begin
        st_d[c]        = SST_ACTIVE;
        slot_open_d[c] = 1'b1;
      end
      // Channel events
      if (hit_ev) begin
        case (ev_q.kind)
          CHEV_START: begin
            st_d[c]         = SST_READY;
            gen_d[c]        = ev_q.gen;
            band_d[c]       = ev_q.band;
            ev_start_hit[c] = 1'b1;
            ev_eps_hit[c]   = 1'b1;
            slot_open_d[c]  = 1'b0;
            wb_pend_d[c]    = 1'b0;
            open_d[c]       = 1'b0;
            cont_d[c]       = 1'b0;
          end
          CHEV_STOP: begin
            if ((st_d[c] == SST_ACTIVE) || (st_d[c] == SST_WB_WAIT) ||
                (st_d[c] == SST_STOPPING)) begin
              st_d[c] = SST_STOPPING;
            end else begin
              st_d[c] = SST_OFF;
            end
          end
          CHEV_EPS: begin
            if ((ev_q.gen == gen_q[c]) && (st_d[c] != SST_OFF) && (st_d[c] != SST_STOPPED)) begin
              band_d[c]     = ev_q.band;
              ev_eps_hit[c] = 1'b1;
            end
          end
          CHEV_PROP: begin
            // Propagation across an idle gap: the channel continues from the new START. The
            // samples of the gap are skipped, so the next slot is no continuation of a read.
            if ((ev_q.gen == gen_q[c]) && (st_d[c] != SST_OFF) && (st_d[c] != SST_STOPPED)) begin
              ev_start_hit[c] = 1'b1;
              ev_eps_hit[c]   = 1'b1;
              open_d[c]       = 1'b0;
              cont_d[c]       = 1'b0;
            end
          end
          default: ;
        endcase
      end
      if ((st_d[c] == SST_STOPPING) && !slot_open_d[c] && !wb_pend_d[c]) begin
        st_d[c] = SST_OFF;
      end
    end

    assign mod[c] = (|hit_done) || hit_wb || hit_dec || hit_ev || wr_late[c];
    assign done_hit[c] = hit_done;
    assign ready[c] = (st_q[c] == SST_READY);
    assign idle_o[c] = (st_q[c] == SST_OFF) || (st_q[c] == SST_READY) || (st_q[c] == SST_STOPPED);
    assign st_bits[c] = st_q[c];
    // Park: a channel at its boundary is held; one in the middle of an epoch (or with a slot,
    // a write-back or a stop outstanding) keeps the scheduler from being parked.
    assign park_hold[c] = park_i && !open_q[c];
    assign unparked[c]  = (st_q[c] == SST_WB_WAIT) || (st_q[c] == SST_STOPPING) ||
        slot_open_q[c] || (open_q[c] && ((st_q[c] == SST_READY) || (st_q[c] == SST_ACTIVE)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        st_q[c]        <= SST_OFF;
        gen_q[c]       <= '0;
        band_q[c]      <= '0;
        slot_open_q[c] <= 1'b0;
        wb_pend_q[c]   <= 1'b0;
        open_q[c]      <= 1'b0;
        cont_q[c]      <= 1'b0;
      end else begin
        st_q[c]        <= st_d[c];
        gen_q[c]       <= gen_d[c];
        band_q[c]      <= band_d[c];
        slot_open_q[c] <= slot_open_d[c];
        wb_pend_q[c]   <= wb_pend_d[c];
        open_q[c]      <= open_d[c];
        cont_q[c]      <= cont_d[c];
      end
    end

  end

  // ------------------------------------------------------------------------------------------
  // Store updates: the applied slot end of each lane (one channel at most) and the applied
  // event (one channel at most), in the cycle the per-channel state changes.
  // ------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned l = 0; l < NL; l++) begin
      done_wr[l] = 1'b0;
      for (int unsigned c = 0; c < NCH; c++) begin
        done_wr[l] = done_wr[l] || done_hit[c][l];
      end
      done_chan[l]  = IDXW'(done_q[l].chan);
      done_close[l] = done_q[l].closed && !done_q[l].overrun;
      done_sidx[l]  = done_q[l].next_sidx;
    end
  end

  // RAM banks when a bank has more than STORE_FF_GROUPS words; one-copy flops otherwise.
  if (NG > STORE_FF_GROUPS) begin : g_store_ram
    acg_sched_store #(
        .CFG(CFG),
        .E  (E)
    ) u_store (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .done_wr_i    (done_wr),
        .done_chan_i  (done_chan),
        .done_close_i (done_close),
        .done_sidx_i  (done_sidx),
        .ev_wr_start_i(|ev_start_hit),
        .ev_wr_eps_i  (|ev_eps_hit),
        .ev_chan_i    (IDXW'(ev_q.chan)),
        .ev_start_i   (ev_q.start),
        .ev_eps_i     (ev_q.epoch_samples),
        .wr_late_o    (wr_late),
        .init_o       (init),
        .sw_grp_i     (sw_grp),
        .sw_start_o   (sw_start),
        .sw_estart_o  (sw_estart),
        .sw_eps_o     (sw_eps),
        .gs_wr_i      (gs_wr),
        .gs_wr_grp_i  (gs_wr_grp),
        .gs_wr_start_i(gs_wr_start),
        .gs_wr_best_i (gs_wr_best),
        .gs_wr_lim_i  (gs_wr_lim),
        .iss_rd_i     (iss_rd),
        .iss_chan_i   (iss_chan),
        .regs_rd_i    (regs_rd),
        .regs_chan_i  (regs_chan),
        .regs_ack_o   (regs_ack),
        .iss_block_o  (iss_block),
        .gs_start_o   (gs_start),
        .gs_best_o    (gs_best),
        .gs_lim_o     (gs_lim)
    );
  end else begin : g_store_ff
    acg_sched_store_ff #(
        .CFG(CFG),
        .E  (E)
    ) u_store (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .done_wr_i    (done_wr),
        .done_chan_i  (done_chan),
        .done_close_i (done_close),
        .done_sidx_i  (done_sidx),
        .ev_wr_start_i(|ev_start_hit),
        .ev_wr_eps_i  (|ev_eps_hit),
        .ev_chan_i    (IDXW'(ev_q.chan)),
        .ev_start_i   (ev_q.start),
        .ev_eps_i     (ev_q.epoch_samples),
        .wr_late_o    (wr_late),
        .init_o       (init),
        .sw_grp_i     (sw_grp),
        .sw_start_o   (sw_start),
        .sw_estart_o  (sw_estart),
        .sw_eps_o     (sw_eps),
        .gs_wr_i      (gs_wr),
        .gs_wr_grp_i  (gs_wr_grp),
        .gs_wr_start_i(gs_wr_start),
        .gs_wr_best_i (gs_wr_best),
        .gs_wr_lim_i  (gs_wr_lim),
        .iss_rd_i     (iss_rd),
        .iss_chan_i   (iss_chan),
        .regs_rd_i    (regs_rd),
        .regs_chan_i  (regs_chan),
        .regs_ack_o   (regs_ack),
        .iss_block_o  (iss_block),
        .gs_start_o   (gs_start),
        .gs_best_o    (gs_best),
        .gs_lim_o     (gs_lim)
    );
  end

  // ------------------------------------------------------------------------------------------
  // Eligibility refresh, comparator tree, issue
  // ------------------------------------------------------------------------------------------
  acg_sched_elig #(
      .CFG      (CFG),
      .E        (E),
      .wstat_t  (wstat_t),
      .KEY_W    (KEY_W),
      .KEY_SHIFT(KEY_SHIFT)
  ) u_elig (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wstat_i     (wstat_i),
      .ready_i     (ready),
      .band_i      (band_q),
      .mod_i       (mod),
      .sw_grp_o    (sw_grp),
      .sw_start_i  (sw_start),
      .sw_estart_i (sw_estart),
      .sw_eps_i    (sw_eps),
      .slot_min_i  (slot_min),
      .ovr_margin_i(ovr_margin),
      .bnd_margin_i(bnd_margin),
      .decim_i     (decim),
      .t0_i        (t0),
      .elig_o      (elig),
      .ovr_o       (ovr),
      .key_o       (key),
      .gs_wr_o     (gs_wr),
      .gs_grp_o    (gs_wr_grp),
      .gs_start_o  (gs_wr_start),
      .gs_best_o   (gs_wr_best),
      .gs_lim_o    (gs_wr_lim)
  );

  // Channels held by the park take no part in the selection, so that an earlier held
  // channel never hides a channel that must finish its epoch; the issue stage checks the
  // hold again for results that are older than a change of park_i.
  acg_sched_tree #(
      .NCH(NCH),
      .KW (KEY_W)
  ) u_tree (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i((elig | ovr) & ~park_hold),
      .ovr_i  (ovr),
      .key_i  (key),
      .valid_o(tree_valid),
      .ovr_o  (tree_ovr),
      .idx_o  (tree_idx)
  );

  acg_sched_issue #(
      .CFG    (CFG),
      .grant_t(grant_t)
  ) u_issue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tree_valid_i (tree_valid),
      .tree_ovr_i   (tree_ovr),
      .tree_idx_i   (tree_idx),
      .ready_i      (ready),
      .elig_i       (elig),
      .ovr_i        (ovr),
      .gen_i        (gen_q),
      .band_i       (band_q),
      .cont_i       (cont_q),
      .gs_rd_o      (iss_rd),
      .gs_chan_o    (iss_chan),
      .gs_start_i   (gs_start),
      .gs_lim_i     (gs_lim),
      .slot_max_i   (slot_max),
      .hold_i       (park_hold),
      .lane_en_i    (lane_en_i),
      .dec_block_i  (iss_block),
      .dec_valid_o  (dec_valid),
      .dec_chan_o   (dec_chan),
      .dec_ovr_o    (dec_ovr),
      .dec_lane_o   (dec_lane),
      .grant_valid_o(grant_valid_o),
      .grant_ready_i(grant_ready_i),
      .grant_o      (grant_o)
  );

  // Registered: the OR over the channels is one cycle old, which is safe because with park_i
  // high a parked scheduler decides nothing (every channel is held) until park_i falls.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q <= 1'b0;
    end else begin
      parked_q <= (grant_valid_o == '0) && !dec_valid && (unparked == '0);
    end
  end

  assign parked_o = parked_q;

  // ------------------------------------------------------------------------------------------
  // Registers and counters
  // ------------------------------------------------------------------------------------------
  acg_sched_regs #(
      .CFG         (CFG),
      .req_t       (req_t),
      .rsp_t       (rsp_t),
      .BASE_ADDR   (BASE_ADDR),
      .TREE_LAT    (TREE_LAT + 1),
      .REFRESH_LOG2($clog2(E))
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reg_req_i      (reg_req_i),
      .reg_rsp_o      (reg_rsp_o),
      .slot_min_o     (slot_min),
      .slot_max_o     (slot_max),
      .ovr_margin_o   (ovr_margin),
      .bnd_margin_o   (bnd_margin),
      .decim_o        (decim),
      .t0_o           (t0),
      .grant_evt_i    (dec_valid),
      .ovr_grant_evt_i(dec_valid && dec_ovr),
      .ovr_stop_i     (ovr_stop),
      .lane_busy_i    (lane_busy_i),
      .lane_word_i    (lane_word_i),
      .st_i           (st_bits),
      .gen_i          (gen_q),
      .band_i         (band_q),
      .elig_i         (elig),
      .ovr_i          (ovr),
      .init_i         (init),
      .gs_rd_o        (regs_rd),
      .gs_chan_o      (regs_chan),
      .gs_ack_i       (regs_ack),
      .gs_start_i     (gs_start),
      .gs_best_i      (gs_best),
      .overrun_evt_o  (overrun_evt_o)
  );

  // Assertions
`ifndef SYNTHESIS
  // A channel in ACTIVE has exactly one open slot; slots are open only in ACTIVE or
  // STOPPING.
  for (genvar c = 0; c < NCH; c++) begin : g_chan_chk
    a_active_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (st_q[c] == SST_ACTIVE) |-> slot_open_q[c])
    else $error("acg_sched: ACTIVE channel without an open slot");

    a_slot_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_open_q[c] |-> ((st_q[c] == SST_ACTIVE) || (st_q[c] == SST_STOPPING)))
    else $error("acg_sched: open slot of a channel not ACTIVE or STOPPING");

    a_wb_wait_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (st_q[c] == SST_WB_WAIT) |-> wb_pend_q[c])
    else $error("acg_sched: WB_WAIT without an outstanding write-back");

    a_st_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni) st_q[c] <= SST_STOPPED)
    else $error("acg_sched: illegal state");
  end

  // A slot end or write-back for a channel not expecting it is of a stale generation.
  for (genvar l = 0; l < NL; l++) begin : g_done_chk
    a_done_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (done_q[l].valid && (done_q[l].gen == gen_q[IDXW'(done_q[l].chan)])) |->
        slot_open_q[IDXW'(done_q[l].chan)])
    else $error("acg_sched: slot end of the current generation without an open slot");

    // The granted channel stays ACTIVE (or STOPPING) while its grant waits for the lane.
    a_grant_held_active :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_valid_o[l] |-> slot_open_q[IDXW'(grant_o[l].chan)])
    else $error("acg_sched: grant of a channel without an open slot");
  end

  // Continuation: checker copies of each channel's last START write (slot end or event) and
  // of whether it was granted since its last START or PROP event.
  logic [NCH-1:0][SIDX_W-1:0] chk_start_q;
  logic [NCH-1:0]             chk_granted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_start_q   <= '0;
      chk_granted_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NCH; c++) begin
        for (int unsigned l = 0; l < NL; l++) begin
          if (done_hit[c][l]) begin
            chk_start_q[c] <= done_q[l].next_sidx;
          end
        end
        if (dec_valid && (32'(dec_chan) == c)) begin
          chk_granted_q[c] <= 1'b1;
        end
        if (ev_start_hit[c]) begin
          chk_start_q[c]   <= ev_q.start;
          chk_granted_q[c] <= 1'b0;
        end
      end
    end
  end

  // A NORMAL slot continues the channel's read exactly when it is not the first slot since
  // the channel's START or PROP event; it starts at the channel's last START write.
  a_cont_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dec_valid && !dec_ovr) |-> (cont_q[dec_chan] == chk_granted_q[dec_chan]))
  else $error("acg_sched: continuation flag differs from the channel's slot history");

  for (genvar l = 0; l < NL; l++) begin : g_start_chk
    a_grant_start :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (grant_valid_o[l] && (grant_o[l].kind == SLOT_NORMAL)) |->
        (grant_o[l].start == chk_start_q[IDXW'(grant_o[l].chan)]))
    else $error("acg_sched: grant start is not the channel's last slot end or event start");
  end

  a_dec_one_hot_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_valid |-> (32'(dec_lane) < NL))
  else $error("acg_sched: decision for a lane that does not exist");

  a_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (park_i && dec_valid) |-> open_q[dec_chan])
  else $error("acg_sched: decision for a channel at its boundary while parked");

  a_parked_no_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (park_i && parked_o) |-> !dec_valid)
  else $error("acg_sched: decision while parked");
`endif

endmodule
