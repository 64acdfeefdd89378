// acg_regs: bus-domain register block: AXI4-Lite subordinate, address decode, register
//   bridges, global registers, interrupt controller and Q-Channel device.
// Function: acg_axil_sub turns AXI4-Lite into one register port; the top-level acg_reg_demux
//   routes 0x00000-0x0FFFF to the bus domain, 0x10000-0x1FFFF through an acg_reg_bridge to
//   smp_reg_req_o (sample clock), 0x20000-0xFFFFF through an acg_reg_bridge to
//   core_reg_req_o (core clock). In the bus domain a second acg_reg_demux serves the global
//   registers (0x00000-0x000FF), the interrupt controller (0x00100-0x001FF) and the DMA port
//   dma_reg_req_o (0x01000-0x01FFF); other bus addresses answer SLVERR. acg_reg_cg_guard
//   answers SLVERR for the ranges of clock-gated units. The clock-gate enables are
//   synchronized into the domain of each gate (bit map in acg_regs_pkg), with a reset hold;
//   the DMA's gates close only once it is idle (acg_dma_cg_ctrl); the quiesce levels to and
//   from the core domain are synchronized here.
// Latency: a bus-domain register read gives RVALID 8 bus cycles after the AR handshake when
//   idle (see the unit chapter for all paths).
// Handshakes: AXI4-Lite; register ports as in acg_pkg on each clock. The sample and core
//   ports end at the bridges; their domain decoders sit outside this block.
module acg_regs #(
    parameter acg_pkg::acg_cfg_t CFG        = acg_pkg::ACG_CFG_MAIN,
    parameter type               axil_req_t = acg_pkg::acg_axil_req_t,
    parameter type               axil_rsp_t = acg_pkg::acg_axil_rsp_t,
    parameter type               reg_req_t  = acg_pkg::acg_reg_req_t,
    parameter type               reg_rsp_t  = acg_pkg::acg_reg_rsp_t
) (
    // Bus clock and reset (reset already synchronized to clk_bus_i)
    input  logic                               clk_bus_i,
    input  logic                               rst_bus_ni,
    // Sample and core clocks and resets (each already synchronized to its clock)
    input  logic                               clk_smp_i,
    input  logic                               rst_smp_ni,
    input  logic                               clk_core_i,
    input  logic                               rst_core_ni,
    // AXI4-Lite subordinate
    input  axil_req_t                          axil_req_i,
    output axil_rsp_t                          axil_rsp_o,
    // Sample-domain register port (clk_smp_i)
    output reg_req_t                           smp_reg_req_o,
    input  reg_rsp_t                           smp_reg_rsp_i,
    // Core-domain register port (clk_core_i)
    output reg_req_t                           core_reg_req_o,
    input  reg_rsp_t                           core_reg_rsp_i,
    // DMA register port (clk_bus_i, 0x01000-0x01FFF)
    output reg_req_t                           dma_reg_req_o,
    input  reg_rsp_t                           dma_reg_rsp_i,
    // Interrupt events, one-cycle pulses in their own domains at the IRQB_* positions
    input  logic      [acg_pkg::IRQ_SRC_W-1:0] irq_evt_bus_i,
    input  logic      [acg_pkg::IRQ_SRC_W-1:0] irq_evt_core_i,
    input  logic      [acg_pkg::IRQ_SRC_W-1:0] irq_evt_smp_i,
    // Interrupt outputs (levels, clk_bus_i), indexed by acg_pkg::acg_irq_e
    output logic      [  acg_pkg::NUM_IRQ-1:0] irq_o,
    // Test mode (static): every gate open, every access passed to its unit
    input  logic                               test_mode_i,
    // Q-Channel (QREQn asynchronous; outputs on clk_bus_i)
    input  logic                               qreqn_i,
    output logic                               qacceptn_o,
    output logic                               qdeny_o,
    output logic                               qactive_o,
    // Quiesce, core side (clk_core_i levels, synchronized here)
    output logic                               quiesce_core_o,
    output logic                               quiesce_abort_o,
    input  logic                               quiesce_done_i,
    input  logic                               work_pending_i,
    input  logic                               job_running_i,
    // Quiesce, DMA side (clk_bus_i)
    output logic                               dma_quiesce_o,
    input  logic                               dma_idle_i,
    input  logic                               dma_full_drop_i,
    // DMA clock gate: idle for the gate (clk_bus_i), core-side activity (a core-domain flop)
    // and record valid (core domain, combinational from the producers' registers)
    input  logic                               dma_cg_idle_i,
    input  logic                               dma_core_busy_i,
    input  logic                               dma_rec_valid_i,
    // Clock-gate enables, each bit on the clock of the gate it drives (acg_regs_pkg CGB_*;
    // bit CGB_DMA: the DMA's bus-side gate), and the DMA's core-side gate enable
    output logic      [acg_regs_pkg::CG_W-1:0] cg_en_o,
    output logic                               cg_dma_core_o
);

  import acg_pkg::*;
  import acg_regs_pkg::*;

  // Top-level decoder ports
  localparam int unsigned TOP_N = 3;
  localparam int unsigned TOP_BUS = 0;
  localparam int unsigned TOP_SMP = 1;
  localparam int unsigned TOP_CORE = 2;
  // Bus-domain decoder ports
  localparam int unsigned BUS_N = 3;
  localparam int unsigned BUS_GLOBAL = 0;
  localparam int unsigned BUS_IRQ = 1;
  localparam int unsigned BUS_DMA = 2;

  localparam logic [TOP_N-1:0][REG_ADDR_W-1:0] TOP_BASES = {
    RA_CORE_BASE, RA_SAMPLE_BASE, RA_BUS_BASE
  };
  localparam logic [TOP_N-1:0][REG_ADDR_W-1:0] TOP_LASTS = {
    RA_CORE_LAST, RA_SAMPLE_LAST, RA_BUS_LAST
  };
  localparam logic [BUS_N-1:0][REG_ADDR_W-1:0] BUS_BASES = {
    RA_DMA_BASE, RA_IRQ_BASE, RA_GLOBAL_BASE
  };
  localparam logic [BUS_N-1:0][REG_ADDR_W-1:0] BUS_LASTS = {
    RA_DMA_LAST, RA_IRQ_LAST, RA_GLOBAL_LAST
  };

  // Core-domain clock-gate enables: the contiguous bits CGB_SBUF .. CGB_TRK
  localparam int unsigned CG_CORE_W = CGB_TRK - CGB_SBUF + 1;

  // Ranges of the clock-gated units' registers and their CG_EN bits (power chapter)
  localparam int unsigned GUARD_N = 5;
  localparam logic [GUARD_N-1:0][REG_ADDR_W-1:0] GUARD_BASES = {
    20'h9_0000, 20'h7_0000, 20'h2_0000, 20'h1_0000, RA_DMA_BASE
  };
  localparam logic [GUARD_N-1:0][REG_ADDR_W-1:0] GUARD_LASTS = {
    20'h9_FFFF, 20'h7_FFFF, 20'h3_FFFF, 20'h1_7FFF, RA_DMA_LAST
  };
  localparam logic [GUARD_N-1:0][7:0] GUARD_BITS = {
    8'(CGB_TRK), 8'(CGB_ACQ), 8'(CGB_SBUF), 8'(CGB_FE), 8'(CGB_DMA)
  };

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_regs: invalid configuration");
  end
  if (CG_CORE_MASK != CG_W'(((1 << CG_CORE_W) - 1) << CGB_SBUF)) begin : g_cg_check
    $error("acg_regs: core-domain clock-gate bits are not CGB_SBUF .. CGB_TRK");
  end

  reg_req_t                        axil_reg_req;
  reg_rsp_t                        axil_reg_rsp;
  reg_req_t                        guard_req;
  reg_rsp_t                        guard_rsp;
  reg_req_t                        top_req          [TOP_N];
  reg_rsp_t                        top_rsp          [TOP_N];
  reg_req_t                        bus_req          [BUS_N];
  reg_rsp_t                        bus_rsp          [BUS_N];
  acg_qch_status_t                 qch_status;
  logic            [     CG_W-1:0] cg_en_bus;
  logic                            cg_fe_smp;
  logic            [CG_CORE_W-1:0] cg_core;
  logic                            cg_dma_core;
  logic            [     CG_W-1:0] cg_force;
  logic                            qch_abort;
  logic            [QCH_TMO_W-1:0] qch_tmo;
  logic                            quiesce_core;
  logic                            core_done_bus;
  logic                            work_pending_bus;
  logic                            job_running_bus;
  logic                            smp_up_q;
  logic                            core_up_q;
  logic                            smp_up_bus;
  logic                            core_up_bus;
  logic            [CG_HOLD_W-1:0] smp_hold_q;
  logic            [CG_HOLD_W-1:0] core_hold_q;
  logic                            dma_bus_en;
  logic                            dma_on;
  logic                            dma_core_en_q;
  logic                            dma_core_en_bus;
  logic            [    CGS_W-1:0] cg_status;

  // ------------------------------------------------------------------------------------------
  // AXI4-Lite to register port, then the top-level decode by clock domain
  // ------------------------------------------------------------------------------------------
  acg_axil_sub #(
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t),
      .reg_req_t (reg_req_t),
      .reg_rsp_t (reg_rsp_t)
  ) u_axil_sub (
      .clk_i     (clk_bus_i),
      .rst_ni    (rst_bus_ni),
      .axil_req_i(axil_req_i),
      .axil_rsp_o(axil_rsp_o),
      .reg_req_o (axil_reg_req),
      .reg_rsp_i (axil_reg_rsp)
  );

  // Accesses to a clock-gated unit are answered here and never reach a bridge.
  acg_reg_cg_guard #(
      .N        (GUARD_N),
      .BASES    (GUARD_BASES),
      .LASTS    (GUARD_LASTS),
      .CG_W     (CG_W),
      .CG_BIT   (GUARD_BITS),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_cg_guard (
      .clk_i      (clk_bus_i),
      .rst_ni     (rst_bus_ni),
      .cg_en_i    (cg_en_bus),
      .test_mode_i(test_mode_i),
      .req_i      (axil_reg_req),
      .rsp_o      (axil_reg_rsp),
      .req_o      (guard_req),
      .rsp_i      (guard_rsp)
  );

  acg_reg_demux #(
      .N        (TOP_N),
      .BASES    (TOP_BASES),
      .LASTS    (TOP_LASTS),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_top_demux (
      .clk_i (clk_bus_i),
      .rst_ni(rst_bus_ni),
      .req_i (guard_req),
      .rsp_o (guard_rsp),
      .req_o (top_req),
      .rsp_i (top_rsp)
  );

  // ------------------------------------------------------------------------------------------
  // Register bridges into the sample and core domains
  // ------------------------------------------------------------------------------------------
  acg_reg_bridge #(
      .req_t(reg_req_t),
      .rsp_t(reg_rsp_t)
  ) u_bridge_smp (
      .src_clk_i (clk_bus_i),
      .src_rst_ni(rst_bus_ni),
      .src_req_i (top_req[TOP_SMP]),
      .src_rsp_o (top_rsp[TOP_SMP]),
      .dst_clk_i (clk_smp_i),
      .dst_rst_ni(rst_smp_ni),
      .dst_req_o (smp_reg_req_o),
      .dst_rsp_i (smp_reg_rsp_i)
  );

  acg_reg_bridge #(
      .req_t(reg_req_t),
      .rsp_t(reg_rsp_t)
  ) u_bridge_core (
      .src_clk_i (clk_bus_i),
      .src_rst_ni(rst_bus_ni),
      .src_req_i (top_req[TOP_CORE]),
      .src_rsp_o (top_rsp[TOP_CORE]),
      .dst_clk_i (clk_core_i),
      .dst_rst_ni(rst_core_ni),
      .dst_req_o (core_reg_req_o),
      .dst_rsp_i (core_reg_rsp_i)
  );

  // ------------------------------------------------------------------------------------------
  // Bus-domain decode: global registers, interrupt controller, DMA
  // ------------------------------------------------------------------------------------------
  acg_reg_demux #(
      .N        (BUS_N),
      .BASES    (BUS_BASES),
      .LASTS    (BUS_LASTS),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_bus_demux (
      .clk_i (clk_bus_i),
      .rst_ni(rst_bus_ni),
      .req_i (top_req[TOP_BUS]),
      .rsp_o (top_rsp[TOP_BUS]),
      .req_o (bus_req),
      .rsp_i (bus_rsp)
  );

  assign dma_reg_req_o    = bus_req[BUS_DMA];
  assign bus_rsp[BUS_DMA] = dma_reg_rsp_i;

  acg_regs_global #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .BASE     (RA_GLOBAL_BASE)
  ) u_global (
      .clk_i       (clk_bus_i),
      .rst_ni      (rst_bus_ni),
      .reg_req_i   (bus_req[BUS_GLOBAL]),
      .reg_rsp_o   (bus_rsp[BUS_GLOBAL]),
      .qch_status_i(qch_status),
      .qch_abort_o (qch_abort),
      .qch_tmo_o   (qch_tmo),
      .cg_force_i  (cg_force),
      .cg_en_o     (cg_en_bus),
      .cg_status_i (cg_status)
  );

  acg_irq_ctrl #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .BASE     (RA_IRQ_BASE)
  ) u_irq (
      .clk_bus_i     (clk_bus_i),
      .rst_bus_ni    (rst_bus_ni),
      .clk_core_i    (clk_core_i),
      .rst_core_ni   (rst_core_ni),
      .clk_smp_i     (clk_smp_i),
      .rst_smp_ni    (rst_smp_ni),
      .irq_evt_bus_i (irq_evt_bus_i),
      .irq_evt_core_i(irq_evt_core_i),
      .irq_evt_smp_i (irq_evt_smp_i),
      .reg_req_i     (bus_req[BUS_IRQ]),
      .reg_rsp_o     (bus_rsp[BUS_IRQ]),
      .irq_o         (irq_o)
  );

  // ------------------------------------------------------------------------------------------
  // Q-Channel device and the quiesce levels. Each level leaves a flop of its source domain
  // and is synchronized in its destination domain here.
  // ------------------------------------------------------------------------------------------
  acg_sync_2ff #(
      .WIDTH    (3),
      .RESET_VAL(3'b000)
  ) u_sync_qch_core (
      .clk_i (clk_bus_i),
      .rst_ni(rst_bus_ni),
      .d_i   ({quiesce_done_i, work_pending_i, job_running_i}),
      .q_o   ({core_done_bus, work_pending_bus, job_running_bus})
  );

  acg_qch_ctrl u_qch (
      .clk_i          (clk_bus_i),
      .rst_ni         (rst_bus_ni),
      .qreqn_i        (qreqn_i),
      .qacceptn_o     (qacceptn_o),
      .qdeny_o        (qdeny_o),
      .qactive_o      (qactive_o),
      .abort_i        (qch_abort),
      .tmo_i          (qch_tmo),
      .quiesce_core_o (quiesce_core),
      .core_done_i    (core_done_bus),
      .job_running_i  (job_running_bus),
      .work_pending_i (work_pending_bus),
      .dma_quiesce_o  (dma_quiesce_o),
      .dma_idle_i     (dma_idle_i),
      .dma_full_drop_i(dma_full_drop_i),
      .status_o       (qch_status)
  );

  acg_sync_2ff #(
      .WIDTH    (2),
      .RESET_VAL(2'b00)
  ) u_sync_qch_out (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_ni),
      .d_i   ({quiesce_core, qch_abort}),
      .q_o   ({quiesce_core_o, quiesce_abort_o})
  );

  // ------------------------------------------------------------------------------------------
  // Reset hold of the clock gates. Each of the sample and core domains has a flop that is 0
  // in its reset and 1 from its first edge after the release; while the bus domain reads it
  // as 0, that domain's CG_EN bits are held at 1. In the domain itself a counter forces the
  // synchronized enables open for CG_HOLD_CYCLES after the release, which covers the bus
  // domain's view of the reset arriving a few cycles late.
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_smp_i or negedge rst_smp_ni) begin
    if (!rst_smp_ni) begin
      smp_up_q <= 1'b0;
    end else begin
      smp_up_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      core_up_q <= 1'b0;
    end else begin
      core_up_q <= 1'b1;
    end
  end

  acg_sync_2ff #(
      .WIDTH    (2),
      .RESET_VAL(2'b00)
  ) u_sync_up (
      .clk_i (clk_bus_i),
      .rst_ni(rst_bus_ni),
      .d_i   ({smp_up_q, core_up_q}),
      .q_o   ({smp_up_bus, core_up_bus})
  );

  assign cg_force = (smp_up_bus ? '0 : CG_SMP_RST_MASK) | (core_up_bus ? '0 : CG_CORE_RST_MASK);

  always_ff @(posedge clk_smp_i or negedge rst_smp_ni) begin
    if (!rst_smp_ni) begin
      smp_hold_q <= CG_HOLD_W'(CG_HOLD_CYCLES);
    end else if (smp_hold_q != '0) begin
      smp_hold_q <= smp_hold_q - CG_HOLD_W'(1);
    end
  end

  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      core_hold_q <= CG_HOLD_W'(CG_HOLD_CYCLES);
    end else if (core_hold_q != '0) begin
      core_hold_q <= core_hold_q - CG_HOLD_W'(1);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Clock-gate enables: quasi-static register bits, each synchronized into the domain of its
  // gate so the gate's enable never changes close to that clock's edge. The bits are
  // independent, so a multi-bit synchronizer needs no gray coding.
  // ------------------------------------------------------------------------------------------
  acg_sync_2ff #(
      .WIDTH    (1),
      .RESET_VAL(CG_EN_RESET[CGB_FE])
  ) u_sync_cg_fe (
      .clk_i (clk_smp_i),
      .rst_ni(rst_smp_ni),
      .d_i   (cg_en_bus[CGB_FE]),
      .q_o   (cg_fe_smp)
  );

  acg_sync_2ff #(
      .WIDTH    (CG_CORE_W + 1),
      .RESET_VAL({CG_EN_RESET[CGB_DMA], CG_EN_RESET[CGB_TRK:CGB_SBUF]})
  ) u_sync_cg_core (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_ni),
      .d_i   ({dma_on, cg_en_bus[CGB_TRK:CGB_SBUF]}),
      .q_o   ({cg_dma_core, cg_core})
  );

  always_comb begin
    cg_en_o                   = '0;
    cg_en_o[CGB_FE]           = cg_fe_smp || (smp_hold_q != '0);
    cg_en_o[CGB_TRK:CGB_SBUF] = cg_core | {CG_CORE_W{core_hold_q != '0}};
    cg_en_o[CGB_DMA]          = dma_bus_en;
  end

  // ------------------------------------------------------------------------------------------
  // DMA clock gates (power chapter, DMA gate): CG_EN.DMA = 0 stops the DMA's clocks only once
  // it is idle. The core-side gate also opens for a record beat in its own cycle (the valid
  // bit leaves the producer's register and settles in the gate's low phase) and stays open
  // while the DMA's core side is active, so no beat meets a stopped clock; the activity
  // crosses to the controller, which opens the bus side for it.
  // ------------------------------------------------------------------------------------------
  acg_dma_cg_ctrl #(
      .QUIET(DMA_CG_QUIET)
  ) u_dma_cg (
      .clk_i      (clk_bus_i),
      .rst_ni     (rst_bus_ni),
      .en_i       (cg_en_bus[CGB_DMA]),
      .idle_i     (dma_cg_idle_i),
      .core_busy_i(dma_core_busy_i),
      .bus_en_o   (dma_bus_en),
      .on_o       (dma_on)
  );

  assign cg_dma_core_o = cg_dma_core || (core_hold_q != '0) || dma_core_busy_i || dma_rec_valid_i;

  // CG_STATUS: the bus-side enable as it is, the core-side enable registered on the free core
  // clock and synchronized back.
  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      dma_core_en_q <= 1'b1;
    end else begin
      dma_core_en_q <= cg_dma_core_o;
    end
  end

  acg_sync_2ff #(
      .WIDTH    (1),
      .RESET_VAL(CG_STATUS_RESET[CGS_DMA_CORE_ON])
  ) u_sync_cg_status (
      .clk_i (clk_bus_i),
      .rst_ni(rst_bus_ni),
      .d_i   (dma_core_en_q),
      .q_o   (dma_core_en_bus)
  );

  always_comb begin
    cg_status                  = '0;
    cg_status[CGS_DMA_ON]      = dma_bus_en;
    cg_status[CGS_DMA_CORE_ON] = dma_core_en_bus;
  end

  // Assertions
`ifndef SYNTHESIS
  // The register ports leaving the block keep the acg_pkg protocol on their own clocks.
  // Sample-domain register port
  acg_reg_port_chk #(
      .req_t(reg_req_t),
      .rsp_t(reg_rsp_t)
  ) u_smp_port_chk (
      .clk_i (clk_smp_i),
      .rst_ni(rst_smp_ni),
      .req_i (smp_reg_req_o),
      .rsp_i (smp_reg_rsp_i)
  );

  // Core-domain register port
  acg_reg_port_chk #(
      .req_t(reg_req_t),
      .rsp_t(reg_rsp_t)
  ) u_core_port_chk (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_ni),
      .req_i (core_reg_req_o),
      .rsp_i (core_reg_rsp_i)
  );

  // The DMA's core-side gate is open in every cycle with a record beat presented or the
  // DMA's core side active (free core clock).
  a_dma_core_gate_open :
  assert property (@(posedge clk_core_i) disable iff (!rst_core_ni)
      (dma_rec_valid_i || dma_core_busy_i) |-> cg_dma_core_o)
  else $error("acg_regs: DMA core-side clock gate closed with a record beat or work");

  // DMA register port (bus domain)
  acg_reg_port_chk #(
      .req_t(reg_req_t),
      .rsp_t(reg_rsp_t)
  ) u_dma_port_chk (
      .clk_i (clk_bus_i),
      .rst_ni(rst_bus_ni),
      .req_i (dma_reg_req_o),
      .rsp_i (dma_reg_rsp_i)
  );
`endif

endmodule
