// acg_regs_global: global register block of the bus domain (256-byte range at BASE).
// Function: ID, VERSION and CONFIG_ID (constants from acg_pkg), SCRATCH (RW), CG_EN (RW,
//   unit clock-gate enables, bus-domain flops; acg_regs synchronizes them into the gated
//   domains; bits in cg_force_i are held at 1), QCH_CTRL and QCH_TMO (RW, to acg_qch_ctrl),
//   QCH_STATUS, QCH_DENY_COUNT, QCH_ACC_COUNT, QCH_REQ_CYCLES (RO, from acg_qch_ctrl),
//   CG_STATUS (RO, the DMA's gate enables from acg_regs). Word
//   offsets are acg_regs_pkg::acg_greg_e. WSTRB is honoured per byte; writes to RO registers
//   are ignored; unmapped offsets answer err = 1; addr[1:0] are ignored.
// Latency: ready 1 cycle after valid; a write takes effect at the edge that raises ready.
// Handshakes: register port as in acg_pkg.
module acg_regs_global #(
    parameter acg_pkg::acg_cfg_t                           CFG       = acg_pkg::ACG_CFG_MAIN,
    parameter type                                         reg_req_t = acg_pkg::acg_reg_req_t,
    parameter type                                         reg_rsp_t = acg_pkg::acg_reg_rsp_t,
    parameter logic              [acg_pkg::REG_ADDR_W-1:0] BASE      = acg_regs_pkg::RA_GLOBAL_BASE
) (
    // Bus clock and reset
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    // Register port (bus domain)
    input  reg_req_t                                                    reg_req_i,
    output reg_rsp_t                                                    reg_rsp_o,
    // Q-Channel status
    input  acg_regs_pkg::acg_qch_status_t                               qch_status_i,
    // Q-Channel control (QCH_CTRL.ABORT, QCH_TMO)
    output logic                                                        qch_abort_o,
    output logic                          [acg_regs_pkg::QCH_TMO_W-1:0] qch_tmo_o,
    // Clock-gate enables (bus-domain register bits); cg_force_i holds bits at 1 (domain reset)
    input  logic                          [     acg_regs_pkg::CG_W-1:0] cg_force_i,
    output logic                          [     acg_regs_pkg::CG_W-1:0] cg_en_o,
    // Clock-gate state (CG_STATUS, bus-domain levels)
    input  logic                          [    acg_regs_pkg::CGS_W-1:0] cg_status_i
);

  import acg_pkg::*;
  import acg_regs_pkg::*;

  typedef logic [REG_DATA_W-1:0] data_t;

  localparam data_t CONFIG_ID = cfg_id(CFG);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_regs_global: invalid configuration");
  end
  if (BASE[BLK_SPAN_W-1:0] != '0) begin : g_base_check
    $error("acg_regs_global: BASE must be aligned to the 256-byte block");
  end

  logic                   access;
  logic                   wr_access;
  logic                   in_block;
  logic  [WORD_IDX_W-1:0] word;
  logic                   mapped;
  data_t                  wmask;
  data_t                  rd_value;
  data_t                  qch_word;
  data_t                  deny_word;
  data_t                  scratch_q;
  logic  [      CG_W-1:0] cg_en_q;
  logic                   abort_q;
  logic  [ QCH_TMO_W-1:0] tmo_q;
  data_t                  acc_word;
  data_t                  cyc_word;
  logic                   unused_addr;

  // ------------------------------------------------------------------------------------------
  // Decode
  // ------------------------------------------------------------------------------------------
  assign wr_access   = access && reg_req_i.write;
  assign in_block    = (reg_req_i.addr[REG_ADDR_W-1:BLK_SPAN_W] == BASE[REG_ADDR_W-1:BLK_SPAN_W]);
  assign word        = reg_req_i.addr[BLK_SPAN_W-1:2];
  assign unused_addr = ^reg_req_i.addr[1:0];

  always_comb begin
    for (int unsigned b = 0; b < REG_STRB_W; b++) begin
      wmask[8*b+:8] = {8{reg_req_i.wstrb[b]}};
    end
  end

  always_comb begin
    mapped = 1'b0;
    if (in_block) begin
      unique case (word)
        GREG_ID, GREG_VERSION, GREG_CONFIG_ID, GREG_SCRATCH, GREG_CG_EN, GREG_QCH_STATUS,
            GREG_QCH_DENY_COUNT, GREG_QCH_CTRL, GREG_QCH_TMO, GREG_QCH_ACC_COUNT,
            GREG_QCH_REQ_CYCLES, GREG_CG_STATUS:
        mapped = 1'b1;
        default: mapped = 1'b0;
      endcase
    end
  end

  // ------------------------------------------------------------------------------------------
  // Read/write registers
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scratch_q <= '0;
    end else if (wr_access && mapped && (word == GREG_SCRATCH)) begin
      scratch_q <= (scratch_q & ~wmask) | (reg_req_i.wdata & wmask);
    end
  end

  // A reset of the sample or core domain holds that domain's bits at 1 (cg_force_i) until the
  // bus domain sees the domain out of reset, so no unit leaves reset with its clock stopped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cg_en_q <= CG_EN_RESET;
    end else if (wr_access && mapped && (word == GREG_CG_EN)) begin
      cg_en_q <= ((cg_en_q & ~wmask[CG_W-1:0]) | (reg_req_i.wdata[CG_W-1:0] & wmask[CG_W-1:0])) |
          cg_force_i;
    end else begin
      cg_en_q <= cg_en_q | cg_force_i;
    end
  end

  assign cg_en_o = cg_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
    end else if (wr_access && mapped && (word == GREG_QCH_CTRL) && reg_req_i.wstrb[0]) begin
      abort_q <= reg_req_i.wdata[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmo_q <= QCH_TMO_RESET;
    end else if (wr_access && mapped && (word == GREG_QCH_TMO)) begin
      tmo_q <= (tmo_q & ~wmask[QCH_TMO_W-1:0]) | (reg_req_i.wdata[QCH_TMO_W-1:0] &
                                                    wmask[QCH_TMO_W-1:0]);
    end
  end

  assign qch_abort_o = abort_q;
  assign qch_tmo_o   = tmo_q;

  // ------------------------------------------------------------------------------------------
  // Read data
  // ------------------------------------------------------------------------------------------
  always_comb begin
    qch_word        = '0;
    qch_word[2:0]   = qch_status_i.state;
    qch_word[3]     = qch_status_i.qreqn;
    qch_word[4]     = qch_status_i.qacceptn;
    qch_word[5]     = qch_status_i.qdeny;
    qch_word[6]     = qch_status_i.qactive;
    qch_word[7]     = qch_status_i.quiesce;
    qch_word[8]     = qch_status_i.dma_quiesce;
    qch_word[9]     = qch_status_i.core_done;
    qch_word[10]    = qch_status_i.dma_idle;
    qch_word[11]    = qch_status_i.job_running;
    qch_word[13:12] = qch_status_i.deny_cause;
  end

  assign deny_word = data_t'(qch_status_i.deny_cnt);
  assign acc_word  = data_t'(qch_status_i.acc_cnt);
  assign cyc_word  = data_t'(qch_status_i.req_cycles);

  always_comb begin
    rd_value = '0;
    unique case (word)
      GREG_ID:             rd_value = ACG_ID;
      GREG_VERSION:        rd_value = ACG_VERSION;
      GREG_CONFIG_ID:      rd_value = CONFIG_ID;
      GREG_SCRATCH:        rd_value = scratch_q;
      GREG_CG_EN:          rd_value = data_t'(cg_en_q);
      GREG_QCH_STATUS:     rd_value = qch_word;
      GREG_QCH_DENY_COUNT: rd_value = deny_word;
      GREG_QCH_CTRL:       rd_value = data_t'(abort_q);
      GREG_QCH_TMO:        rd_value = data_t'(tmo_q);
      GREG_QCH_ACC_COUNT:  rd_value = acc_word;
      GREG_QCH_REQ_CYCLES: rd_value = cyc_word;
      GREG_CG_STATUS:      rd_value = data_t'(cg_status_i);
      default:             rd_value = '0;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Response
  // ------------------------------------------------------------------------------------------
  acg_reg_resp #(
      .rsp_t(reg_rsp_t)
  ) u_resp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(reg_req_i.valid),
      .req_write_i(reg_req_i.write),
      .reg_rsp_o  (reg_rsp_o),
      .mapped_i   (mapped),
      .rd_value_i (rd_value),
      .access_o   (access)
  );

  // Assertions
`ifndef SYNTHESIS
  // Register port protocol (request held until ready, ready a one-cycle pulse)
  acg_reg_port_chk #(
      .req_t(reg_req_t),
      .rsp_t(reg_rsp_t)
  ) u_reg_port_chk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (reg_req_i),
      .rsp_i (reg_rsp_o)
  );

  // Registers change only through a write access to them.
  data_t            scratch_prev_q;
  logic  [CG_W-1:0] cg_en_prev_q;
  logic             scratch_wr_q;
  logic             cg_wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scratch_wr_q <= 1'b1;
      cg_wr_q      <= 1'b1;
    end else begin
      scratch_wr_q <= wr_access && mapped && (word == GREG_SCRATCH);
      cg_wr_q      <= wr_access && mapped && (word == GREG_CG_EN);
    end
  end

  always_ff @(posedge clk_i) begin
    scratch_prev_q <= scratch_q;
    cg_en_prev_q   <= cg_en_q;
  end

  a_scratch_write_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !scratch_wr_q |-> (scratch_q == scratch_prev_q))
  else $error("acg_regs_global: SCRATCH changed without a write");

  // CG_EN changes only by a write or by the reset hold, which only sets the held bits.
  logic [CG_W-1:0] cg_force_prev_q;

  always_ff @(posedge clk_i) begin
    cg_force_prev_q <= cg_force_i;
  end

  a_cg_write_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !cg_wr_q |-> (cg_en_q == (cg_en_prev_q | cg_force_prev_q)))
  else $error("acg_regs_global: CG_EN changed without a write");

  // Bits held by a domain reset read 1.
  a_cg_force :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((cg_en_q & cg_force_prev_q) == cg_force_prev_q))
  else $error("acg_regs_global: a CG_EN bit held by a domain reset reads 0");
`endif

endmodule
