// acg_regs_pkg: definitions local to the register block (rtl/regs).
// Function: bus-domain address ranges, register word offsets of the global block and of the
//   interrupt controller, clock-gate enable bit positions, the interrupt source masks per
//   clock domain, and the Q-Channel device states and status record.
// Latency: none (package).
// Handshakes: none.
package acg_regs_pkg;

  import acg_pkg::*;

  // ------------------------------------------------------------------------------------------
  // Bus-domain address ranges (byte addresses, inclusive limits)
  // ------------------------------------------------------------------------------------------
  localparam logic [REG_ADDR_W-1:0] RA_GLOBAL_BASE = 20'h0_0000;
  localparam logic [REG_ADDR_W-1:0] RA_GLOBAL_LAST = 20'h0_00FF;
  localparam logic [REG_ADDR_W-1:0] RA_IRQ_BASE = 20'h0_0100;
  localparam logic [REG_ADDR_W-1:0] RA_IRQ_LAST = 20'h0_01FF;
  localparam logic [REG_ADDR_W-1:0] RA_DMA_BASE = 20'h0_1000;
  localparam logic [REG_ADDR_W-1:0] RA_DMA_LAST = 20'h0_1FFF;
  localparam logic [REG_ADDR_W-1:0] RA_BUS_LAST = 20'h0_FFFF;
  localparam logic [REG_ADDR_W-1:0] RA_SAMPLE_LAST = 20'h1_FFFF;
  localparam logic [REG_ADDR_W-1:0] RA_CORE_LAST = 20'hF_FFFF;

  // A register block of 64 words (256 bytes) decodes address bits [7:2].
  localparam int unsigned BLK_SPAN_W = 8;
  localparam int unsigned WORD_IDX_W = BLK_SPAN_W - 2;

  // Global block word offsets (byte offset / 4)
  typedef enum logic [WORD_IDX_W-1:0] {
    GREG_ID             = 6'h00,  // 0x000 RO
    GREG_VERSION        = 6'h01,  // 0x004 RO
    GREG_CONFIG_ID      = 6'h02,  // 0x008 RO
    GREG_SCRATCH        = 6'h03,  // 0x00C RW
    GREG_CG_EN          = 6'h04,  // 0x010 RW
    GREG_QCH_STATUS     = 6'h05,  // 0x014 RO
    GREG_QCH_DENY_COUNT = 6'h06,  // 0x018 RO
    GREG_QCH_CTRL       = 6'h07,  // 0x01C RW
    GREG_QCH_TMO        = 6'h08,  // 0x020 RW
    GREG_QCH_ACC_COUNT  = 6'h09,  // 0x024 RO
    GREG_QCH_REQ_CYCLES = 6'h0A,  // 0x028 RO
    GREG_CG_STATUS      = 6'h0B   // 0x02C RO
  } acg_greg_e;

  // Interrupt controller word offsets
  typedef enum logic [WORD_IDX_W-1:0] {
    IREG_STATUS  = 6'h00,  // 0x100 W1C
    IREG_ENABLE  = 6'h01,  // 0x104 RW
    IREG_PENDING = 6'h02,  // 0x108 RO
    IREG_SET     = 6'h03,  // 0x10C W1S, reads 0
    IREG_LINES   = 6'h04   // 0x110 RO
  } acg_ireg_e;

  // ------------------------------------------------------------------------------------------
  // Clock-gate enables (CG_EN register bits and cg_en_o of acg_regs)
  // ------------------------------------------------------------------------------------------
  localparam int unsigned CGB_FE = 0;  // sample domain: front-end conditioners
  localparam int unsigned CGB_SBUF = 1;  // core domain: sample buffer
  localparam int unsigned CGB_LANE = 2;  // core domain: MAX_LANES bits, lane and code generator
  localparam int unsigned CGB_ACQ = CGB_LANE + MAX_LANES;  // core: acquisition and job queue
  localparam int unsigned CGB_TRK = CGB_ACQ + 1;  // core: loop engine and lock unit
  localparam int unsigned CGB_DMA = CGB_TRK + 1;  // bus domain: results DMA engine
  localparam int unsigned CG_W = CGB_DMA + 1;
  // CG_STATUS bits: the DMA's bus-side and core-side gate enables (power chapter, DMA gate)
  localparam int unsigned CGS_DMA_ON = 0;
  localparam int unsigned CGS_DMA_CORE_ON = 1;
  localparam int unsigned CGS_W = 2;
  localparam logic [CGS_W-1:0] CG_STATUS_RESET = '1;
  // Quiet bus cycles before the DMA's gates close (acg_dma_cg_ctrl)
  localparam int unsigned DMA_CG_QUIET = 4;
  localparam logic [CG_W-1:0] CG_EN_RESET = '1;  // every unit clocked after reset

  // Bits of cg_en_o that are synchronized into the core domain
  localparam logic [CG_W-1:0] CG_CORE_MASK = CG_W'(((1 << (MAX_LANES + 3)) - 1) << CGB_SBUF);

  // ------------------------------------------------------------------------------------------
  // Interrupt sources: which IRQ_STATUS bits each clock domain raises
  // ------------------------------------------------------------------------------------------
  localparam logic [IRQ_SRC_W-1:0] IRQ_BUS_MASK =
      (32'hF << IRQB_RING_THRESH) | (32'hF << IRQB_RING_ERR);
  localparam logic [IRQ_SRC_W-1:0] IRQ_SMP_MASK = (32'hF << IRQB_FE_DROP) | (32'hF << IRQB_FE_INTF);
  localparam logic [IRQ_SRC_W-1:0] IRQ_CORE_MASK =
      (32'h1 << IRQB_JOB_DONE) | (32'h1 << IRQB_LOCK_CHANGE) |
      (32'h1 << IRQB_CHAN_OVERRUN) | (32'h1 << IRQB_SBUF_OVERRUN) |
      (32'h1 << IRQB_REC_DROP) | (32'h1 << IRQB_JOB_ERR);
  // Bits that exist in IRQ_STATUS, IRQ_ENABLE, IRQ_PENDING and IRQ_SET (0xFFFF_01F1)
  localparam logic [IRQ_SRC_W-1:0] IRQ_DEFINED_MASK = IRQ_BUS_MASK | IRQ_SMP_MASK | IRQ_CORE_MASK;
  localparam logic [IRQ_SRC_W-1:0] IRQ_RING_THRESH_MASK = 32'hF << IRQB_RING_THRESH;

  // ------------------------------------------------------------------------------------------
  // Q-Channel device (AMBA Low Power Interface, Q-Channel interface states)
  // ------------------------------------------------------------------------------------------
  localparam int unsigned QCH_CNT_W = 16;
  // Quiesce time limit and request duration (bus cycles)
  localparam int unsigned QCH_TMO_W = 24;
  localparam logic [QCH_TMO_W-1:0] QCH_TMO_RESET = 24'h10_0000;
  // Bus cycles between the core's done level and the DMA drain request: covers the DMA's
  // idle level falling for a record presented before the core's done level rose.
  localparam int unsigned QCH_SETTLE = 16;
  localparam int unsigned QCH_SETTLE_W = $clog2(QCH_SETTLE + 1);
  // Core and sample domains: cycles after a reset release with every gate forced open
  localparam int unsigned CG_HOLD_CYCLES = 16;
  localparam int unsigned CG_HOLD_W = $clog2(CG_HOLD_CYCLES + 1);
  // CG_EN bits set back to 1 by a reset of the sample or the core domain
  localparam logic [CG_W-1:0] CG_SMP_RST_MASK = CG_W'(1) << CGB_FE;
  localparam logic [CG_W-1:0] CG_CORE_RST_MASK = CG_CORE_MASK | (CG_W'(1) << CGB_DMA);

  typedef enum logic [2:0] {
    Q_RUN      = 3'd0,  // QREQn 1, QACCEPTn 1, QDENY 0
    Q_REQUEST  = 3'd1,  // QREQn 0, QACCEPTn 1, QDENY 0: device decides
    Q_STOPPED  = 3'd2,  // QREQn 0, QACCEPTn 0, QDENY 0: quiescent
    Q_EXIT     = 3'd3,  // QREQn 1, QACCEPTn 0, QDENY 0: device resumes
    Q_DENIED   = 3'd4,  // QREQn 0, QACCEPTn 1, QDENY 1
    Q_CONTINUE = 3'd5   // QREQn 1, QACCEPTn 1, QDENY 1: device withdraws QDENY
  } acg_qch_state_e;

  // Phase of the quiesce sequence inside Q_REQUEST
  typedef enum logic [1:0] {
    PH_CORE   = 2'd0,  // quiesce_core high, wait for the core's done level
    PH_SETTLE = 2'd1,  // done seen, wait QCH_SETTLE cycles before draining the DMA
    PH_DMA    = 2'd2   // DMA drain request high, wait for the DMA's idle level
  } acg_qch_phase_e;

  // Cause of a denial (QCH_STATUS.DENY_CAUSE)
  typedef enum logic [1:0] {
    QD_NONE      = 2'd0,
    QD_JOB       = 2'd1,  // a job running with QCH_CTRL.ABORT = 0
    QD_RING_FULL = 2'd2,  // a record dropped at a full ring during the request
    QD_TIMEOUT   = 2'd3   // QCH_TMO bus cycles passed
  } acg_qch_deny_e;

  // Q-Channel status as the global registers show it (QCH_STATUS and the counters)
  typedef struct packed {
    logic [QCH_TMO_W-1:0] req_cycles;   // duration of the last request, saturating
    logic [QCH_CNT_W-1:0] acc_cnt;      // accepts since reset, saturating
    logic [QCH_CNT_W-1:0] deny_cnt;     // denials since reset, saturating
    acg_qch_deny_e        deny_cause;   // cause of the last denial
    logic                 job_running;  // synchronized job-running level
    logic                 dma_idle;     // the DMA's idle level
    logic                 core_done;    // synchronized core done level
    logic                 dma_quiesce;  // drain request to the DMA
    logic                 quiesce;      // quiesce request to the core
    logic                 qactive;
    logic                 qdeny;
    logic                 qacceptn;
    logic                 qreqn;        // after the two-flop synchronizer
    acg_qch_state_e       state;
  } acg_qch_status_t;

endpackage
