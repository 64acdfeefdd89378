// acg_qch_ctrl: AMBA Q-Channel device interface and quiesce sequence, bus domain.
// Function: QREQn (possibly from an asynchronous controller) is synchronized with
//   acg_sync_2ff; a state machine over the Q-Channel interface states (acg_qch_state_e)
//   drives QACCEPTn and QDENY from flops. In Q_REQUEST a phase register runs the quiesce:
//   PH_CORE raises quiesce_core_o and waits for core_done_i; PH_SETTLE waits QCH_SETTLE
//   cycles; PH_DMA raises dma_quiesce_o and accepts (Q_STOPPED) when dma_idle_i is high.
//   Every cycle of Q_REQUEST it denies on a job running with abort_i low, a ring-full drop
//   pulse of the DMA, or QCH_TMO cycles. Q_EXIT and Q_CONTINUE wait for core_done_i low.
//   QACTIVE is (work_pending_i OR NOT dma_idle_i) registered.
// Latency: QREQn to the state machine 2 bus cycles (synchronizer); outputs 1 cycle after the
//   state decision. An idle block accepts about 30 bus cycles after QREQn falls.
// Handshakes: Q-Channel four-phase handshake (QREQn low -> QACCEPTn low or QDENY high ->
//   QREQn high -> QACCEPTn high or QDENY low). core_done_i, job_running_i and work_pending_i
//   are already synchronized into the bus domain; dma_full_drop_i is a one-cycle pulse.
module acg_qch_ctrl (
    // Bus clock and reset
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    // Q-Channel (QREQn asynchronous, outputs registered)
    input  logic                                                        qreqn_i,
    output logic                                                        qacceptn_o,
    output logic                                                        qdeny_o,
    output logic                                                        qactive_o,
    // Control registers (QCH_CTRL.ABORT, QCH_TMO)
    input  logic                                                        abort_i,
    input  logic                          [acg_regs_pkg::QCH_TMO_W-1:0] tmo_i,
    // Core side (levels synchronized into the bus domain)
    output logic                                                        quiesce_core_o,
    input  logic                                                        core_done_i,
    input  logic                                                        job_running_i,
    input  logic                                                        work_pending_i,
    // DMA side
    output logic                                                        dma_quiesce_o,
    input  logic                                                        dma_idle_i,
    input  logic                                                        dma_full_drop_i,
    // Status for the global registers
    output acg_regs_pkg::acg_qch_status_t                               status_o
);

  import acg_regs_pkg::*;

  typedef logic [QCH_CNT_W-1:0] cnt_t;
  typedef logic [QCH_TMO_W-1:0] tmo_t;
  typedef logic [QCH_SETTLE_W-1:0] settle_t;

  localparam settle_t SETTLE_LAST = settle_t'(QCH_SETTLE - 1);

  logic           qreqn_s;
  acg_qch_state_e state_q;
  acg_qch_state_e state_d;
  acg_qch_phase_e phase_q;
  acg_qch_phase_e phase_d;
  settle_t        settle_q;
  tmo_t           req_cyc_q;
  tmo_t           last_cyc_q;
  logic           qacceptn_q;
  logic           qdeny_q;
  logic           qactive_q;
  logic           quiesce_q;
  logic           dma_quiesce_q;
  cnt_t           deny_cnt_q;
  cnt_t           acc_cnt_q;
  acg_qch_deny_e  deny_cause_q;
  acg_qch_deny_e  cause;
  logic           in_request;
  logic           accept_now;
  logic           deny_start;
  logic           acc_start;

  acg_sync_2ff #(
      .WIDTH    (1),
      .RESET_VAL(1'b1)
  ) u_sync_qreqn (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (qreqn_i),
      .q_o   (qreqn_s)
  );

  // ------------------------------------------------------------------------------------------
  // Deny causes and accept condition, evaluated in every cycle of Q_REQUEST. A deny cause
  // takes precedence over an accept in the same cycle; the causes are ranked job, ring full,
  // timeout (the first one is recorded).
  // ------------------------------------------------------------------------------------------
  assign in_request = (state_q == Q_REQUEST);

  always_comb begin
    cause = QD_NONE;
    if (job_running_i && !abort_i) begin
      cause = QD_JOB;
    end else if (dma_full_drop_i) begin
      cause = QD_RING_FULL;
    end else if (req_cyc_q == tmo_i) begin
      cause = QD_TIMEOUT;
    end
  end

  assign accept_now = (phase_q == PH_DMA) && dma_quiesce_q && dma_idle_i && core_done_i;

  // ------------------------------------------------------------------------------------------
  // Next state. The controller moves QREQn only in Q_RUN (low), Q_STOPPED and Q_DENIED
  // (high); the device moves QACCEPTn in Q_REQUEST and Q_EXIT, QDENY in Q_REQUEST and
  // Q_CONTINUE. Any other QREQn change is a controller fault and is ignored. Q_EXIT and
  // Q_CONTINUE end only once the core has dropped its done level, so that the next request
  // cannot take the done level of this one.
  // ------------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      Q_RUN: begin
        if (!qreqn_s) begin
          state_d = Q_REQUEST;
        end
      end
      Q_REQUEST: begin
        if (cause != QD_NONE) begin
          state_d = Q_DENIED;
        end else if (accept_now) begin
          state_d = Q_STOPPED;
        end
      end
      Q_STOPPED: begin
        if (qreqn_s) begin
          state_d = Q_EXIT;
        end
      end
      Q_EXIT: begin
        if (!core_done_i) begin
          state_d = Q_RUN;
        end
      end
      Q_DENIED: begin
        if (qreqn_s) begin
          state_d = Q_CONTINUE;
        end
      end
      Q_CONTINUE: begin
        if (!core_done_i) begin
          state_d = Q_RUN;
        end
      end
      default: state_d = Q_RUN;
    endcase
  end

  assign deny_start = in_request && (state_d == Q_DENIED);
  assign acc_start  = in_request && (state_d == Q_STOPPED);

  // Phase of the sequence inside Q_REQUEST (PH_CORE outside it)
  always_comb begin
    phase_d = phase_q;
    if (state_d != Q_REQUEST) begin
      phase_d = PH_CORE;
    end else begin
      unique case (phase_q)
        PH_CORE: begin
          if (core_done_i) begin
            phase_d = PH_SETTLE;
          end
        end
        PH_SETTLE: begin
          if (!core_done_i) begin
            phase_d = PH_CORE;
          end else if (settle_q == SETTLE_LAST) begin
            phase_d = PH_DMA;
          end
        end
        PH_DMA:  phase_d = PH_DMA;
        default: phase_d = PH_CORE;
      endcase
    end
  end

  // ------------------------------------------------------------------------------------------
  // State and output registers. Outputs come straight from flops (glitch free towards an
  // asynchronous controller) and are loaded from the next state, so they change in the same
  // cycle as the state.
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= Q_RUN;
      phase_q       <= PH_CORE;
      qacceptn_q    <= 1'b1;
      qdeny_q       <= 1'b0;
      quiesce_q     <= 1'b0;
      dma_quiesce_q <= 1'b0;
    end else begin
      state_q       <= state_d;
      phase_q       <= phase_d;
      qacceptn_q    <= !((state_d == Q_STOPPED) || (state_d == Q_EXIT));
      qdeny_q       <= (state_d == Q_DENIED) || (state_d == Q_CONTINUE);
      quiesce_q     <= (state_d == Q_REQUEST) || (state_d == Q_STOPPED);
      dma_quiesce_q <= ((state_d == Q_REQUEST) && (phase_d == PH_DMA)) || (state_d == Q_STOPPED);
    end
  end

  // Settle counter: cycles in PH_SETTLE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (phase_q != PH_SETTLE) begin
      settle_q <= '0;
    end else if (settle_q != SETTLE_LAST) begin
      settle_q <= settle_q + settle_t'(1);
    end
  end

  // Request duration: 0 in the entry cycle of Q_REQUEST, saturating; kept at the decision.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_cyc_q <= '0;
    end else if (!in_request) begin
      req_cyc_q <= '0;
    end else if (req_cyc_q != '1) begin
      req_cyc_q <= req_cyc_q + tmo_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_cyc_q <= '0;
    end else if (deny_start || acc_start) begin
      last_cyc_q <= req_cyc_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qactive_q <= 1'b0;
    end else begin
      qactive_q <= work_pending_i || !dma_idle_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deny_cnt_q   <= '0;
      deny_cause_q <= QD_NONE;
    end else if (deny_start) begin
      deny_cause_q <= cause;
      if (deny_cnt_q != '1) begin
        deny_cnt_q <= deny_cnt_q + cnt_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_cnt_q <= '0;
    end else if (acc_start && (acc_cnt_q != '1)) begin
      acc_cnt_q <= acc_cnt_q + cnt_t'(1);
    end
  end

  assign qacceptn_o     = qacceptn_q;
  assign qdeny_o        = qdeny_q;
  assign qactive_o      = qactive_q;
  assign quiesce_core_o = quiesce_q;
  assign dma_quiesce_o  = dma_quiesce_q;

  always_comb begin
    status_o             = '0;
    status_o.state       = state_q;
    status_o.qreqn       = qreqn_s;
    status_o.qacceptn    = qacceptn_q;
    status_o.qdeny       = qdeny_q;
    status_o.qactive     = qactive_q;
    status_o.quiesce     = quiesce_q;
    status_o.dma_quiesce = dma_quiesce_q;
    status_o.core_done   = core_done_i;
    status_o.dma_idle    = dma_idle_i;
    status_o.job_running = job_running_i;
    status_o.deny_cause  = deny_cause_q;
    status_o.deny_cnt    = deny_cnt_q;
    status_o.acc_cnt     = acc_cnt_q;
    status_o.req_cycles  = last_cyc_q;
  end

  // Assertions
`ifndef SYNTHESIS
  // Outputs agree with the interface state.
  a_outputs_match_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (qacceptn_q == !((state_q == Q_STOPPED) || (state_q == Q_EXIT))) &&
      (qdeny_q == ((state_q == Q_DENIED) || (state_q == Q_CONTINUE))))
  else $error("acg_qch_ctrl: outputs do not match the state");

  a_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q inside {Q_RUN, Q_REQUEST,
                                                                           Q_STOPPED, Q_EXIT,
                                                                           Q_DENIED, Q_CONTINUE})
  else $error("acg_qch_ctrl: illegal state");

  // QACCEPTn LOW and QDENY HIGH together is not a Q-Channel state.
  a_no_accept_and_deny :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(!qacceptn_o && qdeny_o))
  else $error("acg_qch_ctrl: QACCEPTn low with QDENY high");

  // Previous-cycle copies of the interface signals (reset to their reset values)
  logic qacceptn_prev_q;
  logic qdeny_prev_q;
  logic qreqn_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qacceptn_prev_q <= 1'b1;
      qdeny_prev_q    <= 1'b0;
      qreqn_prev_q    <= 1'b1;
    end else begin
      qacceptn_prev_q <= qacceptn_o;
      qdeny_prev_q    <= qdeny_o;
      qreqn_prev_q    <= qreqn_s;
    end
  end

  // Device handshake rules, on the device's view of QREQn.
  a_accept_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!qacceptn_prev_q && qacceptn_o) |-> qreqn_prev_q)
  else $error("acg_qch_ctrl: QACCEPTn rose while QREQn low");

  a_accept_fall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (qacceptn_prev_q && !qacceptn_o) |-> (!qreqn_prev_q && !qdeny_prev_q))
  else $error("acg_qch_ctrl: QACCEPTn fell without a quiesce request");

  a_deny_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!qdeny_prev_q && qdeny_o) |-> (!qreqn_prev_q && qacceptn_prev_q))
  else $error("acg_qch_ctrl: QDENY rose without a quiesce request");

  a_deny_fall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (qdeny_prev_q && !qdeny_o) |-> qreqn_prev_q)
  else $error("acg_qch_ctrl: QDENY fell while QREQn low");

  a_one_output_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !((qacceptn_o != qacceptn_prev_q) && (qdeny_o != qdeny_prev_q)))
  else $error("acg_qch_ctrl: QACCEPTn and QDENY changed together");

  // Controller rules as the device sees them: QREQn falls only in Q_RUN and rises only in
  // Q_STOPPED or Q_DENIED.
  a_ctrl_req_fall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (qreqn_prev_q && !qreqn_s) |-> (qacceptn_prev_q && !qdeny_prev_q))
  else $error("acg_qch_ctrl: controller lowered QREQn outside Q_RUN");

  a_ctrl_req_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!qreqn_prev_q && qreqn_s) |-> (!qacceptn_prev_q || qdeny_prev_q))
  else $error("acg_qch_ctrl: controller raised QREQn before QACCEPTn low or QDENY high");
  // Sequence: the core request is high exactly in Q_REQUEST and Q_STOPPED, the DMA request
  // exactly in PH_DMA and Q_STOPPED, and the device stops only with the DMA idle and the core
  // done.
  a_core_req_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      quiesce_q == ((state_q == Q_REQUEST) || (state_q == Q_STOPPED)))
  else $error("acg_qch_ctrl: core quiesce request does not match the state");

  a_dma_req_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_quiesce_q == (((state_q == Q_REQUEST) && (phase_q == PH_DMA)) ||
                        (state_q == Q_STOPPED)))
  else $error("acg_qch_ctrl: DMA drain request does not match the state and phase");

  a_phase_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !in_request |-> (phase_q == PH_CORE))
  else $error("acg_qch_ctrl: quiesce phase outside Q_REQUEST");

  a_stop_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acc_start |-> (dma_quiesce_q && dma_idle_i && core_done_i && (cause == QD_NONE)))
  else $error("acg_qch_ctrl: stopped without the DMA drained and the core done");

  a_deny_has_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) deny_start |-> (cause != QD_NONE))
  else $error("acg_qch_ctrl: denied without a cause");

`endif

endmodule
