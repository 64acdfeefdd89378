// acg_lane_ctx: slot grant, context registers and write-back of one correlator lane.
// Function: the next-slot register and context load (acg_lane_load: grant, request, the 7
//   state and 5 configuration beats assembled into the next context). At the swap
//   the next context becomes the active one. When the active slot has ended at stage 1 its
//   state moves into the write-back register as soon as that register is free; the code
//   state (3 cycles after the last word) and the accumulators (7 cycles after) join it there,
//   or in the active register if they arrive before the move (a slot that ended without a
//   word has none: those that arrive then are the previous slot's). The write-back register forms
//   the end state (carrier phase and sample index after m samples), sends it as 7 beats,
//   offers the epoch-close message for a slot that closed an epoch, and reports done_o.
// Latency: context request in the cycle after the grant; the code generator is offered the
//   context in the cycle of its last beat, so the swap can follow 3 cycles after that beat;
//   write-back beats from 3 cycles after the move once the code state and accumulators are
//   in; done_o the cycle after the last beat is accepted.
// Handshakes: valid/ready on grant, ctx_req, wb and close (payload held until accepted);
//   ctx_beat_i valid only; done_o a one-cycle pulse.
module acg_lane_ctx #(
    parameter  acg_pkg::acg_cfg_t CFG        = acg_pkg::ACG_CFG_MAIN,
    parameter  type               grant_t    = acg_pkg::acg_slot_grant_t,
    parameter  type               ctx_req_t  = acg_pkg::acg_ctx_req_t,
    parameter  type               ctx_beat_t = acg_pkg::acg_ctx_beat_t,
    parameter  type               wb_t       = acg_pkg::acg_ctx_wb_t,
    parameter  type               done_t     = acg_pkg::acg_slot_done_t,
    parameter  type               close_t    = acg_pkg::acg_epoch_close_t,
    localparam int unsigned       MW         = $clog2(CFG.lane_smp + 1)     // samples 0 .. L
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Slot grant (scheduler)
    input logic grant_valid_i,
    output logic grant_ready_o,
    input grant_t grant_i,
    // Context load (channel unit)
    output logic ctx_req_valid_o,
    input logic ctx_req_ready_i,
    output ctx_req_t ctx_req_o,
    input ctx_beat_t ctx_beat_i,
    // Next slot: grant, assembled context, swap
    output logic nxt_full_o,
    output logic nxt_loaded_o,
    output logic nxt_ovr_o,
    output logic [acg_pkg::PORT_ID_W-1:0] nxt_band_o,
    output logic [acg_pkg::SIDX_W-1:0] nxt_start_o,
    output logic nxt_cont_o,
    output logic [acg_pkg::SBUF_LEN_W-1:0] nxt_words_o,
    output acg_pkg::acg_lane_state_t nxt_state_o,
    output acg_pkg::acg_lane_cfg_t nxt_cfg_o,
    input logic take_i,
    // Next context for the code generator, complete from the cycle of its last beat
    output logic cg_valid_o,
    output acg_pkg::acg_lane_state_t cg_state_o,
    output acg_pkg::acg_lane_cfg_t cg_cfg_o,
    // Active slot
    output logic [acg_pkg::CHAN_ID_W-1:0] act_chan_o,
    output logic [acg_pkg::MAX_FINGERS-1:0][1:0][acg_pkg::ACC_W-1:0] act_acc_o,
    output logic [acg_pkg::MAX_FINGERS-1:0] act_sat_o,
    // Slot end at stage 1: samples m of the last word from its first sample and phase
    input logic end_i,
    input logic end_closed_i,
    input logic end_overrun_i,
    input logic end_nowords_i,
    input logic [MW-1:0] end_m_i,
    input logic [acg_pkg::SIDX_W-1:0] end_sidx_i,
    input logic [acg_pkg::NCO_W-1:0] end_phase_i,
    // Code state after the slot's last word (code generator)
    input logic code_valid_i,
    input acg_codegen_pkg::acg_cg_wb_t code_i,
    // Accumulators after the slot's last word (stage 5), held until the next slot's words
    input logic acc_valid_i,
    input logic [acg_pkg::MAX_FINGERS-1:0][1:0][acg_pkg::ACC_W-1:0] acc_i,
    input logic [acg_pkg::MAX_FINGERS-1:0] sat_i,
    // Ended slot waiting for the write-back register; move in this cycle
    output logic ended_o,
    output logic move_o,
    // Write-back register in use, or the slot-end report in this cycle
    output logic wbr_busy_o,
    // Write-back (channel unit) and slot end (scheduler)
    output logic wb_valid_o,
    input logic wb_ready_i,
    output wb_t wb_o,
    output done_t done_o,
    // Epoch close (loop engine)
    output logic close_valid_o,
    input logic close_ready_i,
    output close_t close_o
);

  import acg_pkg::*;
  import acg_lane_pkg::*;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_lane_ctx: invalid configuration");
  end

  localparam logic [WB_IDX_W-1:0] LAST_WB_IDX = WB_IDX_W'(STATE_BEATS - 1);

  // ------------------------------------------------------------------------------------------
  // Next-slot register and context load
  // ------------------------------------------------------------------------------------------
  logic                 nxt_full;
  logic [CHAN_ID_W-1:0] nxt_chan;
  logic [    GEN_W-1:0] nxt_gen;
  logic                 nxt_weight_err;

  acg_lane_load #(
      .CFG       (CFG),
      .grant_t   (grant_t),
      .ctx_req_t (ctx_req_t),
      .ctx_beat_t(ctx_beat_t)
  ) u_load (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .grant_valid_i   (grant_valid_i),
      .grant_ready_o   (grant_ready_o),
      .grant_i         (grant_i),
      .ctx_req_valid_o (ctx_req_valid_o),
      .ctx_req_ready_i (ctx_req_ready_i),
      .ctx_req_o       (ctx_req_o),
      .ctx_beat_i      (ctx_beat_i),
      .nxt_full_o      (nxt_full),
      .nxt_loaded_o    (nxt_loaded_o),
      .nxt_ovr_o       (nxt_ovr_o),
      .nxt_chan_o      (nxt_chan),
      .nxt_gen_o       (nxt_gen),
      .nxt_band_o      (nxt_band_o),
      .nxt_start_o     (nxt_start_o),
      .nxt_cont_o      (nxt_cont_o),
      .nxt_words_o     (nxt_words_o),
      .nxt_state_o     (nxt_state_o),
      .nxt_cfg_o       (nxt_cfg_o),
      .nxt_weight_err_o(nxt_weight_err),
      .take_i          (take_i),
      .cg_valid_o      (cg_valid_o),
      .cg_state_o      (cg_state_o),
      .cg_cfg_o        (cg_cfg_o)
  );

  assign nxt_full_o = nxt_full;


  // ------------------------------------------------------------------------------------------
  // Active register: the running slot, then the ended slot until it moves to write-back
  // ------------------------------------------------------------------------------------------
  // Slot identity kept with the context: channel, generation, band.
  typedef struct packed {
    logic [CHAN_ID_W-1:0] chan;
    logic [GEN_W-1:0]     gen;
    logic [PORT_ID_W-1:0] band;
  } slot_id_t;

  slot_id_t act_id_q;
  acg_lane_state_t act_state_q;
  logic act_cfg_err_q;
  logic ended_q;
  logic end_closed_q;
  logic end_overrun_q;
  logic end_nowords_q;
  logic [MW-1:0] end_m_q;
  logic [SIDX_W-1:0] end_sidx_q;
  logic [NCO_W-1:0] end_phase_q;
  logic act_code_q;  // the ended slot's code state is in the active register
  logic act_acc_q;  // the ended slot's accumulators are final at acc_i
  logic act_wait;  // the ended slot in the active register waits for its code state
  logic move;
  logic wbr_full_q;

  assign move     = (ended_q || end_i) && !wbr_full_q;
  assign ended_o  = ended_q || end_i;
  assign move_o   = move;
  // A slot that ended without a word (OVERRUN grant, or an overrun word first) has no code
  // state or accumulators in flight: the ones that arrive while it waits in the active
  // register belong to the slot before it, which is in the write-back register.
  assign act_wait = ended_q && !move && !end_nowords_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q    <= 1'b0;
      act_code_q <= 1'b0;
      act_acc_q  <= 1'b0;
    end else begin
      if (move) begin
        ended_q <= 1'b0;
      end else if (end_i) begin
        ended_q <= 1'b1;
      end
      if (take_i) begin
        act_code_q <= 1'b0;
        act_acc_q  <= 1'b0;
      end else begin
        if (code_valid_i && act_wait) begin
          act_code_q <= 1'b1;
        end
        if (acc_valid_i && act_wait) begin
          act_acc_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      act_id_q      <= '{chan: nxt_chan, gen: nxt_gen, band: nxt_band_o};
      act_state_q   <= nxt_state_o;
      act_cfg_err_q <= nxt_weight_err;
    end else if (code_valid_i && act_wait) begin
      act_state_q.cp_frac   <= code_i.cp_frac;
      act_state_q.cp_idx    <= code_i.cp_idx;
      act_state_q.sec_idx   <= code_i.sec_idx;
      act_state_q.ep_chip   <= code_i.ep_chip;
      act_state_q.chip_win  <= code_i.chip_win;
      act_state_q.lfsr1     <= code_i.lfsr1;
      act_state_q.lfsr2     <= code_i.lfsr2;
      act_state_q.lfsr1_cnt <= code_i.lfsr1_cnt;
      act_state_q.lfsr2_cnt <= code_i.lfsr2_cnt;
    end
    if (end_i) begin
      end_closed_q  <= end_closed_i;
      end_overrun_q <= end_overrun_i;
      end_nowords_q <= end_nowords_i;
      end_m_q       <= end_m_i;
      end_sidx_q    <= end_sidx_i;
      end_phase_q   <= end_phase_i;
    end
  end

  assign act_chan_o = act_id_q.chan;
  assign act_acc_o  = act_state_q.acc;
  assign act_sat_o  = act_state_q.acc_sat;

  // End information of the slot that moves now: from the registers, or from the inputs when
  // the move happens in the slot's end cycle.
  logic              mv_closed;
  logic              mv_overrun;
  logic              mv_nowords;
  logic [    MW-1:0] mv_m;
  logic [SIDX_W-1:0] mv_sidx;
  logic [ NCO_W-1:0] mv_phase;

  always_comb begin
    if (end_i) begin
      mv_closed  = end_closed_i;
      mv_overrun = end_overrun_i;
      mv_nowords = end_nowords_i;
      mv_m       = end_m_i;
      mv_sidx    = end_sidx_i;
      mv_phase   = end_phase_i;
    end else begin
      mv_closed  = end_closed_q;
      mv_overrun = end_overrun_q;
      mv_nowords = end_nowords_q;
      mv_m       = end_m_q;
      mv_sidx    = end_sidx_q;
      mv_phase   = end_phase_q;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Write-back register
  // ------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CALC_PROD = 2'd0,  // m CAR_FW
    CALC_SUM  = 2'd1,  // phase and sample index after m samples
    CALC_DONE = 2'd2
  } calc_e;

  slot_id_t                       wbr_grant_q;
  acg_lane_state_t                wbr_q;
  logic                           wbr_closed_q;
  logic                           wbr_overrun_q;
  logic                           wbr_code_ok_q;
  logic                           wbr_acc_ok_q;
  calc_e                          wbr_calc_q;
  logic            [      MW-1:0] wbr_m_q;
  logic            [   NCO_W-1:0] wbr_prod_q;
  logic            [WB_IDX_W-1:0] wb_idx_q;
  logic                           wb_sent_q;
  logic                           close_sent_q;
  logic                           wbr_complete;
  logic                           wb_take;
  logic                           close_take;
  logic                           wbr_release;
  logic                           code_to_wbr;
  logic                           acc_to_wbr;

  assign wbr_complete = wbr_full_q && wbr_code_ok_q && wbr_acc_ok_q && (wbr_calc_q == CALC_DONE);
  assign wb_take = wb_valid_o && wb_ready_i;
  assign close_take = close_valid_o && close_ready_i;
  // The register is free once its last beat is accepted and its close message (if any) taken.
  assign wbr_release  = wbr_full_q
      && (wb_sent_q || (wb_take && (wb_idx_q == LAST_WB_IDX)))
      && (!wbr_closed_q || close_sent_q || close_take);

  // Code state and accumulators that arrive after the move go straight to the register.
  assign code_to_wbr = code_valid_i && wbr_full_q && !wbr_code_ok_q;
  assign acc_to_wbr = acc_valid_i && wbr_full_q && !wbr_acc_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbr_full_q    <= 1'b0;
      wbr_code_ok_q <= 1'b0;
      wbr_acc_ok_q  <= 1'b0;
      wbr_calc_q    <= CALC_DONE;
      wb_idx_q      <= '0;
      wb_sent_q     <= 1'b0;
      close_sent_q  <= 1'b0;
    end else begin
      if (move) begin
        wbr_full_q    <= 1'b1;
        wbr_code_ok_q <= mv_nowords || act_code_q || code_valid_i;
        wbr_acc_ok_q  <= mv_nowords || act_acc_q || acc_valid_i;
        wbr_calc_q    <= CALC_PROD;
        wb_idx_q      <= '0;
        wb_sent_q     <= 1'b0;
        close_sent_q  <= 1'b0;
      end else begin
        if (wbr_release) begin
          wbr_full_q <= 1'b0;
        end
        if (code_to_wbr) begin
          wbr_code_ok_q <= 1'b1;
        end
        if (acc_to_wbr) begin
          wbr_acc_ok_q <= 1'b1;
        end
        unique case (wbr_calc_q)
          CALC_PROD: wbr_calc_q <= CALC_SUM;
          CALC_SUM:  wbr_calc_q <= CALC_DONE;
          default:   wbr_calc_q <= CALC_DONE;
        endcase
        if (wb_take) begin
          wb_idx_q <= wb_idx_q + WB_IDX_W'(1);
          if (wb_idx_q == LAST_WB_IDX) begin
            wb_sent_q <= 1'b1;
          end
        end
        if (close_take) begin
          close_sent_q <= 1'b1;
        end
      end
    end
  end

  // m CAR_FW for m = 0 .. 8 by shifted terms (m has at most four bits).
  function automatic logic [NCO_W-1:0] times_m(logic [MW-1:0] m, logic [NCO_W-1:0] fw);
    logic [NCO_W-1:0] p;
    p = '0;
    for (int i = 0; i < MW; i++) begin
      if (m[i]) begin
        p = p + (fw << i);
      end
    end
    return p;
  endfunction

  // Datapath of the write-back register (no reset: wbr_full_q and the flags qualify it).
  always_ff @(posedge clk_i) begin
    if (move) begin
      wbr_grant_q     <= act_id_q;
      wbr_q           <= act_state_q;
      wbr_q.cfg_err   <= act_state_q.cfg_err || act_cfg_err_q || (code_valid_i && code_i.cfg_err);
      wbr_closed_q    <= mv_closed;
      wbr_overrun_q   <= mv_overrun;
      wbr_m_q         <= mv_m;
      wbr_q.next_sidx <= mv_sidx;
      wbr_q.car_phase <= mv_phase;
      if (!mv_nowords) begin
        wbr_q.init_pending <= 1'b0;
      end
      if (code_valid_i) begin
        wbr_q.cp_frac   <= code_i.cp_frac;
        wbr_q.cp_idx    <= code_i.cp_idx;
        wbr_q.sec_idx   <= code_i.sec_idx;
        wbr_q.ep_chip   <= code_i.ep_chip;
        wbr_q.chip_win  <= code_i.chip_win;
        wbr_q.lfsr1     <= code_i.lfsr1;
        wbr_q.lfsr2     <= code_i.lfsr2;
        wbr_q.lfsr1_cnt <= code_i.lfsr1_cnt;
        wbr_q.lfsr2_cnt <= code_i.lfsr2_cnt;
      end
      if (!mv_nowords && (act_acc_q || acc_valid_i)) begin
        wbr_q.acc     <= acc_i;
        wbr_q.acc_sat <= sat_i;
      end
    end else begin
      if (code_to_wbr) begin
        wbr_q.cfg_err   <= wbr_q.cfg_err || code_i.cfg_err;
        wbr_q.cp_frac   <= code_i.cp_frac;
        wbr_q.cp_idx    <= code_i.cp_idx;
        wbr_q.sec_idx   <= code_i.sec_idx;
        wbr_q.ep_chip   <= code_i.ep_chip;
        wbr_q.chip_win  <= code_i.chip_win;
        wbr_q.lfsr1     <= code_i.lfsr1;
        wbr_q.lfsr2     <= code_i.lfsr2;
        wbr_q.lfsr1_cnt <= code_i.lfsr1_cnt;
        wbr_q.lfsr2_cnt <= code_i.lfsr2_cnt;
      end
      if (acc_to_wbr) begin
        wbr_q.acc     <= acc_i;
        wbr_q.acc_sat <= sat_i;
      end
      if (wbr_calc_q == CALC_PROD) begin
        wbr_prod_q <= times_m(wbr_m_q, wbr_q.car_fw);
      end
      if (wbr_calc_q == CALC_SUM) begin
        wbr_q.car_phase <= wbr_q.car_phase + wbr_prod_q;
        wbr_q.next_sidx <= wbr_q.next_sidx + SIDX_W'(wbr_m_q);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Write-back beats, slot end, epoch close
  // ------------------------------------------------------------------------------------------
  // A closing write-back starts the next epoch: zero accumulators and SAT, EPOCH_CNT + 1,
  // EP_START = 1, FIRST = 0, RESUME = 0. Reserved fields are written as zero.
  acg_lane_state_t               wb_state;
  logic            [STATE_W-1:0] wb_flat;

  always_comb begin
    wb_state       = wbr_q;
    wb_state.rsvd0 = '0;
    wb_state.rsvd1 = '0;
    if (wbr_closed_q) begin
      wb_state.acc       = '0;
      wb_state.acc_sat   = '0;
      wb_state.epoch_cnt = wbr_q.epoch_cnt + 32'd1;
      wb_state.ep_start  = 1'b1;
      wb_state.first     = 1'b0;
      wb_state.resume    = 1'b0;
    end
    wb_flat = STATE_W'(wb_state);
  end

  assign wb_valid_o   = wbr_complete && !wb_sent_q;
  assign wb_o.chan    = wbr_grant_q.chan;
  assign wb_o.gen     = wbr_grant_q.gen;
  assign wb_o.idx     = wb_idx_q;
  assign wb_o.last    = (wb_idx_q == LAST_WB_IDX);
  assign wb_o.closed  = wbr_closed_q;
  assign wb_o.overrun = wbr_overrun_q;
  assign wb_o.data    = wb_flat[CTX_BEAT_W*32'(wb_idx_q)+:CTX_BEAT_W];

  logic  done_valid_q;
  done_t done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= wb_take && (wb_idx_q == LAST_WB_IDX);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_take && (wb_idx_q == LAST_WB_IDX)) begin
      done_q.valid     <= 1'b1;
      done_q.chan      <= wbr_grant_q.chan;
      done_q.gen       <= wbr_grant_q.gen;
      done_q.next_sidx <= wbr_q.next_sidx;
      done_q.closed    <= wbr_closed_q;
      done_q.overrun   <= wbr_overrun_q;
    end
  end

  always_comb begin
    done_o       = done_q;
    done_o.valid = done_valid_q;
  end

  assign wbr_busy_o    = wbr_full_q || done_valid_q;

  assign close_valid_o = wbr_complete && wbr_closed_q && !close_sent_q;

  always_comb begin
    close_o               = '0;
    close_o.acc           = wbr_q.acc;
    close_o.sat           = wbr_q.acc_sat;
    close_o.tag_sidx      = wbr_q.next_sidx;
    close_o.tag_cp_frac   = wbr_q.cp_frac;
    close_o.tag_cp_idx    = wbr_q.cp_idx;
    close_o.tag_sec_idx   = wbr_q.sec_idx;
    close_o.tag_car_phase = wbr_q.car_phase;
    close_o.car_fw        = wbr_q.car_fw;
    close_o.code_step     = wbr_q.code_step;
    close_o.epoch_cnt     = wbr_q.epoch_cnt;
    close_o.chan          = wbr_grant_q.chan;
    close_o.gen           = wbr_grant_q.gen;
    close_o.band          = wbr_grant_q.band;
    close_o.first         = wbr_q.first;
    close_o.resume        = wbr_q.resume;
    close_o.overrun       = wbr_overrun_q;
    close_o.cfg_err       = wbr_q.cfg_err;
  end

  // Assertions
`ifndef SYNTHESIS
  a_end_one_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_i |-> !ended_q)
  else $error("acg_lane_ctx: a slot ended while the previous one still waits");

  a_take_after_move :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> (!ended_q || move))
  else $error("acg_lane_ctx: active register overwritten before its slot moved out");

  a_wb_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wb_valid_o && !wb_ready_i) |=> (wb_valid_o && $stable(
      wb_o
  )))
  else $error("acg_lane_ctx: write-back beat changed before it was accepted");

  a_close_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (close_valid_o && !close_ready_i) |=> (close_valid_o && $stable(
      close_o
  )))
  else $error("acg_lane_ctx: epoch-close message changed before it was accepted");

  a_wbr_not_overwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni) move |-> !wbr_full_q)
  else $error("acg_lane_ctx: write-back register overwritten before its last beat");

  a_code_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      code_valid_i |-> (ended_q || end_i || (wbr_full_q && !wbr_code_ok_q)))
  else $error("acg_lane_ctx: end-of-slot code state with no slot waiting for it");

  // The code state goes to one slot only: the ended slot in the active register, the slot in
  // the write-back register, or the slot moving now (a slot without a word takes none).
  a_code_one_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) code_valid_i |-> $onehot(
      {act_wait, code_to_wbr, move && !mv_nowords && !act_code_q}
  ))
  else $error("acg_lane_ctx: end-of-slot code state taken by two slots or by none");
`endif

endmodule
