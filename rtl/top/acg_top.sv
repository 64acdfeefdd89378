// acg_top: Acadia-GNSS baseband top level.
// Function: instantiates and connects the units: reset synchronizers, sample time base and one
//   front-end conditioner per RF port (sample clock); band buffers, correlator lanes with
//   their code generators, memory-code RAM, channel state, scheduler, loop engine,
//   acquisition engine and job queue (core clock); register block, interrupt and Q-Channel
//   controllers and the results DMA (bus clock, record staging in the core clock); the
//   register-port demultiplexers of the sample and core domains; one acg_clock_gate per unit
//   instance driven by CG_EN (test mode forces every gate open) and the core-domain power
//   controller acg_pwr_core (duty-cycled idle, core side of the quiesce). No logic beyond
//   wiring, apart from the registered lane enables of the scheduler.
// Latency: see the units.
// Handshakes: AXI4-Lite subordinate (axil_*), AXI4 write manager (axi_*), AMBA Q-Channel,
//   RF sample ports (valid only, never back-pressured), level interrupts irq_o indexed by
//   acg_pkg::acg_irq_e.
// Clocks: clk_smp_i, clk_core_i and clk_bus_i are asynchronous to each other; each has an
//   active-low asynchronous reset released through acg_reset_sync in its own domain.
`ifndef ACG_CFG
`define ACG_CFG acg_pkg::ACG_CFG_MAIN
`endif
`default_nettype none
module acg_top #(
    parameter acg_pkg::acg_cfg_t CFG        = `ACG_CFG,
    parameter type               axil_req_t = acg_pkg::acg_axil_req_t,
    parameter type               axil_rsp_t = acg_pkg::acg_axil_rsp_t,
    parameter type               axi_req_t  = acg_pkg::acg_axi_req_t,
    parameter type               axi_rsp_t  = acg_pkg::acg_axi_rsp_t
) (
    // Clocks, asynchronous resets (active low) and test mode
    input  logic                                  clk_smp_i,
    input  logic                                  rst_smp_ni,
    input  logic                                  clk_core_i,
    input  logic                                  rst_core_ni,
    input  logic                                  clk_bus_i,
    input  logic                                  rst_bus_ni,
    input  logic                                  test_mode_i,
    // RF sample ports (sample clock): valid, sign/magnitude I and Q
    input  logic      [   CFG.num_ports-1:0]      rf_valid_i,
    input  logic      [   CFG.num_ports-1:0][3:0] rf_i_i,
    input  logic      [   CFG.num_ports-1:0][3:0] rf_q_i,
    // AXI4-Lite subordinate (bus clock)
    input  axil_req_t                             axil_req_i,
    output axil_rsp_t                             axil_rsp_o,
    // AXI4 write manager (bus clock)
    output axi_req_t                              axi_req_o,
    input  axi_rsp_t                              axi_rsp_i,
    // Time-capture strobe from the SoC timebase (asynchronous)
    input  logic                                  time_capture_i,
    // AMBA Q-Channel (QREQn asynchronous; outputs on the bus clock)
    input  logic                                  qreqn_i,
    output logic                                  qacceptn_o,
    output logic                                  qdeny_o,
    output logic                                  qactive_o,
    // Level interrupts (bus clock), indexed by acg_pkg::acg_irq_e
    output logic      [acg_pkg::NUM_IRQ-1:0]      irq_o
);

  import acg_pkg::*;

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NUM_RD = CFG.num_lanes + 2;
  // Sample domain register targets: one per port, then the time base
  localparam int unsigned N_SMP_TGT = NP + 1;
  localparam int unsigned NL = CFG.num_lanes;
  localparam int unsigned NCH = CFG.num_chan;
  localparam logic [REG_ADDR_W-1:0] RA_FE_BASE = 20'h1_0000;
  localparam logic [REG_ADDR_W-1:0] RA_FE_STRIDE = 20'h0_1000;
  localparam logic [REG_ADDR_W-1:0] RA_TIMEBASE_BASE = 20'h1_8000;
  // Core domain register targets (byte address ranges, inclusive)
  localparam int unsigned CT_SBUF = 0;
  localparam int unsigned CT_CHAN = 1;
  localparam int unsigned CT_SCHED = 2;
  localparam int unsigned CT_CODE = 3;
  localparam int unsigned CT_TRK = 4;
  localparam int unsigned CT_LOCK = 5;
  localparam int unsigned CT_ACQ = 6;
  localparam int unsigned CT_JOBQ = 7;
  localparam int unsigned CT_SNAP = 8;
  localparam int unsigned CT_PWR = 9;
  localparam int unsigned N_CORE_TGT = 10;
  // The sample buffer's window is 0x20000 - 0x3FFFF: its own registers in the first 4 KiB,
  // snapshot capture in the next 4 KiB, the rest unmapped.
  localparam logic [REG_ADDR_W-1:0] RA_SBUF_BASE = 20'h2_0000;
  localparam logic [REG_ADDR_W-1:0] RA_SBUF_LAST = 20'h2_0FFF;
  localparam logic [REG_ADDR_W-1:0] RA_SNAP_BASE =
      RA_SBUF_BASE + REG_ADDR_W'(acg_sbuf_pkg::SNAP_REG_OFFSET);
  localparam logic [REG_ADDR_W-1:0] RA_SNAP_LAST = 20'h2_1FFF;
  localparam logic [REG_ADDR_W-1:0] RA_CHAN_BASE = 20'h4_0000;
  localparam logic [REG_ADDR_W-1:0] RA_CHAN_LAST = 20'h4_FFFF;
  localparam logic [REG_ADDR_W-1:0] RA_SCHED_BASE = 20'h6_0000;
  localparam logic [REG_ADDR_W-1:0] RA_SCHED_LAST = 20'h6_0FFF;
  localparam logic [REG_ADDR_W-1:0] RA_PWR_BASE = 20'h6_1000;
  localparam logic [REG_ADDR_W-1:0] RA_PWR_LAST = 20'h6_1FFF;
  localparam logic [REG_ADDR_W-1:0] RA_CODE_BASE = 20'h8_0000;
  localparam logic [REG_ADDR_W-1:0] RA_CODE_LAST = 20'h8_FFFF;
  localparam logic [REG_ADDR_W-1:0] RA_TRK_BASE = 20'h9_0000;
  localparam logic [REG_ADDR_W-1:0] RA_TRK_LAST = 20'h9_7FFF;
  localparam logic [REG_ADDR_W-1:0] RA_LOCK_BASE = 20'h9_8000;
  localparam logic [REG_ADDR_W-1:0] RA_LOCK_LAST = 20'h9_FFFF;
  localparam logic [REG_ADDR_W-1:0] RA_ACQ_BASE = 20'h7_0000;
  localparam logic [REG_ADDR_W-1:0] RA_ACQ_LAST = 20'h7_7FFF;
  localparam logic [REG_ADDR_W-1:0] RA_JOBQ_BASE = 20'h7_8000;
  localparam logic [REG_ADDR_W-1:0] RA_JOBQ_LAST = 20'h7_FFFF;
  localparam logic [N_CORE_TGT-1:0][REG_ADDR_W-1:0] CORE_BASES = {
    RA_PWR_BASE,
    RA_SNAP_BASE,
    RA_JOBQ_BASE,
    RA_ACQ_BASE,
    RA_LOCK_BASE,
    RA_TRK_BASE,
    RA_CODE_BASE,
    RA_SCHED_BASE,
    RA_CHAN_BASE,
    RA_SBUF_BASE
  };
  localparam logic [N_CORE_TGT-1:0][REG_ADDR_W-1:0] CORE_LASTS = {
    RA_PWR_LAST,
    RA_SNAP_LAST,
    RA_JOBQ_LAST,
    RA_ACQ_LAST,
    RA_LOCK_LAST,
    RA_TRK_LAST,
    RA_CODE_LAST,
    RA_SCHED_LAST,
    RA_CHAN_LAST,
    RA_SBUF_LAST
  };

  typedef logic [N_SMP_TGT-1:0][REG_ADDR_W-1:0] smp_ranges_t;

  // Coverage exclusion: the two functions below are constant functions, evaluated only at
  // elaboration for the address-decode parameters; no simulation runs them.
  // verilator coverage_off
  function automatic smp_ranges_t smp_bases();
    smp_ranges_t r;
    for (int unsigned p = 0; p < NP; p++) begin
      r[p] = RA_FE_BASE + REG_ADDR_W'(p) * RA_FE_STRIDE;
    end
    r[NP] = RA_TIMEBASE_BASE;
    return r;
  endfunction

  function automatic smp_ranges_t smp_lasts();
    smp_ranges_t r;
    for (int unsigned t = 0; t < N_SMP_TGT; t++) begin
      r[t] = smp_bases() [t] + RA_FE_STRIDE - 20'h1;
    end
    return r;
  endfunction
  // verilator coverage_on

  // ------------------------------------------------------------------------------------------
  // Reset synchronizers
  // ------------------------------------------------------------------------------------------
  logic rst_smp_n;
  logic rst_core_n;
  logic rst_bus_n;

  acg_reset_sync u_rst_smp (
      .clk_i      (clk_smp_i),
      .rst_ni     (rst_smp_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_smp_n)
  );

  acg_reset_sync u_rst_core (
      .clk_i      (clk_core_i),
      .rst_ni     (rst_core_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_core_n)
  );

  acg_reset_sync u_rst_bus (
      .clk_i      (clk_bus_i),
      .rst_ni     (rst_bus_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_bus_n)
  );

  // ------------------------------------------------------------------------------------------
  // Register block, interrupt controller, Q-Channel (bus domain)
  // ------------------------------------------------------------------------------------------
  acg_reg_req_t                          smp_reg_req;
  acg_reg_rsp_t                          smp_reg_rsp;
  acg_reg_req_t                          core_reg_req;
  acg_reg_rsp_t                          core_reg_rsp;
  acg_reg_req_t                          dma_reg_req;
  acg_reg_rsp_t                          dma_reg_rsp;
  logic         [         IRQ_SRC_W-1:0] irq_evt_bus;
  logic         [         IRQ_SRC_W-1:0] irq_evt_core;
  logic         [         IRQ_SRC_W-1:0] irq_evt_smp;
  logic                                  dma_quiesce;
  logic                                  dma_idle;
  logic                                  dma_full_drop;
  logic                                  quiesce_core;
  logic                                  quiesce_done;
  logic                                  work_pending;
  logic                                  job_running;
  logic         [acg_regs_pkg::CG_W-1:0] cg_en;
  logic                                  cg_dma_core;
  logic                                  quiesce_abort;
  logic                                  dma_cg_idle;
  logic                                  dma_core_busy;
  logic                                  dma_rec_valid;

  acg_regs #(
      .CFG       (CFG),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t),
      .reg_req_t (acg_reg_req_t),
      .reg_rsp_t (acg_reg_rsp_t)
  ) u_regs (
      .clk_bus_i      (clk_bus_i),
      .rst_bus_ni     (rst_bus_n),
      .clk_smp_i      (clk_smp_i),
      .rst_smp_ni     (rst_smp_n),
      .clk_core_i     (clk_core_i),
      .rst_core_ni    (rst_core_n),
      .axil_req_i     (axil_req_i),
      .axil_rsp_o     (axil_rsp_o),
      .smp_reg_req_o  (smp_reg_req),
      .smp_reg_rsp_i  (smp_reg_rsp),
      .core_reg_req_o (core_reg_req),
      .core_reg_rsp_i (core_reg_rsp),
      .dma_reg_req_o  (dma_reg_req),
      .dma_reg_rsp_i  (dma_reg_rsp),
      .irq_evt_bus_i  (irq_evt_bus),
      .irq_evt_core_i (irq_evt_core),
      .irq_evt_smp_i  (irq_evt_smp),
      .irq_o          (irq_o),
      .test_mode_i    (test_mode_i),
      .qreqn_i        (qreqn_i),
      .qacceptn_o     (qacceptn_o),
      .qdeny_o        (qdeny_o),
      .qactive_o      (qactive_o),
      .quiesce_core_o (quiesce_core),
      .quiesce_abort_o(quiesce_abort),
      .quiesce_done_i (quiesce_done),
      .work_pending_i (work_pending),
      .job_running_i  (job_running),
      .dma_quiesce_o  (dma_quiesce),
      .dma_idle_i     (dma_idle),
      .dma_full_drop_i(dma_full_drop),
      .dma_cg_idle_i  (dma_cg_idle),
      .dma_core_busy_i(dma_core_busy),
      .dma_rec_valid_i(dma_rec_valid),
      .cg_en_o        (cg_en),
      .cg_dma_core_o  (cg_dma_core)
  );

  // ------------------------------------------------------------------------------------------
  // Unit clock gates (power chapter, Clock gates). Each enable arrives synchronized into its
  // gate's domain; test mode opens every gate. The time base, the channel unit, the
  // scheduler, the memory-code RAM, the register decoders and the register block are never
  // gated.
  // ------------------------------------------------------------------------------------------
  localparam int unsigned CGB_FE = acg_regs_pkg::CGB_FE;
  localparam int unsigned CGB_SBUF = acg_regs_pkg::CGB_SBUF;
  localparam int unsigned CGB_LANE = acg_regs_pkg::CGB_LANE;
  localparam int unsigned CGB_ACQ = acg_regs_pkg::CGB_ACQ;
  localparam int unsigned CGB_TRK = acg_regs_pkg::CGB_TRK;
  localparam int unsigned CGB_DMA = acg_regs_pkg::CGB_DMA;

  logic [CFG.num_ports-1:0] clk_fe_g;
  logic [CFG.num_lanes-1:0] clk_lane_g;
  logic                     clk_sbuf_g;
  logic                     clk_acq_g;
  logic                     clk_jobq_g;
  logic                     clk_trk_g;
  logic                     clk_dma_core_g;
  logic                     clk_dma_bus_g;

  for (genvar p = 0; p < CFG.num_ports; p++) begin : g_cg_fe
    acg_clock_gate u_cg (
        .clk_i    (clk_smp_i),
        .en_i     (cg_en[CGB_FE]),
        .test_en_i(test_mode_i),
        .clk_o    (clk_fe_g[p])
    );
  end

  // A lane's clock (with its code generator) also stops while the scheduler is parked for a
  // duty-cycle idle or a quiesce (lane_clk_en from acg_pwr_core). A lane whose CG_EN bit is 0
  // gets no new grant from the scheduler; its gate stays open while the lane still has work
  // (active_o) or a grant is offered to it, so the slot in progress completes before the
  // clock stops. Every term is a core-domain flop or logic of flops of the lane, settled in
  // the gate's low phase. The scheduler's lane enables are the CG_EN lane bits, or all ones
  // in test mode (every gate open: test_mode_i is static), registered so that no primary
  // input reaches the scheduler's eligibility logic combinationally; they follow CG_EN one
  // cycle after the gates do, and a grant offered in that cycle keeps its gate open.
  logic                     lane_clk_en;
  logic [CFG.num_lanes-1:0] lane_active;
  logic [CFG.num_lanes-1:0] lane_grant_valid;
  logic [CFG.num_lanes-1:0] lane_cg_en;
  logic [CFG.num_lanes-1:0] sched_lane_en;

  always_ff @(posedge clk_core_i or negedge rst_core_n) begin
    if (!rst_core_n) begin
      sched_lane_en <= '1;
    end else begin
      sched_lane_en <= cg_en[CGB_LANE+:CFG.num_lanes] | {CFG.num_lanes{test_mode_i}};
    end
  end

  for (genvar l = 0; l < CFG.num_lanes; l++) begin : g_cg_lane
    assign lane_cg_en[l] = (cg_en[CGB_LANE+l] & lane_clk_en) | lane_active[l] | lane_grant_valid[l];

    acg_clock_gate u_cg (
        .clk_i    (clk_core_i),
        .en_i     (lane_cg_en[l]),
        .test_en_i(test_mode_i),
        .clk_o    (clk_lane_g[l])
    );
  end

  acg_clock_gate u_cg_sbuf (
      .clk_i    (clk_core_i),
      .en_i     (cg_en[CGB_SBUF]),
      .test_en_i(test_mode_i),
      .clk_o    (clk_sbuf_g)
  );

  acg_clock_gate u_cg_acq (
      .clk_i    (clk_core_i),
      .en_i     (cg_en[CGB_ACQ]),
      .test_en_i(test_mode_i),
      .clk_o    (clk_acq_g)
  );

  acg_clock_gate u_cg_jobq (
      .clk_i    (clk_core_i),
      .en_i     (cg_en[CGB_ACQ]),
      .test_en_i(test_mode_i),
      .clk_o    (clk_jobq_g)
  );

  acg_clock_gate u_cg_trk (
      .clk_i    (clk_core_i),
      .en_i     (cg_en[CGB_TRK]),
      .test_en_i(test_mode_i),
      .clk_o    (clk_trk_g)
  );

  acg_clock_gate u_cg_dma_core (
      .clk_i    (clk_core_i),
      .en_i     (cg_dma_core),
      .test_en_i(test_mode_i),
      .clk_o    (clk_dma_core_g)
  );

  acg_clock_gate u_cg_dma_bus (
      .clk_i    (clk_bus_i),
      .en_i     (cg_en[CGB_DMA]),
      .test_en_i(test_mode_i),
      .clk_o    (clk_dma_bus_g)
  );

  // ------------------------------------------------------------------------------------------
  // Sample domain: register demultiplexer, time base, front-end conditioners
  // ------------------------------------------------------------------------------------------
  acg_reg_req_t               smp_tgt_req   [N_SMP_TGT];
  acg_reg_rsp_t               smp_tgt_rsp   [N_SMP_TGT];
  logic          [TIME_W-1:0] smp_time;
  logic                       tcap_valid;
  logic          [TIME_W-1:0] tcap_time;
  logic          [    NP-1:0] fe_drop_evt;
  logic          [    NP-1:0] fe_intf_evt;
  logic          [    NP-1:0] fe_spec_valid;
  logic          [    NP-1:0] fe_spec_ready;
  acg_rec_beat_t [    NP-1:0] fe_spec;
  logic          [    NP-1:0] fe_word_valid;
  logic          [    NP-1:0] fe_word_ready;
  acg_sword_t    [    NP-1:0] fe_word;

  acg_reg_demux #(
      .N        (N_SMP_TGT),
      .BASES    (smp_bases()),
      .LASTS    (smp_lasts()),
      .reg_req_t(acg_reg_req_t),
      .reg_rsp_t(acg_reg_rsp_t)
  ) u_smp_demux (
      .clk_i (clk_smp_i),
      .rst_ni(rst_smp_n),
      .req_i (smp_reg_req),
      .rsp_o (smp_reg_rsp),
      .req_o (smp_tgt_req),
      .rsp_i (smp_tgt_rsp)
  );

  acg_timebase #(
      .req_t(acg_reg_req_t),
      .rsp_t(acg_reg_rsp_t),
      .BASE (RA_TIMEBASE_BASE)
  ) u_timebase (
      .clk_i      (clk_smp_i),
      .rst_ni     (rst_smp_n),
      .tcap_i     (time_capture_i),
      .time_o     (smp_time),
      .cap_valid_o(tcap_valid),
      .cap_time_o (tcap_time),
      .reg_req_i  (smp_tgt_req[NP]),
      .reg_rsp_o  (smp_tgt_rsp[NP])
  );

  for (genvar p = 0; p < NP; p++) begin : g_fe
    acg_fe #(
        .CFG  (CFG),
        .req_t(acg_reg_req_t),
        .rsp_t(acg_reg_rsp_t),
        .BASE (RA_FE_BASE + REG_ADDR_W'(p) * RA_FE_STRIDE)
    ) u_fe (
        .clk_i       (clk_fe_g[p]),
        .rst_ni      (rst_smp_n),
        .rf_valid_i  (rf_valid_i[p]),
        .rf_i_i      (rf_i_i[p]),
        .rf_q_i      (rf_q_i[p]),
        .time_i      (smp_time),
        .reg_req_i   (smp_tgt_req[p]),
        .reg_rsp_o   (smp_tgt_rsp[p]),
        .drop_evt_o  (fe_drop_evt[p]),
        .intf_evt_o  (fe_intf_evt[p]),
        .core_clk_i  (clk_core_i),
        .core_rst_ni (rst_core_n),
        .word_valid_o(fe_word_valid[p]),
        .word_o      (fe_word[p]),
        .word_ready_i(fe_word_ready[p]),
        .spec_valid_o(fe_spec_valid[p]),
        .spec_o      (fe_spec[p]),
        .spec_ready_i(fe_spec_ready[p])
    );
  end

  // The ports' spectrum-dump beats are merged onto ring 3 by acg_sbuf_spec (core domain).

  always_comb begin : p_irq_evt_smp
    irq_evt_smp                   = '0;
    irq_evt_smp[IRQB_FE_DROP+:NP] = fe_drop_evt;
    irq_evt_smp[IRQB_FE_INTF+:NP] = fe_intf_evt;
  end

  // ------------------------------------------------------------------------------------------
  // Core domain: register demultiplexer, band buffers
  // ------------------------------------------------------------------------------------------
  acg_reg_req_t                            core_tgt_req     [N_CORE_TGT];
  acg_reg_rsp_t                            core_tgt_rsp     [N_CORE_TGT];
  acg_sbuf_wstat_t         [       NP-1:0] sbuf_wstat;
  logic                    [   NUM_RD-1:0] sbuf_cmd_valid;
  logic                    [   NUM_RD-1:0] sbuf_cmd_ready;
  acg_sbuf_cmd_t           [   NUM_RD-1:0] sbuf_cmd;
  logic                    [   NUM_RD-1:0] sbuf_cmd_cancel;
  logic                    [   NUM_RD-1:0] sbuf_data_valid;
  logic                    [   NUM_RD-1:0] sbuf_data_ready;
  acg_sbuf_data_t          [   NUM_RD-1:0] sbuf_data;
  acg_sbuf_pkg::sbuf_seg_t [       NP-1:0] sbuf_seg;
  logic                                    sbuf_overrun_evt;
  acg_rec_beat_t                           rec_snap;
  acg_rec_beat_t                           rec_snap_cap;
  logic                                    snap_quiet;
  logic                                    snap_drop;
  // Per-ring staging drop pulses: only snapshot capture counts its dropped records; the
  // other producers leave the count to the DMA's DROP registers.
  // verilator lint_off UNUSEDSIGNAL
  logic                    [DMA_RINGS-1:0] rec_stage_drop;
  // verilator lint_on UNUSEDSIGNAL
  logic                                    rec_drop_evt;
  acg_rec_beat_t                           rec_epoch;

  // Only the acquisition reader cancels its streams (sample-buffer chapter, Read ports).
  assign sbuf_cmd_cancel[NL-1:0] = '0;
  assign sbuf_cmd_cancel[NL+1]   = 1'b0;

  acg_reg_demux #(
      .N        (N_CORE_TGT),
      .BASES    (CORE_BASES),
      .LASTS    (CORE_LASTS),
      .reg_req_t(acg_reg_req_t),
      .reg_rsp_t(acg_reg_rsp_t)
  ) u_core_demux (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_n),
      .req_i (core_reg_req),
      .rsp_o (core_reg_rsp),
      .req_o (core_tgt_req),
      .rsp_i (core_tgt_rsp)
  );

  acg_sbuf #(
      .CFG      (CFG),
      .req_t    (acg_reg_req_t),
      .rsp_t    (acg_reg_rsp_t),
      .BASE_ADDR(RA_SBUF_BASE)
  ) u_sbuf (
      .clk_i        (clk_sbuf_g),
      .rst_ni       (rst_core_n),
      .wr_valid_i   (fe_word_valid),
      .wr_ready_o   (fe_word_ready),
      .wr_word_i    (fe_word),
      .wstat_o      (sbuf_wstat),
      .cmd_valid_i  (sbuf_cmd_valid),
      .cmd_ready_o  (sbuf_cmd_ready),
      .cmd_i        (sbuf_cmd),
      .cmd_cancel_i (sbuf_cmd_cancel),
      .data_valid_o (sbuf_data_valid),
      .data_ready_i (sbuf_data_ready),
      .data_o       (sbuf_data),
      .reg_req_i    (core_tgt_req[CT_SBUF]),
      .reg_rsp_o    (core_tgt_rsp[CT_SBUF]),
      .seg_o        (sbuf_seg),
      .overrun_evt_o(sbuf_overrun_evt)
  );

  // Snapshot capture on read port NL + 1 (port NL is the acquisition engine's, below). Its
  // overrun words raise IRQB_SBUF_OVERRUN through the read port; its records go to ring 3.
  acg_sbuf_snap #(
      .CFG      (CFG),
      .req_t    (acg_reg_req_t),
      .rsp_t    (acg_reg_rsp_t),
      .cmd_t    (acg_sbuf_cmd_t),
      .data_t   (acg_sbuf_data_t),
      .BASE_ADDR(RA_SNAP_BASE)
  ) u_snap (
      .clk_i       (clk_core_i),
      .rst_ni      (rst_core_n),
      .clk_smp_i   (clk_smp_i),
      .rst_smp_ni  (rst_smp_n),
      .cap_valid_i (tcap_valid),
      .cap_time_i  (tcap_time),
      .wstat_i     (sbuf_wstat),
      .seg_i       (sbuf_seg),
      .cmd_valid_o (sbuf_cmd_valid[NL+1]),
      .cmd_ready_i (sbuf_cmd_ready[NL+1]),
      .cmd_o       (sbuf_cmd[NL+1]),
      .data_valid_i(sbuf_data_valid[NL+1]),
      .data_ready_o(sbuf_data_ready[NL+1]),
      .data_i      (sbuf_data[NL+1]),
      .rec_o       (rec_snap_cap),
      .rec_drop_i  (snap_drop),
      .quiet_o     (snap_quiet),
      .reg_req_i   (core_tgt_req[CT_SNAP]),
      .reg_rsp_o   (core_tgt_rsp[CT_SNAP])
  );

  // Spectrum records of the front-end ports share ring 3 with snapshot capture.
  acg_sbuf_spec #(
      .CFG  (CFG),
      .rec_t(acg_rec_beat_t)
  ) u_spec (
      .clk_i       (clk_core_i),
      .rst_ni      (rst_core_n),
      .spec_valid_i(fe_spec_valid),
      .spec_i      (fe_spec),
      .spec_ready_o(fe_spec_ready),
      .snap_rec_i  (rec_snap_cap),
      .snap_quiet_i(snap_quiet),
      .snap_drop_o (snap_drop),
      .rec_o       (rec_snap),
      .rec_drop_i  (rec_stage_drop[RING_SNAP])
  );

  // ------------------------------------------------------------------------------------------
  // Core domain: correlator lanes (each with its code generator) and the memory-code RAM
  // ------------------------------------------------------------------------------------------
  localparam int unsigned CODE_W = acg_codegen_pkg::MEM_WORD_W;
  localparam int unsigned CODE_A_W = $clog2(CFG.code_slots * CFG.code_chips / CODE_W);

  logic             [    NL-1:0]               lane_grant_ready;
  acg_slot_grant_t  [    NL-1:0]               lane_grant;
  acg_slot_done_t   [    NL-1:0]               lane_done;
  logic             [    NL-1:0]               lane_ctx_req_valid;
  logic             [    NL-1:0]               lane_ctx_req_ready;
  acg_ctx_req_t     [    NL-1:0]               lane_ctx_req;
  acg_ctx_beat_t    [    NL-1:0]               lane_ctx_beat;
  logic             [    NL-1:0]               lane_wb_valid;
  logic             [    NL-1:0]               lane_wb_ready;
  acg_ctx_wb_t      [    NL-1:0]               lane_wb;
  logic             [    NL-1:0]               lane_close_valid;
  logic             [    NL-1:0]               lane_close_ready;
  acg_epoch_close_t [    NL-1:0]               lane_close;
  logic             [    NL-1:0]               lane_mem_req;
  logic             [    NL-1:0][CODE_A_W-1:0] lane_mem_addr;
  logic             [    NL-1:0]               lane_mem_gnt;
  logic             [    NL-1:0]               lane_mem_rvalid;
  logic             [CODE_W-1:0]               code_rdata;
  logic             [    NL-1:0]               lane_busy;
  logic             [    NL-1:0]               lane_word;

  for (genvar l = 0; l < NL; l++) begin : g_lane
    acg_lane #(
        .CFG (CFG),
        .LANE(l)
    ) u_lane (
        .clk_i          (clk_lane_g[l]),
        .rst_ni         (rst_core_n),
        .test_en_i      (test_mode_i),
        .grant_valid_i  (lane_grant_valid[l]),
        .grant_ready_o  (lane_grant_ready[l]),
        .grant_i        (lane_grant[l]),
        .done_o         (lane_done[l]),
        .ctx_req_valid_o(lane_ctx_req_valid[l]),
        .ctx_req_ready_i(lane_ctx_req_ready[l]),
        .ctx_req_o      (lane_ctx_req[l]),
        .ctx_beat_i     (lane_ctx_beat[l]),
        .wb_valid_o     (lane_wb_valid[l]),
        .wb_ready_i     (lane_wb_ready[l]),
        .wb_o           (lane_wb[l]),
        .sb_cmd_valid_o (sbuf_cmd_valid[l]),
        .sb_cmd_ready_i (sbuf_cmd_ready[l]),
        .sb_cmd_o       (sbuf_cmd[l]),
        .sb_data_valid_i(sbuf_data_valid[l]),
        .sb_data_ready_o(sbuf_data_ready[l]),
        .sb_data_i      (sbuf_data[l]),
        .close_valid_o  (lane_close_valid[l]),
        .close_ready_i  (lane_close_ready[l]),
        .close_o        (lane_close[l]),
        .mem_req_o      (lane_mem_req[l]),
        .mem_addr_o     (lane_mem_addr[l]),
        .mem_gnt_i      (lane_mem_gnt[l]),
        .mem_rvalid_i   (lane_mem_rvalid[l]),
        .mem_rdata_i    (code_rdata),
        .busy_o         (lane_busy[l]),
        .word_o         (lane_word[l]),
        .active_o       (lane_active[l])
    );
  end

  // Code RAM read clients: the lanes, then the acquisition engine
  logic                acq_mem_req;
  logic [CODE_A_W-1:0] acq_mem_addr;
  logic                acq_mem_gnt;
  logic                acq_mem_rvalid;

  acg_code_ram #(
      .CFG      (CFG),
      .NUM_RD   (NL + 1),
      .req_t    (acg_reg_req_t),
      .rsp_t    (acg_reg_rsp_t),
      .BASE_ADDR(RA_CODE_BASE)
  ) u_code_ram (
      .clk_i      (clk_core_i),
      .rst_ni     (rst_core_n),
      .reg_req_i  (core_tgt_req[CT_CODE]),
      .reg_rsp_o  (core_tgt_rsp[CT_CODE]),
      .rd_req_i   ({acq_mem_req, lane_mem_req}),
      .rd_addr_i  ({acq_mem_addr, lane_mem_addr}),
      .rd_gnt_o   ({acq_mem_gnt, lane_mem_gnt}),
      .rd_rvalid_o({acq_mem_rvalid, lane_mem_rvalid}),
      .rd_rdata_o (code_rdata)
  );

  // ------------------------------------------------------------------------------------------
  // Core domain: channel state, scheduler, loop engine
  // ------------------------------------------------------------------------------------------
  logic                      trk_cfg_rd_valid;
  logic                      trk_cfg_rd_ready;
  acg_cfg_rd_req_t           trk_cfg_rd;
  acg_ctx_beat_t             trk_cfg_rd_beat;
  acg_nco_wb_t               nco_wb;
  acg_chan_ev_t              chan_ev;
  logic            [NCH-1:0] sched_idle;
  logic            [NCH-1:0] chan_run;
  logic                      ho_valid;
  logic                      ho_ready;
  acg_ho_req_t               ho_req;
  acg_ho_rsp_t               ho_rsp;
  logic                      chan_overrun_evt;
  logic                      sched_parked;
  logic                      sched_park;
  logic                      trk_busy;
  logic                      prop_valid;
  logic                      prop_ready;
  acg_prop_req_t             prop_req;
  logic                      prop_busy;
  logic                      prop_err;
  acg_lock_req_t             lock_req;
  acg_lock_rsp_t             lock_rsp;
  logic            [NCH-1:0] pess_lock;
  logic                      lock_evt;

  acg_chan #(
      .CFG      (CFG),
      .req_t    (acg_reg_req_t),
      .rsp_t    (acg_reg_rsp_t),
      .BASE_ADDR(RA_CHAN_BASE)
  ) u_chan (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .ctx_req_valid_i(lane_ctx_req_valid),
      .ctx_req_ready_o(lane_ctx_req_ready),
      .ctx_req_i      (lane_ctx_req),
      .ctx_beat_o     (lane_ctx_beat),
      .wb_valid_i     (lane_wb_valid),
      .wb_ready_o     (lane_wb_ready),
      .wb_i           (lane_wb),
      .cfg_rd_valid_i (trk_cfg_rd_valid),
      .cfg_rd_ready_o (trk_cfg_rd_ready),
      .cfg_rd_i       (trk_cfg_rd),
      .cfg_rd_beat_o  (trk_cfg_rd_beat),
      .nco_wb_i       (nco_wb),
      .chan_ev_o      (chan_ev),
      .sched_idle_i   (sched_idle),
      .ho_valid_i     (ho_valid),
      .ho_ready_o     (ho_ready),
      .ho_i           (ho_req),
      .ho_rsp_o       (ho_rsp),
      .reg_req_i      (core_tgt_req[CT_CHAN]),
      .reg_rsp_o      (core_tgt_rsp[CT_CHAN]),
      .prop_valid_i   (prop_valid),
      .prop_ready_o   (prop_ready),
      .prop_i         (prop_req),
      .prop_busy_o    (prop_busy),
      .prop_err_o     (prop_err),
      .run_o          (chan_run)
  );

  acg_sched #(
      .CFG      (CFG),
      .req_t    (acg_reg_req_t),
      .rsp_t    (acg_reg_rsp_t),
      .BASE_ADDR(RA_SCHED_BASE)
  ) u_sched (
      .clk_i        (clk_core_i),
      .rst_ni       (rst_core_n),
      .wstat_i      (sbuf_wstat),
      .chan_ev_i    (chan_ev),
      .grant_valid_o(lane_grant_valid),
      .grant_ready_i(lane_grant_ready),
      .grant_o      (lane_grant),
      .done_i       (lane_done),
      .nco_wb_i     (nco_wb),
      .lane_en_i    (sched_lane_en),
      .lane_busy_i  (lane_busy),
      .lane_word_i  (lane_word),
      .idle_o       (sched_idle),
      .overrun_evt_o(chan_overrun_evt),
      .park_i       (sched_park),
      .parked_o     (sched_parked),
      .reg_req_i    (core_tgt_req[CT_SCHED]),
      .reg_rsp_o    (core_tgt_rsp[CT_SCHED])
  );

  acg_trk #(
      .CFG         (CFG),
      .req_t       (acg_reg_req_t),
      .rsp_t       (acg_reg_rsp_t),
      .BASE_ADDR   (RA_TRK_BASE),
      .LOCK_PRESENT(1'b1)
  ) u_trk (
      .clk_i         (clk_trk_g),
      .rst_ni        (rst_core_n),
      .close_valid_i (lane_close_valid),
      .close_ready_o (lane_close_ready),
      .close_i       (lane_close),
      .cfg_rd_valid_o(trk_cfg_rd_valid),
      .cfg_rd_ready_i(trk_cfg_rd_ready),
      .cfg_rd_o      (trk_cfg_rd),
      .cfg_rd_beat_i (trk_cfg_rd_beat),
      .nco_wb_o      (nco_wb),
      .lock_req_o    (lock_req),
      .lock_rsp_i    (lock_rsp),
      .pess_lock_i   (pess_lock),
      .rec_o         (rec_epoch),
      .busy_o        (trk_busy),
      .reg_req_i     (core_tgt_req[CT_TRK]),
      .reg_rsp_o     (core_tgt_rsp[CT_TRK])
  );

  // Lock, C/N0 and bit-sync unit: answers every lock request exactly LOCK_LAT cycles later.
  acg_lock #(
      .CFG       (CFG),
      .req_t     (acg_reg_req_t),
      .rsp_t     (acg_reg_rsp_t),
      .lock_req_t(acg_lock_req_t),
      .lock_rsp_t(acg_lock_rsp_t),
      .BASE_ADDR (RA_LOCK_BASE)
  ) u_lock (
      .clk_i      (clk_trk_g),
      .rst_ni     (rst_core_n),
      .lock_req_i (lock_req),
      .lock_rsp_o (lock_rsp),
      .pess_lock_o(pess_lock),
      .run_i      (chan_run),
      .lock_evt_o (lock_evt),
      .reg_req_i  (core_tgt_req[CT_LOCK]),
      .reg_rsp_o  (core_tgt_rsp[CT_LOCK])
  );

  // ------------------------------------------------------------------------------------------
  // Core domain: acquisition engine and job queue
  // ------------------------------------------------------------------------------------------
  logic          acq_job_valid;
  logic          acq_job_ready;
  acg_acq_job_t  acq_job;
  logic          acq_abort;
  logic          acq_res_valid;
  acg_acq_res_t  acq_res;
  acg_rec_beat_t rec_acq;
  acg_rec_beat_t rec_map;
  logic          job_done_evt;
  logic          job_err_evt;
  // Work-pending status of the engine and the queue (power controller)
  logic          acq_busy;
  logic          jobq_busy;
  logic          jobq_pending;
  logic          jobq_quiesce;

  acg_acq #(
      .CFG      (CFG),
      .req_t    (acg_reg_req_t),
      .rsp_t    (acg_reg_rsp_t),
      .cmd_t    (acg_sbuf_cmd_t),
      .data_t   (acg_sbuf_data_t),
      .job_t    (acg_acq_job_t),
      .res_t    (acg_acq_res_t),
      .BASE_ADDR(RA_ACQ_BASE)
  ) u_acq (
      .clk_i          (clk_acq_g),
      .rst_ni         (rst_core_n),
      .sb_cmd_valid_o (sbuf_cmd_valid[NL]),
      .sb_cmd_ready_i (sbuf_cmd_ready[NL]),
      .sb_cmd_o       (sbuf_cmd[NL]),
      .sb_cmd_cancel_o(sbuf_cmd_cancel[NL]),
      .sb_data_valid_i(sbuf_data_valid[NL]),
      .sb_data_ready_o(sbuf_data_ready[NL]),
      .sb_data_i      (sbuf_data[NL]),
      .wstat_i        (sbuf_wstat),
      .mem_req_o      (acq_mem_req),
      .mem_addr_o     (acq_mem_addr),
      .mem_gnt_i      (acq_mem_gnt),
      .mem_rvalid_i   (acq_mem_rvalid),
      .mem_rdata_i    (code_rdata),
      .job_valid_i    (acq_job_valid),
      .job_ready_o    (acq_job_ready),
      .job_i          (acq_job),
      .abort_i        (acq_abort),
      .res_valid_o    (acq_res_valid),
      .res_o          (acq_res),
      .map_o          (rec_map),
      .busy_o         (acq_busy),
      .reg_req_i      (core_tgt_req[CT_ACQ]),
      .reg_rsp_o      (core_tgt_rsp[CT_ACQ])
  );

  acg_jobq #(
      .CFG      (CFG),
      .req_t    (acg_reg_req_t),
      .rsp_t    (acg_reg_rsp_t),
      .job_t    (acg_acq_job_t),
      .res_t    (acg_acq_res_t),
      .ho_req_t (acg_ho_req_t),
      .ho_rsp_t (acg_ho_rsp_t),
      .BASE_ADDR(RA_JOBQ_BASE)
  ) u_jobq (
      .clk_i          (clk_jobq_g),
      .rst_ni         (rst_core_n),
      .job_valid_o    (acq_job_valid),
      .job_ready_i    (acq_job_ready),
      .job_o          (acq_job),
      .abort_o        (acq_abort),
      .res_valid_i    (acq_res_valid),
      .res_i          (acq_res),
      .ho_valid_o     (ho_valid),
      .ho_ready_i     (ho_ready),
      .ho_o           (ho_req),
      .ho_rsp_i       (ho_rsp),
      .rec_o          (rec_acq),
      .job_done_evt_o (job_done_evt),
      .job_err_evt_o  (job_err_evt),
      .quiesce_i      (jobq_quiesce),
      .quiesce_abort_i(quiesce_abort),
      .busy_o         (jobq_busy),
      .pending_o      (jobq_pending),
      .reg_req_i      (core_tgt_req[CT_JOBQ]),
      .reg_rsp_o      (core_tgt_rsp[CT_JOBQ])
  );

  // ------------------------------------------------------------------------------------------
  // Core domain: power controller (duty-cycled tracking idle, quiesce core sequence)
  // ------------------------------------------------------------------------------------------
  // The quiesce request and its abort setting arrive synchronized into the core domain from
  // the register block; the controller's answers are core-domain flops, synchronized there.
  // A job running while the quiesce holds the queue ends only by its result, or by an abort
  // when QCH_CTRL.ABORT is set (the job queue aborts it).
  acg_pwr_core #(
      .CFG      (CFG),
      .req_t    (acg_reg_req_t),
      .rsp_t    (acg_reg_rsp_t),
      .BASE_ADDR(RA_PWR_BASE)
  ) u_pwr_core (
      .clk_i         (clk_core_i),
      .rst_ni        (rst_core_n),
      .reg_req_i     (core_tgt_req[CT_PWR]),
      .reg_rsp_o     (core_tgt_rsp[CT_PWR]),
      .quiesce_req_i (quiesce_core),
      .quiesce_done_o(quiesce_done),
      .work_pending_o(work_pending),
      .job_running_o (job_running),
      .park_o        (sched_park),
      .parked_i      (sched_parked),
      .lane_clk_en_o (lane_clk_en),
      .done_i        (lane_done),
      .wstat_i       (sbuf_wstat),
      .trk_busy_i    (trk_busy),
      .jobq_quiesce_o(jobq_quiesce),
      .jobq_busy_i   (jobq_busy),
      .jobq_pending_i(jobq_pending),
      .acq_busy_i    (acq_busy),
      .run_i         (chan_run),
      .prop_valid_o  (prop_valid),
      .prop_ready_i  (prop_ready),
      .prop_o        (prop_req),
      .prop_busy_i   (prop_busy),
      .prop_err_i    (prop_err)
  );

  always_comb begin : p_irq_evt_core
    irq_evt_core                    = '0;
    irq_evt_core[IRQB_LOCK_CHANGE]  = lock_evt;
    irq_evt_core[IRQB_JOB_DONE]     = job_done_evt;
    irq_evt_core[IRQB_JOB_ERR]      = job_err_evt;
    irq_evt_core[IRQB_SBUF_OVERRUN] = sbuf_overrun_evt;
    irq_evt_core[IRQB_CHAN_OVERRUN] = chan_overrun_evt;
    irq_evt_core[IRQB_REC_DROP]     = rec_drop_evt;
  end

  // ------------------------------------------------------------------------------------------
  // Results DMA (record staging in the core domain, engine in the bus domain)
  // ------------------------------------------------------------------------------------------
  acg_rec_beat_t [DMA_RINGS-1:0] rec;
  logic          [DMA_RINGS-1:0] ring_thresh_evt;
  logic          [DMA_RINGS-1:0] ring_err_evt;

  // Ring 0 carries the loop engine's epoch records, ring 1 the job queue's result records,
  // ring 2 the acquisition engine's correlation-map dumps, ring 3 the snapshot capture's
  // records.
  always_comb begin : p_rec
    rec             = '0;
    rec[RING_EPOCH] = rec_epoch;
    rec[RING_ACQ]   = rec_acq;
    rec[RING_MAP]   = rec_map;
    rec[RING_SNAP]  = rec_snap;
  end

  acg_dma #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .reg_req_t(acg_reg_req_t),
      .reg_rsp_t(acg_reg_rsp_t),
      .BASE     (acg_regs_pkg::RA_DMA_BASE)
  ) u_dma (
      .clk_core_i       (clk_dma_core_g),
      .rst_core_ni      (rst_core_n),
      .rec_i            (rec),
      .rec_drop_evt_o   (rec_drop_evt),
      .stage_drop_o     (rec_stage_drop),
      .rec_valid_o      (dma_rec_valid),
      .core_busy_o      (dma_core_busy),
      .clk_bus_i        (clk_dma_bus_g),
      .rst_bus_ni       (rst_bus_n),
      .reg_req_i        (dma_reg_req),
      .reg_rsp_o        (dma_reg_rsp),
      .axi_req_o        (axi_req_o),
      .axi_rsp_i        (axi_rsp_i),
      .ring_thresh_evt_o(ring_thresh_evt),
      .ring_err_evt_o   (ring_err_evt),
      .quiesce_i        (dma_quiesce),
      .idle_o           (dma_idle),
      .full_drop_o      (dma_full_drop),
      .cg_idle_o        (dma_cg_idle)
  );

  always_comb begin : p_irq_evt_bus
    irq_evt_bus                              = '0;
    irq_evt_bus[IRQB_RING_THRESH+:DMA_RINGS] = ring_thresh_evt;
    irq_evt_bus[IRQB_RING_ERR+:DMA_RINGS]    = ring_err_evt;
  end

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------
  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_top: configuration fails acg_pkg::cfg_ok");
  end
  if (acg_lock_pkg::LOCK_LAT != acg_trk_pkg::LOCK_LAT) begin : g_lock_lat_check
    $error("acg_top: the lock unit's latency differs from the loop engine's LOCK_LAT");
  end

endmodule
`default_nettype wire
