// acg_lane: correlator lane, one channel at a time in slots granted by the scheduler.
// Function: five-stage pipeline on one lane word (L samples) a cycle: (1) replica generation
//   (acg_codegen, C0 .. C2) with the carrier centre phase (acg_lane_mix) and the epoch
//   boundary (acg_lane_epoch) in C0, (2, 3) code wipe-off and pre-integration
//   (acg_lane_wipe), (4) carrier mixing (acg_lane_mix), (5) accumulation (acg_lane_acc).
//   Slot control here: stage-1 word entry, boundary stop and drain, swap of the next slot
//   (context in acg_lane_ctx) in the cycle its first word enters, close credits.
// Latency: a word taken from the buffer in cycle t is accumulated at the end of t + 6; the
//   slot's write-back starts after its last word is accumulated; the next slot's first word
//   can enter in the cycle after the previous slot's last word.
// Handshakes: valid/ready on grant, ctx_req, wb, sb_cmd, sb_data and close; ctx_beat_i
//   valid only; done_o one-cycle pulse. In the smallest configuration (L = 4) a buffer word
//   is two lane words and sb_data_ready_o is high in the second.
// Clocks: two gates on clk_i (lane idle gating), both forced open by test_en_i: the context
//   clock (context registers, stage 1, code generator, slot control) runs while the lane has
//   work or a grant is offered; stages 2 .. 5 run on a clock gated by the lane's own words.
module acg_lane #(
    parameter  acg_pkg::acg_cfg_t CFG        = acg_pkg::ACG_CFG_MAIN,
    parameter  int unsigned       LANE       = 0,
    parameter  type               grant_t    = acg_pkg::acg_slot_grant_t,
    parameter  type               done_t     = acg_pkg::acg_slot_done_t,
    parameter  type               ctx_req_t  = acg_pkg::acg_ctx_req_t,
    parameter  type               ctx_beat_t = acg_pkg::acg_ctx_beat_t,
    parameter  type               wb_t       = acg_pkg::acg_ctx_wb_t,
    parameter  type               sb_cmd_t   = acg_pkg::acg_sbuf_cmd_t,
    parameter  type               sb_data_t  = acg_pkg::acg_sbuf_data_t,
    parameter  type               close_t    = acg_pkg::acg_epoch_close_t,
    localparam int unsigned       MEM_A_W    = $clog2(CFG.code_slots * CFG.code_chips / 64)
) (
    // Clock and reset
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Test mode: forces both of the lane's clock gates open
    input  logic                    test_en_i,
    // Slot grant (scheduler)
    input  logic                    grant_valid_i,
    output logic                    grant_ready_o,
    input  grant_t                  grant_i,
    output done_t                   done_o,
    // Context (channel unit)
    output logic                    ctx_req_valid_o,
    input  logic                    ctx_req_ready_i,
    output ctx_req_t                ctx_req_o,
    input  ctx_beat_t               ctx_beat_i,
    output logic                    wb_valid_o,
    input  logic                    wb_ready_i,
    output wb_t                     wb_o,
    // Sample-buffer read port (lane index LANE)
    output logic                    sb_cmd_valid_o,
    input  logic                    sb_cmd_ready_i,
    output sb_cmd_t                 sb_cmd_o,
    input  logic                    sb_data_valid_i,
    output logic                    sb_data_ready_o,
    input  sb_data_t                sb_data_i,
    // Epoch close (loop engine)
    output logic                    close_valid_o,
    input  logic                    close_ready_i,
    output close_t                  close_o,
    // Memory-code RAM client
    output logic                    mem_req_o,
    output logic      [MEM_A_W-1:0] mem_addr_o,
    input  logic                    mem_gnt_i,
    input  logic                    mem_rvalid_i,
    input  logic      [       63:0] mem_rdata_i,
    // Status
    output logic                    busy_o,
    output logic                    word_o,
    // Any work in the lane (slot, word, context transfer, close, code read): its clock gate
    // stays open while this is high
    output logic                    active_o
);

  import acg_pkg::*;

  if (!acg_pkg::cfg_ok(CFG) || (LANE >= CFG.num_lanes)) begin : g_cfg_check
    $error("acg_lane: invalid configuration or lane index");
  end

  localparam int unsigned L = CFG.lane_smp;
  localparam int unsigned F = CFG.num_fingers;
  localparam int unsigned HALVES = SMP_PER_WORD / L;  // lane words per buffer word: 1 or 2
  localparam int unsigned MW = $clog2(L + 1);  // samples 0 .. L
  localparam int unsigned REP_W = 5;
  localparam int unsigned S_W = ((CFG.smp_bits == 4) ? 8 : 6) + $clog2(L);
  localparam int unsigned M_W = S_W + 8;
  localparam int unsigned PIPE = 7;  // word entry to accumulator register
  localparam int unsigned CG_LAT = 3;  // word entry to replica
  localparam int unsigned CREDITS = 2;  // loop engine close FIFO entries for this lane
  localparam int unsigned CRED_W = 2;

  // Context clock: clk_i gated by the lane's activity (below, Context clock gate).
  logic                                                          clk_lane;

  // ------------------------------------------------------------------------------------------
  // Context registers
  // ------------------------------------------------------------------------------------------
  logic                                                          nxt_full;
  logic                                                          nxt_loaded;
  logic                                                          nxt_ovr;
  logic                        [  PORT_ID_W-1:0]                 nxt_band;
  logic                        [     SIDX_W-1:0]                 nxt_start;
  logic                                                          nxt_cont;
  logic                        [ SBUF_LEN_W-1:0]                 nxt_words;
  acg_lane_state_t                                               nxt_state;
  acg_lane_cfg_t                                                 nxt_cfg;
  logic                        [  CHAN_ID_W-1:0]                 act_chan;
  logic                        [MAX_FINGERS-1:0][1:0][ACC_W-1:0] act_acc;
  logic                        [MAX_FINGERS-1:0]                 act_sat;
  logic                                                          swap;
  logic                                                          cg_nxt_valid;
  acg_lane_state_t                                               cg_nxt_state;
  acg_lane_cfg_t                                                 cg_nxt_cfg;
  logic                                                          end_q;
  logic                                                          end_closed_q;
  logic                                                          end_overrun_q;
  logic                                                          end_nowords_q;
  logic                        [         MW-1:0]                 end_m_q;
  logic                        [     SIDX_W-1:0]                 end_sidx_q;
  logic                        [      NCO_W-1:0]                 end_phase_q;
  logic                                                          code_valid;
  logic                                                          acc_valid;
  acg_codegen_pkg::acg_cg_wb_t                                   cg_wb;
  logic                        [MAX_FINGERS-1:0][1:0][ACC_W-1:0] acc;
  logic                        [MAX_FINGERS-1:0]                 sat;
  logic                                                          ended;
  logic                                                          move;
  logic                                                          wbr_busy;

  acg_lane_ctx #(
      .CFG       (CFG),
      .grant_t   (grant_t),
      .ctx_req_t (ctx_req_t),
      .ctx_beat_t(ctx_beat_t),
      .wb_t      (wb_t),
      .done_t    (done_t),
      .close_t   (close_t)
  ) u_ctx (
      .clk_i          (clk_lane),
      .rst_ni         (rst_ni),
      .grant_valid_i  (grant_valid_i),
      .grant_ready_o  (grant_ready_o),
      .grant_i        (grant_i),
      .ctx_req_valid_o(ctx_req_valid_o),
      .ctx_req_ready_i(ctx_req_ready_i),
      .ctx_req_o      (ctx_req_o),
      .ctx_beat_i     (ctx_beat_i),
      .nxt_full_o     (nxt_full),
      .nxt_loaded_o   (nxt_loaded),
      .nxt_ovr_o      (nxt_ovr),
      .nxt_band_o     (nxt_band),
      .nxt_start_o    (nxt_start),
      .nxt_cont_o     (nxt_cont),
      .nxt_words_o    (nxt_words),
      .nxt_state_o    (nxt_state),
      .nxt_cfg_o      (nxt_cfg),
      .take_i         (swap),
      .cg_valid_o     (cg_nxt_valid),
      .cg_state_o     (cg_nxt_state),
      .cg_cfg_o       (cg_nxt_cfg),
      .act_chan_o     (act_chan),
      .act_acc_o      (act_acc),
      .act_sat_o      (act_sat),
      .end_i          (end_q),
      .end_closed_i   (end_closed_q),
      .end_overrun_i  (end_overrun_q),
      .end_nowords_i  (end_nowords_q),
      .end_m_i        (end_m_q),
      .end_sidx_i     (end_sidx_q),
      .end_phase_i    (end_phase_q),
      .code_valid_i   (code_valid),
      .code_i         (cg_wb),
      .acc_valid_i    (acc_valid),
      .acc_i          (acc),
      .sat_i          (sat),
      .ended_o        (ended),
      .move_o         (move),
      .wbr_busy_o     (wbr_busy),
      .wb_valid_o     (wb_valid_o),
      .wb_ready_i     (wb_ready_i),
      .wb_o           (wb_o),
      .done_o         (done_o),
      .close_valid_o  (close_valid_o),
      .close_ready_i  (close_ready_i),
      .close_o        (close_o)
  );

  // ------------------------------------------------------------------------------------------
  // Stage 1 control: slot state, swap, word entry, boundary and drain
  // ------------------------------------------------------------------------------------------
  logic              act_q;  // the active slot takes words into stage 1
  logic              drain_q;  // the ended slot's stream is being discarded up to its last word
  logic              half_q;  // L = 4: the second lane word of the buffer word is next
  logic              cmd_sent_q;  // the next slot's stream command has been accepted
  logic              words_q;  // the active slot has put at least one word into stage 1
  logic [SIDX_W-1:0] sidx_q;  // first sample of the active slot's next lane word
  logic [CRED_W-1:0] credit_q;
  logic [CG_LAT-1:0] pv_q;  // word valid in C1, C2 and stage 2
  logic [  PIPE-2:0] pfirst_q;  // the word in C1 .. stage 5 is its slot's first
  logic              swap_ok;
  logic              first_in_flight;
  logic              in_slot;
  logic              in_slot_rdy;
  logic              word_avail;
  logic              word_ovr;
  logic              adv;
  logic              pop;
  logic              bnd;
  logic [    MW-1:0] bpos;
  logic              end_now;
  logic              end_closed;
  logic              end_overrun;
  logic              end_nowords;
  logic [    MW-1:0] end_m;
  logic [SIDX_W-1:0] sel_sidx;
  logic [ NCO_W-1:0] car_phase;
  logic [ NCO_W-1:0] sel_phase;
  logic              cg_nxt_ready;
  logic              close_take;
  logic              cg_load;
  logic              bnd_c0;
  logic [    MW-1:0] bpos_c0;

  // The next slot's first word reads the accumulators of the active register at stage 5;
  // a swap waits until the previous slot's first word is past it. Slots are far longer than
  // the 7-cycle pipeline whenever a context load is needed, so this never costs a cycle.
  assign first_in_flight = |pfirst_q[PIPE-2:0];

  // Swap conditions (lane chapter, slot sequence): the active slot has ended at stage 1 and
  // its stream is drained, the next context is loaded and the code generator is ready, a
  // close credit is free, and the ended slot's state is in (or moves now into) the write-back
  // register.
  assign swap_ok = !act_q && !drain_q && nxt_full && nxt_loaded
      && (nxt_ovr || (cg_nxt_ready && cmd_sent_q))
      && (credit_q != '0) && (!ended || move) && !first_in_flight;

  // A NORMAL slot swaps in the cycle its first word enters; an OVERRUN slot without a word.
  assign swap = swap_ok && (nxt_ovr || sb_data_valid_i);

  // The buffer word at the port belongs to the active slot (or to the slot swapping in).
  assign in_slot_rdy = act_q || (swap_ok && !nxt_ovr);
  assign in_slot = act_q || (swap && !nxt_ovr);
  assign word_avail = in_slot && sb_data_valid_i;
  assign word_ovr = word_avail && sb_data_i.overrun;
  assign adv = word_avail && !sb_data_i.overrun;
  assign bnd = adv && bnd_c0;
  assign bpos = bpos_c0;

  // The buffer word is taken with its last lane word (and at once if it is an overrun word);
  // after a boundary the rest of the stream is taken and discarded.
  always_comb begin
    logic pop_cond;
    pop_cond        = (HALVES == 1) || half_q || sb_data_i.overrun;
    sb_data_ready_o = drain_q || (in_slot_rdy && pop_cond);
    pop             = word_avail && pop_cond;
  end

  assign sel_sidx  = swap ? nxt_start : sidx_q;
  assign sel_phase = swap ? nxt_state.car_phase : car_phase;

  // Slot end at stage 1.
  always_comb begin
    end_now     = 1'b0;
    end_closed  = 1'b0;
    end_overrun = 1'b0;
    end_nowords = 1'b0;
    end_m       = MW'(L);
    if (swap && nxt_ovr) begin
      end_now     = 1'b1;
      end_closed  = 1'b1;
      end_overrun = 1'b1;
      end_nowords = 1'b1;
      end_m       = '0;
    end else if (word_ovr) begin
      end_now     = 1'b1;
      end_closed  = 1'b1;
      end_overrun = 1'b1;
      end_nowords = swap || !words_q;
      end_m       = '0;
    end else if (bnd) begin
      end_now    = 1'b1;
      end_closed = 1'b1;
      end_m      = bpos;
    end else if (pop && sb_data_i.last) begin
      end_now = 1'b1;
    end
  end

  // Stage-1 slot state.
  always_ff @(posedge clk_lane or negedge rst_ni) begin
    if (!rst_ni) begin
      act_q      <= 1'b0;
      drain_q    <= 1'b0;
      half_q     <= 1'b0;
      cmd_sent_q <= 1'b0;
      words_q    <= 1'b0;
    end else begin
      if (end_now) begin
        act_q <= 1'b0;
      end else if (swap && !nxt_ovr) begin
        act_q <= 1'b1;
      end
      if (bnd) begin
        drain_q <= !(pop && sb_data_i.last);
      end else if (drain_q && sb_data_valid_i && sb_data_i.last) begin
        drain_q <= 1'b0;
      end
      if (end_now) begin
        half_q <= 1'b0;
      end else if (adv && (HALVES > 1)) begin
        half_q <= !half_q;
      end
      if (swap) begin
        cmd_sent_q <= 1'b0;
      end else if (sb_cmd_valid_o && sb_cmd_ready_i) begin
        cmd_sent_q <= 1'b1;
      end
      if (swap) begin
        words_q <= adv;
      end else if (adv) begin
        words_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_lane) begin
    if (adv) begin
      sidx_q <= sel_sidx + SIDX_W'(L);
    end
  end

  // Slot end registered for the context block; the code state follows CG_LAT cycles after
  // the end and the final accumulators PIPE cycles after it.
  logic [PIPE-1:0] end_sr_q;

  always_ff @(posedge clk_lane or negedge rst_ni) begin
    if (!rst_ni) begin
      end_q    <= 1'b0;
      end_sr_q <= '0;
    end else begin
      end_q    <= end_now;
      end_sr_q <= {end_sr_q[PIPE-2:0], end_now && !end_nowords};
    end
  end

  always_ff @(posedge clk_lane) begin
    if (end_now) begin
      end_closed_q  <= end_closed;
      end_overrun_q <= end_overrun;
      end_nowords_q <= end_nowords;
      end_m_q       <= end_m;
      end_sidx_q    <= sel_sidx;
      end_phase_q   <= sel_phase;
    end
  end

  assign code_valid = end_sr_q[CG_LAT-1];
  assign acc_valid  = end_sr_q[PIPE-1];

  // Close credits: one per closing slot between its swap and its close message.
  assign close_take = close_valid_o && close_ready_i;

  always_ff @(posedge clk_lane or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CRED_W'(CREDITS);
    end else begin
      credit_q <= credit_q - CRED_W'(swap) + CRED_W'(end_now && !end_closed) + CRED_W'(close_take);
    end
  end

  // Stream command of the next slot, offered as soon as its grant is held.
  assign sb_cmd_valid_o = nxt_full && !nxt_ovr && !cmd_sent_q;
  assign sb_cmd_o.band  = nxt_band;
  assign sb_cmd_o.start = nxt_start;
  assign sb_cmd_o.words = nxt_words;
  assign sb_cmd_o.cont  = nxt_cont;

  assign busy_o         = act_q || drain_q || nxt_full;
  assign word_o         = adv;

  // ------------------------------------------------------------------------------------------
  // Stage 1 datapath: boundary finder, carrier NCO, code generator, sample delay
  // ------------------------------------------------------------------------------------------
  assign cg_load        = swap && !nxt_ovr;

  acg_lane_epoch #(
      .CFG(CFG)
  ) u_epoch (
      .clk_i            (clk_lane),
      .rst_ni           (rst_ni),
      .nxt_cp_frac_i    (nxt_state.cp_frac),
      .nxt_code_step_i  (nxt_state.code_step),
      .nxt_ep_chip_i    (nxt_state.ep_chip),
      .nxt_epoch_chips_i(nxt_cfg.epoch_chips),
      .load_i           (cg_load),
      .adv_i            (adv),
      .bnd_o            (bnd_c0),
      .bpos_o           (bpos_c0)
  );

  logic                                  rep_valid;
  logic signed [F-1:0][L-1:0][REP_W-1:0] rep;
  logic        [L-1:0]                   mask;
  logic                                  cg_close;
  logic        [  3:0]                   cg_bpos;

  acg_codegen #(
      .CFG(CFG)
  ) u_codegen (
      .clk_i       (clk_lane),
      .rst_ni      (rst_ni),
      .nxt_valid_i (cg_nxt_valid),
      .nxt_ready_o (cg_nxt_ready),
      .nxt_state_i (cg_nxt_state),
      .nxt_cfg_i   (cg_nxt_cfg),
      .swap_i      (cg_load),
      .adv_i       (adv),
      .rep_valid_o (rep_valid),
      .rep_o       (rep),
      .mask_o      (mask),
      .close_o     (cg_close),
      .bpos_o      (cg_bpos),
      .wb_code_o   (cg_wb),
      .mem_req_o   (mem_req_o),
      .mem_addr_o  (mem_addr_o),
      .mem_gnt_i   (mem_gnt_i),
      .mem_rvalid_i(mem_rvalid_i),
      .mem_rdata_i (mem_rdata_i)
  );

  logic mix_load;
  assign mix_load = cg_load;

  logic [NCO_W-1:0] nxt_car_fw;
  assign nxt_car_fw = nxt_state.car_fw;

  // The code generator takes its fields from cg_nxt_state and cg_nxt_cfg; the lane uses only
  // the carrier and epoch fields of the registered next context.
  logic unused_nxt;
  assign unused_nxt = ^{nxt_state, nxt_cfg};

  // Lane word of the buffer word: all 8 samples, or the half selected by half_q.
  acg_smp_iq_t [L-1:0] lane_smp;
  always_comb begin
    for (int n = 0; n < L; n++) begin
      lane_smp[n] = sb_data_i.smp[(half_q?L : 0)+n];
    end
  end

  // Samples wait for the replica: C0, C1, C2 registers.
  acg_smp_iq_t [CG_LAT-1:0][L-1:0] smp_q;

  always_ff @(posedge clk_lane) begin
    if (adv) begin
      smp_q[0] <= lane_smp;
    end
    for (int i = 1; i < CG_LAT; i++) begin
      if (pv_q[i-1]) begin
        smp_q[i] <= smp_q[i-1];
      end
    end
  end

  // Word tags through the pipeline: valid and slot-first.
  always_ff @(posedge clk_lane or negedge rst_ni) begin
    if (!rst_ni) begin
      pv_q     <= '0;
      pfirst_q <= '0;
    end else begin
      pv_q     <= {pv_q[CG_LAT-2:0], adv};
      pfirst_q <= {pfirst_q[PIPE-3:0], adv && swap};
    end
  end

  // ------------------------------------------------------------------------------------------
  // Datapath clock gate of stages 2 .. 5 (lane idle gating, power chapter)
  // ------------------------------------------------------------------------------------------
  // A word that enters stage 1 in cycle t is registered by the gated stages at the edges that
  // end cycles t + 3 (stage 2) .. t + 6 (stage 5, which also clears the stage-4 valid). The
  // gate cell passes the edge that ends cycle k when its enable register is high in cycle k,
  // so the enable register is set from the word's position one cycle earlier: high in cycle k
  // when a word entered stage 1 in cycle k - 3 .. k - 6 (dp_pipe_q[1] .. dp_pipe_q[4] in cycle
  // k - 1). The accumulators' context transfers travel with the words: the load from the
  // active context at a slot's first word, and the hand-over to the write-back register,
  // which reads the stage-5 register in the cycle after its last edge. With no word in
  // stages 1 (C1) .. 5 the gated clock is stopped; test_en_i keeps it running.
  localparam int unsigned DP_LEAD = PIPE - 2;  // word positions C1 .. stage 4 tracked

  logic rst_hold_q;  // in reset or in the cycle after its release

  // Like the unit gates, both lane gates are open during reset and in the cycle after its
  // release, so every register and check on the gated clocks has an edge with the reset
  // values before the lane idles (a check's history never keeps a value from before reset).
  always_ff @(posedge clk_lane or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_hold_q <= 1'b1;
    end else begin
      rst_hold_q <= 1'b0;
    end
  end

  logic [DP_LEAD-1:0] dp_pipe_q;  // a word entered stage 1 1 .. DP_LEAD cycles ago
  logic               dp_en_q;
  logic               clk_dp;

  always_ff @(posedge clk_lane or negedge rst_ni) begin
    if (!rst_ni) begin
      dp_pipe_q <= '0;
      dp_en_q   <= 1'b0;
    end else begin
      dp_pipe_q <= {dp_pipe_q[DP_LEAD-2:0], adv};
      dp_en_q   <= |dp_pipe_q[DP_LEAD-1:1];
    end
  end

  // The stage valids are reset flops on this clock: with the gate closed through a reset
  // held low from power-up, a simulation applies that reset only at a clock edge and would
  // keep their initial values past the release.
  logic dp_clk_en;

  assign dp_clk_en = dp_en_q || rst_hold_q;

  acg_clock_gate u_cg_dp (
      .clk_i    (clk_i),
      .en_i     (dp_clk_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_dp)
  );

  // ------------------------------------------------------------------------------------------
  // Stages 2 .. 5 (on the gated datapath clock)
  // ------------------------------------------------------------------------------------------
  logic                              sum_valid;
  logic signed [F-1:0][1:0][S_W-1:0] sum;
  logic                              mix_valid;
  logic signed [F-1:0][1:0][M_W-1:0] mix;

  acg_lane_wipe #(
      .CFG(CFG)
  ) u_wipe (
      .clk_i      (clk_dp),
      .rst_ni     (rst_ni),
      .in_valid_i (pv_q[CG_LAT-1]),
      .smp_i      (smp_q[CG_LAT-1]),
      .rep_i      (rep),
      .mask_i     (mask),
      .out_valid_o(sum_valid),
      .sum_o      (sum)
  );

  acg_lane_mix #(
      .CFG(CFG)
  ) u_mix (
      .clk_i       (clk_lane),
      .clk_dp_i    (clk_dp),
      .rst_ni      (rst_ni),
      .load_i      (mix_load),
      .load_phase_i(nxt_state.car_phase),
      .load_fw_i   (nxt_state.car_fw),
      .nxt_fw_i    (nxt_car_fw),
      .adv_i       (adv),
      .car_phase_o (car_phase),
      .sum_valid_i (sum_valid),
      .sum_i       (sum),
      .mix_valid_o (mix_valid),
      .mix_o       (mix)
  );

  acg_lane_acc #(
      .CFG(CFG)
  ) u_acc (
      .clk_i      (clk_dp),
      .rst_ni     (rst_ni),
      .mix_valid_i(mix_valid),
      .first_i    (pfirst_q[PIPE-2]),
      .mix_i      (mix),
      .init_acc_i (act_acc),
      .init_sat_i (act_sat),
      .acc_o      (acc),
      .sat_o      (sat)
  );

  // ------------------------------------------------------------------------------------------
  // Lane activity (power chapter, Clock gates): a lane unit gate closes only while this is low
  // ------------------------------------------------------------------------------------------
  // Every term is a register of this lane (or, for mem_req_o, logic of registers only), so it
  // is stable while the lane's clock is stopped. A granted code-RAM read returns in the next
  // cycle: mem_rd_q keeps the lane clocked for it.
  logic mem_rd_q;

  always_ff @(posedge clk_lane or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_rd_q <= 1'b0;
    end else begin
      mem_rd_q <= mem_req_o && mem_gnt_i;
    end
  end

  assign active_o = busy_o || ended || wbr_busy || cmd_sent_q || (|pv_q) || (|dp_pipe_q) ||
      (|end_sr_q) || end_q || mem_req_o || mem_rd_q;

  // ------------------------------------------------------------------------------------------
  // Context clock gate (lane idle gating, power chapter): context registers, stage 1, the code
  // generator and the slot control
  // ------------------------------------------------------------------------------------------
  // The gate passes the edge that ends cycle k when the enable is high in cycle k. Every
  // register on clk_lane changes only in a cycle with the lane's work (active_o: a held or
  // loading next slot, an active or drained slot, an ended slot or its write-back and close
  // message, a word in C1 .. stage 5, a code-RAM request or its returning word), with the
  // datapath gate's enable register still set, or with a grant offered (the scheduler's grant
  // register, taken at the edge that ends the cycle). Every input that a register of the lane
  // takes arrives only in such a cycle (asserted below), so an idle lane between slots has no
  // clock on these registers and no handshake, beat, word or code-RAM transfer is lost. The
  // enable is an OR of registers of the lane and of the scheduler and of mem_req_o (a compare
  // of code-generator registers); its setup to the gate cell is a clock-gating check of one
  // cycle (make synth, unit lane).
  logic ctx_clk_en;

  assign ctx_clk_en = active_o || dp_en_q || grant_valid_i || rst_hold_q;

  acg_clock_gate u_cg_ctx (
      .clk_i    (clk_i),
      .en_i     (ctx_clk_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_lane)
  );

  // Assertions
`ifndef SYNTHESIS
  // Boundary expected from the lane's C0 finder, to compare with the code generator.
  logic [CG_LAT-1:0]         chk_bnd_q;
  logic [CG_LAT-1:0][MW-1:0] chk_bpos_q;

  always_ff @(posedge clk_lane or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_bnd_q <= '0;
    end else begin
      chk_bnd_q <= {chk_bnd_q[CG_LAT-2:0], bnd};
    end
  end

  always_ff @(posedge clk_lane) begin
    chk_bpos_q <= {chk_bpos_q[CG_LAT-2:0], bpos};
  end

  a_rep_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rep_valid == pv_q[CG_LAT-1])
  else $error("acg_lane: code generator replica out of step with the word");

  a_cg_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rep_valid |-> (cg_close == chk_bnd_q[CG_LAT-1]))
  else $error("acg_lane: code generator and lane disagree on the boundary word");

  a_cg_bpos :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rep_valid && cg_close) |-> (32'(cg_bpos) == 32'(chk_bpos_q[CG_LAT-1])))
  else $error("acg_lane: code generator and lane disagree on the boundary position");

  a_grant_not_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grant_valid_i && grant_ready_o && (act_q || drain_q)) |-> (grant_i.chan != act_chan))
  else $error("acg_lane: grant for the channel of the active slot");

  // The gated stages never miss an edge: their word valids follow the free-running copy.
  a_dp_gate_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_valid == dp_pipe_q[DP_LEAD-1])
  else $error("acg_lane: stage-3 valid out of step with the datapath clock enable");

  a_dp_gate_mix :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mix_valid == $past(sum_valid))
  else $error("acg_lane: stage-4 valid out of step with the datapath clock enable");

  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CRED_W'(CREDITS))
  else $error("acg_lane: close credit above 2");

  a_credit_swap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) swap |-> (credit_q != '0))
  else $error("acg_lane: swap without a close credit");

  a_end_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_now |-> (act_q || swap))
  else $error("acg_lane: slot end without an active slot");

  a_cg_swap_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cg_load |-> cg_nxt_ready)
  else $error("acg_lane: code generator swap without a ready next context");

  a_no_word_after_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bnd |=> (!adv || swap))
  else $error("acg_lane: a word entered stage 1 after the boundary word");

  a_no_ready_without_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (sb_data_ready_o && !drain_q) |-> in_slot_rdy)
  else $error("acg_lane: buffer data taken without an active slot");

  a_drain_to_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (drain_q && !(sb_data_valid_i && sb_data_i.last)) |=> drain_q)
  else $error("acg_lane: drain ended before the stream's last word");

  if (HALVES > 1) begin : g_half_chk
    a_half_pop :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (adv && !half_q) |-> !pop)
    else $error("acg_lane: buffer word taken after its first lane word");
  end

  // Nothing reaches a register of the context clock while its gate is closed, and the lane
  // offers nothing then.
  a_ctx_gate_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ctx_clk_en |-> !ctx_beat_i.valid)
  else $error("acg_lane: context beat with the context clock gated");

  a_ctx_gate_mem :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ctx_clk_en |-> !(mem_req_o || mem_gnt_i || mem_rvalid_i))
  else $error("acg_lane: code-RAM transfer with the context clock gated");

  a_ctx_gate_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ctx_clk_en |-> !(sb_data_valid_i || sb_data_ready_o || sb_cmd_valid_o))
  else $error("acg_lane: sample stream transfer with the context clock gated");

  a_ctx_gate_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ctx_clk_en |-> !(wb_valid_o || close_valid_o || ctx_req_valid_o || done_o.valid))
  else $error("acg_lane: write-back, close, request or slot end with the context clock gated");

  a_cmd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (sb_cmd_valid_o && !sb_cmd_ready_i) |=> (sb_cmd_valid_o && $stable(
      sb_cmd_o
  )))
  else $error("acg_lane: stream command changed before it was accepted");
`endif

endmodule
