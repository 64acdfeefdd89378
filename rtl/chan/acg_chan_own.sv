// acg_chan_own: channel ownership arbiter and per-channel flags of the channel unit.
// Function: per channel the state (FREE, IDLE, INIT, RUN, STOPPING, OVERRUN), owner,
//   generation, UPD_PENDING, APPLY, the sticky status bits and the pending-overrun flag.
//   One ownership operation a cycle, applied atomically at the clock edge, in fixed priority:
//   host command, handover (lowest FREE channel through a priority encoder), internal
//   completion (INIT done, STOPPING -> IDLE/FREE, RUN -> OVERRUN). A claim or handover racing
//   a release thus has one winner and the later operation sees the earlier one's result.
//   Boundary captures (APPLY = UPD_PENDING), commit results and status updates are flag
//   updates, not operations, and are applied in the same cycle as any operation.
// Latency: a host command or handover is answered (op_done_o, ho_ready_o) in the cycle it is
//   applied; its effect is visible from the next cycle.
// Handshakes: op_valid_i held until op_done_o; ho_valid_i / ho_ready_o; init_req_o held
//   one cycle (the initialization sequencer is idle when it is raised); init_done_i held until
//   init_done_ack_o; ev_valid_o / ev_ready_i.
module acg_chan_own #(
    parameter  acg_pkg::acg_cfg_t CFG       = acg_pkg::ACG_CFG_MAIN,
    parameter  type               chan_ev_t = acg_pkg::acg_chan_ev_t,
    parameter  type               ho_rsp_t  = acg_pkg::acg_ho_rsp_t,
    localparam int unsigned       NCH       = CFG.num_chan,
    localparam int unsigned       NL        = CFG.num_lanes,
    localparam int unsigned       IDXW      = (NCH > 1) ? $clog2(NCH) : 1,
    localparam int unsigned       GW        = acg_pkg::GEN_W
) (
    // Clock and reset
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // Host command (channel window CMD)
    input  logic                                              op_valid_i,
    input  logic                         [IDXW-1:0]           op_chan_i,
    input  acg_chan_pkg::acg_chan_cmd_e                       op_cmd_i,
    output logic                                              op_done_o,
    output logic                                              op_err_o,
    // Handover (job queue)
    input  logic                                              ho_valid_i,
    output logic                                              ho_ready_o,
    input  logic                         [     7:0]           ho_job_i,
    input  logic                                              ho_en_i,
    input  logic                                              ho_block_i,
    output ho_rsp_t                                           ho_rsp_o,
    // Initialization sequencer
    input  logic                                              init_busy_i,
    output logic                                              init_req_o,
    output acg_chan_pkg::acg_init_kind_e                      init_kind_o,
    output logic                         [IDXW-1:0]           init_chan_o,
    output logic                         [  GW-1:0]           init_gen_o,
    input  logic                                              init_done_i,
    input  chan_ev_t                                          init_ev_i,
    output logic                                              init_done_ack_o,
    // Scheduler status and events
    input  logic                         [ NCH-1:0]           sched_idle_i,
    output logic                                              ev_valid_o,
    output chan_ev_t                                          ev_o,
    input  logic                                              ev_ready_i,
    // Configuration check of each shadow bank
    input  logic                         [ NCH-1:0]           shadow_ok_i,
    // Flag updates
    input  logic                                              cap_valid_i,
    input  logic                         [IDXW-1:0]           cap_chan_i,
    input  logic                                              ovr_valid_i,
    input  logic                         [IDXW-1:0]           ovr_chan_i,
    input  logic                         [  NL-1:0]           apply_clr_i,
    input  logic                         [  NL-1:0][IDXW-1:0] apply_chan_i,
    input  logic                         [  NL-1:0]           apply_err_i,
    input  logic                                              shadow_err_i,
    input  logic                         [IDXW-1:0]           shadow_err_chan_i,
    input  logic                                              w1c_valid_i,
    input  logic                         [IDXW-1:0]           w1c_chan_i,
    input  logic                         [     3:0]           w1c_mask_i,
    // Per-channel status
    output acg_chan_pkg::acg_chan_st_e   [ NCH-1:0]           st_o,
    output logic                         [ NCH-1:0][     1:0] owner_o,
    output logic                         [ NCH-1:0][  GW-1:0] gen_o,
    output logic                         [ NCH-1:0]           upd_pending_o,
    output logic                         [ NCH-1:0]           apply_o,
    output logic                         [ NCH-1:0][     3:0] sticky_o,
    output logic                         [ NCH-1:0]           free_o,
    output logic                         [ NCH-1:0]           run_o,
    output logic                         [    31:0]           ho_count_o,
    output logic                         [    31:0]           ho_fail_o
);

  import acg_pkg::*;
  import acg_chan_pkg::*;

  // Sticky status bits
  localparam int unsigned S_START_ERR = 0;
  localparam int unsigned S_SHADOW_ERR = 1;
  localparam int unsigned S_CFG_ERR = 2;
  localparam int unsigned S_OVERRUN = 3;
  // Cycles a STOPPING completion waits after its stop event left: the event is registered
  // here and in the scheduler, and idle_o follows the scheduler's state register.
  localparam logic [2:0] STOP_GUARD = 3'd4;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_chan_own: invalid configuration");
  end

  acg_chan_st_e [ NCH-1:0]         st_q;
  acg_chan_st_e [ NCH-1:0]         st_d;
  logic         [ NCH-1:0][   1:0] owner_q;
  logic         [ NCH-1:0][   1:0] owner_d;
  logic         [ NCH-1:0][GW-1:0] gen_q;
  logic         [ NCH-1:0][GW-1:0] gen_d;
  logic         [ NCH-1:0]         upd_q;
  logic         [ NCH-1:0]         apply_q;
  logic         [ NCH-1:0][   3:0] sticky_q;
  logic         [ NCH-1:0]         ovr_pend_q;
  logic         [ NCH-1:0]         release_q;
  logic         [ NCH-1:0]         ret_ovr_q;
  logic         [ NCH-1:0]         free;
  logic         [ NCH-1:0]         free_gnt;
  logic         [IDXW-1:0]         free_idx;
  logic         [  GW-1:0]         free_gen;
  logic         [ NCH-1:0]         stop_cand;
  logic         [ NCH-1:0]         stop_gnt;
  logic         [IDXW-1:0]         stop_idx;
  logic         [ NCH-1:0]         ovr_cand;
  logic         [ NCH-1:0]         ovr_gnt;
  logic         [IDXW-1:0]         ovr_idx;
  logic         [ NCH-1:0]         stop_cand_q;
  logic         [ NCH-1:0]         ovr_cand_q;
  logic                            ev_full_q;
  chan_ev_t                        ev_q;
  logic         [     2:0]         guard_q;

  // Operation of this cycle
  typedef enum logic [2:0] {
    OP_NONE,
    OP_HOST,
    OP_HO,
    OP_INIT_DONE,
    OP_STOP_DONE,
    OP_OVR_DONE
  } op_sel_e;

  op_sel_e      op_sel;
  logic         host_apply;
  logic         host_err;
  logic         host_init;
  logic         host_stop_ev;
  logic         ho_apply;
  logic         ho_ok;
  logic         ev_push;
  chan_ev_t     ev_new;
  acg_chan_st_e op_st;
  logic         op_ok_cfg;

  // ------------------------------------------------------------------------------------------
  // Candidates of the internal completions and the free pool
  // ------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned c = 0; c < NCH; c++) begin
      free[c]      = (st_q[c] == CH_FREE);
      stop_cand[c] = (st_q[c] == CH_STOPPING) && sched_idle_i[c];
      ovr_cand[c]  = (st_q[c] == CH_RUN) && ovr_pend_q[c] && sched_idle_i[c];
    end
  end

  // The completion candidates are registered (one cycle late is harmless: a completion only
  // becomes possible, never impossible, except through an operation of this arbiter, which is
  // rechecked live below).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_cand_q <= '0;
      ovr_cand_q  <= '0;
    end else begin
      stop_cand_q <= stop_cand;
      ovr_cand_q  <= ovr_cand;
    end
  end

  acg_arb_fixed #(
      .N(NCH)
  ) u_free_enc (
      .req_i    (free),
      .gnt_o    (free_gnt),
      .gnt_idx_o(free_idx)
  );

  acg_arb_fixed #(
      .N(NCH)
  ) u_stop_enc (
      .req_i    (stop_cand_q & stop_cand),
      .gnt_o    (stop_gnt),
      .gnt_idx_o(stop_idx)
  );

  acg_arb_fixed #(
      .N(NCH)
  ) u_ovr_enc (
      .req_i    (ovr_cand_q & ovr_cand),
      .gnt_o    (ovr_gnt),
      .gnt_idx_o(ovr_idx)
  );

  // ------------------------------------------------------------------------------------------
  // Host command decision
  // ------------------------------------------------------------------------------------------
  assign op_st     = st_q[op_chan_i];
  assign op_ok_cfg = shadow_ok_i[op_chan_i];

  always_comb begin
    host_apply   = 1'b0;
    host_err     = 1'b0;
    host_init    = 1'b0;
    host_stop_ev = 1'b0;
    if (op_valid_i && (op_st != CH_INIT)) begin
      case (op_cmd_i)
        CMD_CLAIM: begin
          host_apply = 1'b1;
          host_err   = (op_st != CH_FREE);
        end
        CMD_RELEASE, CMD_STOP: begin
          // Stopping a running channel needs the event register.
          host_apply   = (op_st != CH_RUN) || !ev_full_q;
          host_stop_ev = (op_st == CH_RUN);
          host_err     = (op_cmd_i == CMD_STOP) && (op_st == CH_FREE);
        end
        CMD_START: begin
          if ((op_st == CH_IDLE) || (op_st == CH_OVERRUN)) begin
            host_init  = op_ok_cfg;
            host_apply = !op_ok_cfg || (!init_busy_i && !ev_full_q);
            host_err   = !op_ok_cfg;
          end else begin
            host_apply = 1'b1;
            host_err   = 1'b1;
          end
        end
        CMD_UPDATE: begin
          if (op_st == CH_RUN) begin
            host_apply = 1'b1;
          end else if ((op_st == CH_IDLE) || (op_st == CH_OVERRUN)) begin
            host_init  = op_ok_cfg;
            host_apply = !op_ok_cfg || !init_busy_i;
            host_err   = !op_ok_cfg;
          end else begin
            host_apply = 1'b1;
            host_err   = 1'b1;
          end
        end
        default: begin
          host_apply = 1'b1;
          host_err   = 1'b1;
        end
      endcase
    end
  end

  // Handover: only in a cycle the host did not use; refused without a free channel or HO_EN.
  assign ho_ok = ho_en_i && (free != '0);
  assign ho_apply = ho_valid_i && !host_apply && !ho_block_i &&
      (!ho_ok || (!init_busy_i && !ev_full_q));

  always_comb begin
    op_sel = OP_NONE;
    if (host_apply) begin
      op_sel = OP_HOST;
    end else if (ho_apply) begin
      op_sel = OP_HO;
    end else if (init_done_i && !ev_full_q) begin
      op_sel = OP_INIT_DONE;
    end else if ((stop_gnt != '0) && (guard_q == '0) && !ev_full_q) begin
      op_sel = OP_STOP_DONE;
    end else if (ovr_gnt != '0) begin
      op_sel = OP_OVR_DONE;
    end
  end

  assign op_done_o       = host_apply;
  assign op_err_o        = host_err;
  assign ho_ready_o      = ho_apply;
  assign init_done_ack_o = (op_sel == OP_INIT_DONE);

  // The handover's new generation, selected by the one-hot lowest-free grant from the channels'
  // incremented generations (in parallel with the encoder), not through the encoded index: the
  // response is an output port. With no free channel the index is 0, as gnt_idx_o gives.
  always_comb begin
    free_gen = (free == '0) ? gen_q[0] + GW'(1) : '0;
    for (int unsigned c = 0; c < NCH; c++) begin
      if (free_gnt[c]) begin
        free_gen = free_gen | (gen_q[c] + GW'(1));
      end
    end
  end

  always_comb begin
    ho_rsp_o        = '0;
    ho_rsp_o.valid  = ho_apply;
    ho_rsp_o.ok     = ho_ok;
    ho_rsp_o.chan   = CHAN_ID_W'(free_idx);
    ho_rsp_o.gen    = free_gen;
    ho_rsp_o.job_id = ho_job_i;
  end

  // Initialization request
  always_comb begin
    init_req_o  = 1'b0;
    init_kind_o = INIT_START;
    init_chan_o = op_chan_i;
    init_gen_o  = gen_q[op_chan_i] + GW'(1);
    if ((op_sel == OP_HOST) && host_init && !host_err) begin
      init_req_o  = 1'b1;
      init_kind_o = (op_cmd_i == CMD_START) ? INIT_START : INIT_COPY;
      init_gen_o  = (op_cmd_i == CMD_START) ? gen_q[op_chan_i] + GW'(1) : gen_q[op_chan_i];
    end else if ((op_sel == OP_HO) && ho_ok) begin
      init_req_o  = 1'b1;
      init_kind_o = INIT_HO;
      init_chan_o = free_idx;
      init_gen_o  = gen_q[free_idx] + GW'(1);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Events to the scheduler: one register, START at INIT done, STOP at a stop or release in RUN
  // ------------------------------------------------------------------------------------------
  always_comb begin
    ev_push = 1'b0;
    ev_new  = '0;
    if ((op_sel == OP_HOST) && host_stop_ev) begin
      ev_push      = 1'b1;
      ev_new.valid = 1'b1;
      ev_new.kind  = CHEV_STOP;
      ev_new.chan  = CHAN_ID_W'(op_chan_i);
      ev_new.gen   = gen_q[op_chan_i];
    end else if ((op_sel == OP_INIT_DONE) && (init_ev_i.kind == CHEV_START) && init_ev_i.valid)
    begin
      ev_push = 1'b1;
      ev_new  = init_ev_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_full_q <= 1'b0;
      ev_q      <= '0;
      guard_q   <= '0;
    end else begin
      if (ev_push) begin
        ev_full_q <= 1'b1;
        ev_q      <= ev_new;
      end else if (ev_ready_i) begin
        ev_full_q <= 1'b0;
      end
      if (ev_full_q && ev_ready_i && (ev_q.kind == CHEV_STOP)) begin
        guard_q <= STOP_GUARD;
      end else if (guard_q != '0) begin
        guard_q <= guard_q - 3'd1;
      end
    end
  end

  assign ev_valid_o = ev_full_q;
  assign ev_o       = ev_q;

  // ------------------------------------------------------------------------------------------
  // Per-channel state, owner and generation
  // ------------------------------------------------------------------------------------------
  always_comb begin
    st_d    = st_q;
    owner_d = owner_q;
    gen_d   = gen_q;
    case (op_sel)
      OP_HOST: begin
        if (!host_err) begin
          case (op_cmd_i)
            CMD_CLAIM: begin
              st_d[op_chan_i]    = CH_IDLE;
              owner_d[op_chan_i] = OWN_HOST;
            end
            CMD_RELEASE: begin
              if ((op_st == CH_IDLE) || (op_st == CH_OVERRUN)) begin
                st_d[op_chan_i]    = CH_FREE;
                owner_d[op_chan_i] = OWN_NONE;
              end else if (op_st == CH_RUN) begin
                st_d[op_chan_i] = CH_STOPPING;
              end
            end
            CMD_STOP: begin
              if (op_st == CH_RUN) begin
                st_d[op_chan_i] = CH_STOPPING;
              end
            end
            CMD_START: begin
              st_d[op_chan_i]  = CH_INIT;
              gen_d[op_chan_i] = gen_q[op_chan_i] + GW'(1);
            end
            CMD_UPDATE: begin
              if (op_st != CH_RUN) begin
                st_d[op_chan_i] = CH_INIT;
              end
            end
            default: ;
          endcase
        end
      end
      OP_HO: begin
        if (ho_ok) begin
          st_d[free_idx]    = CH_INIT;
          owner_d[free_idx] = OWN_HW;
          gen_d[free_idx]   = gen_q[free_idx] + GW'(1);
        end
      end
      OP_INIT_DONE: begin
        if (init_ev_i.valid) begin
          st_d[IDXW'(init_ev_i.chan)] = CH_RUN;
        end else begin
          st_d[IDXW'(init_ev_i.chan)] = ret_ovr_q[IDXW'(init_ev_i.chan)] ? CH_OVERRUN : CH_IDLE;
        end
      end
      OP_STOP_DONE: begin
        st_d[stop_idx] = release_q[stop_idx] ? CH_FREE : CH_IDLE;
        if (release_q[stop_idx]) begin
          owner_d[stop_idx] = OWN_NONE;
        end
      end
      OP_OVR_DONE: st_d[ovr_idx] = CH_OVERRUN;
      default:     ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q    <= {NCH{CH_FREE}};
      owner_q <= '0;
      gen_q   <= '0;
    end else begin
      st_q    <= st_d;
      owner_q <= owner_d;
      gen_q   <= gen_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Per-channel flags
  // ------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NCH; c++) begin : g_flag
    logic       op_here;
    logic       restart;
    logic       leave_stop;
    logic       apply_clr;
    logic       apply_err;
    logic [3:0] sticky_set;
    logic [3:0] sticky_clr;

    assign op_here = (op_sel == OP_HOST) && !host_err && (32'(op_chan_i) == c);
    // A new generation starts clean: START (through INIT) and a handover.
    assign restart    = (op_here && (op_cmd_i == CMD_START)) ||
        ((op_sel == OP_HO) && ho_ok && (32'(free_idx) == c));
    assign leave_stop = (op_sel == OP_STOP_DONE) && (32'(stop_idx) == c);

    always_comb begin
      apply_clr = 1'b0;
      apply_err = 1'b0;
      for (int unsigned l = 0; l < NL; l++) begin
        if (apply_clr_i[l] && (32'(apply_chan_i[l]) == c)) begin
          apply_clr = 1'b1;
          apply_err = apply_err || apply_err_i[l];
        end
      end
    end

    always_comb begin
      sticky_set = '0;
      sticky_clr = '0;
      if ((op_sel == OP_HOST) && host_err && (32'(op_chan_i) == c)) begin
        sticky_set[S_START_ERR] = (op_cmd_i == CMD_START);
        sticky_set[S_CFG_ERR]   = ((op_cmd_i == CMD_START) || (op_cmd_i == CMD_UPDATE)) &&
            ((op_st == CH_IDLE) || (op_st == CH_OVERRUN)) && !op_ok_cfg;
      end
      sticky_set[S_SHADOW_ERR] = shadow_err_i && (32'(shadow_err_chan_i) == c);
      sticky_set[S_CFG_ERR] = sticky_set[S_CFG_ERR] || apply_err;
      sticky_set[S_OVERRUN]    = ((op_sel == OP_OVR_DONE) && (32'(ovr_idx) == c)) ||
          (leave_stop && ovr_pend_q[c]);
      if (w1c_valid_i && (32'(w1c_chan_i) == c)) begin
        sticky_clr = w1c_mask_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        upd_q[c]      <= 1'b0;
        apply_q[c]    <= 1'b0;
        sticky_q[c]   <= '0;
        ovr_pend_q[c] <= 1'b0;
        release_q[c]  <= 1'b0;
        ret_ovr_q[c]  <= 1'b0;
      end else begin
        // UPD_PENDING: set by CMD.UPDATE in RUN from the next cycle; cleared by the commit
        // (applied or refused), by a new generation and when a stop completes.
        if (restart || leave_stop || apply_clr) begin
          upd_q[c] <= 1'b0;
        end else if (op_here && (op_cmd_i == CMD_UPDATE) && (op_st == CH_RUN)) begin
          upd_q[c] <= 1'b1;
        end
        // APPLY: boundary capture takes UPD_PENDING as registered at the start of the cycle.
        if (restart || leave_stop || apply_clr) begin
          apply_q[c] <= 1'b0;
        end else if (cap_valid_i && (32'(cap_chan_i) == c)) begin
          apply_q[c] <= upd_q[c];
        end
        sticky_q[c] <= sticky_set | (sticky_q[c] & ~sticky_clr);
        // Pending overrun: set by the overrun write-back, cleared when the channel stops.
        if (restart || leave_stop || ((op_sel == OP_OVR_DONE) && (32'(ovr_idx) == c))) begin
          ovr_pend_q[c] <= 1'b0;
        end else if (ovr_valid_i && (32'(ovr_chan_i) == c)) begin
          ovr_pend_q[c] <= 1'b1;
        end
        // A release in RUN or STOPPING frees the channel when the stop completes.
        if (restart || leave_stop) begin
          release_q[c] <= 1'b0;
        end else if (op_here && (op_cmd_i == CMD_RELEASE) &&
                     ((op_st == CH_RUN) || (op_st == CH_STOPPING))) begin
          release_q[c] <= 1'b1;
        end
        // State to return to after an UPDATE outside RUN.
        if (op_here && (op_cmd_i == CMD_UPDATE)) begin
          ret_ovr_q[c] <= (op_st == CH_OVERRUN);
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Counters and outputs
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ho_count_o <= '0;
      ho_fail_o  <= '0;
    end else if (op_sel == OP_HO) begin
      ho_count_o <= ho_count_o + 32'(ho_ok);
      ho_fail_o  <= ho_fail_o + 32'(!ho_ok);
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NCH; c++) begin
      run_o[c] = (st_q[c] == CH_RUN);
    end
  end

  assign st_o          = st_q;
  assign owner_o       = owner_q;
  assign gen_o         = gen_q;
  assign upd_pending_o = upd_q;
  assign apply_o       = apply_q;
  assign sticky_o      = sticky_q;
  assign free_o        = free;

  // Assertions
  // Each property is one expression, so that the same text runs in simulation and in the
  // formal proof (dv/formal/chan_own.sby).
`ifndef SYNTHESIS
  a_free_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_gnt & (free_gnt - NCH'(1))) == '0)
  else $error("acg_chan_own: lowest-free select not one-hot");

  a_free_gen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_gen == gen_q[free_idx] + GW'(1))
  else $error("acg_chan_own: handover generation differs from the lowest free channel's");

  // A handover takes only a FREE channel: a release served first has freed it, a release
  // served later finds it owned by the hardware.
  a_free_is_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(ho_apply && ho_ok) || (st_q[free_idx] == CH_FREE))
  else $error("acg_chan_own: handover took a channel that is not FREE");

  // One ownership operation a cycle: a host command (claim, release, ...) and a handover
  // never both win a cycle.
  a_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(host_apply && ho_apply) && !(host_apply && init_done_ack_o) &&
      !(ho_apply && init_done_ack_o))
  else $error("acg_chan_own: more than one ownership operation in a cycle");

  // No host operation is applied to a channel in INIT (it waits until INIT ends).
  a_host_not_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(host_apply && (op_st == CH_INIT)))
  else $error("acg_chan_own: host operation applied to a channel in INIT");

  a_init_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(init_req_o && init_busy_i))
  else $error("acg_chan_own: initialization requested while busy");

  a_ev_no_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ev_push && ev_full_q))
  else $error("acg_chan_own: event register overwritten");

  // Previous-cycle copies, so that the multi-cycle checks are one expression.
  logic [NCH-1:0]      apply_prev_q;
  logic                cap_valid_prev_q;
  logic [NCH-1:0][1:0] owner_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_prev_q     <= '0;
      cap_valid_prev_q <= 1'b0;
      owner_prev_q     <= '0;
    end else begin
      apply_prev_q     <= apply_q;
      cap_valid_prev_q <= cap_valid_i;
      owner_prev_q     <= owner_q;
    end
  end

  // APPLY is set only at a boundary capture (bits may clear at any time).
  a_apply_at_capture :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (apply_q == apply_prev_q) || cap_valid_prev_q || ((apply_prev_q & ~apply_q) != '0))
  else $error("acg_chan_own: APPLY set outside a boundary capture");

  a_init_done_in_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !init_done_ack_o || (st_q[IDXW'(init_ev_i.chan)] == CH_INIT))
  else $error("acg_chan_own: INIT done for a channel not in INIT");

  for (genvar c = 0; c < NCH; c++) begin : g_chk
    // One owner per channel: none exactly when FREE, else the host or the hardware.
    a_owner_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (st_q[c] == CH_FREE) == (owner_q[c] == OWN_NONE))
    else $error("acg_chan_own: owner and FREE state disagree");

    a_owner_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (owner_q[c] == OWN_NONE) || (owner_q[c] == OWN_HOST) || (owner_q[c] == OWN_HW))
    else $error("acg_chan_own: illegal owner");

    // An owned channel passes to another owner only through FREE.
    a_owner_via_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (owner_prev_q[c] == OWN_NONE) || (owner_q[c] == OWN_NONE) ||
        (owner_q[c] == owner_prev_q[c]))
    else $error("acg_chan_own: owner changed without passing through FREE");

    a_st_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni) st_q[c] <= CH_OVERRUN)
    else $error("acg_chan_own: illegal channel state");
  end
`endif

endmodule
