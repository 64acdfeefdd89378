// acg_chan_tb: Verilator testbench wrapper of the channel state unit.
// Function: acg_chan (CFG = `ACG_CFG, registers at 0x40000) with every struct port and every
//   per-lane array flattened into a vector of the same bits for cocotb (element 0 in the
//   least significant bits).
// Latency: none (wiring only).
// Handshakes: those of acg_chan; clock, reset and all inputs come from the test.
`ifndef ACG_CFG
`define ACG_CFG acg_pkg::ACG_CFG_MAIN
`endif

module acg_chan_tb #(
    parameter  acg_pkg::acg_cfg_t CFG     = `ACG_CFG,
    localparam int unsigned       NCH     = CFG.num_chan,
    localparam int unsigned       NL      = CFG.num_lanes,
    localparam int unsigned       CREQ_W  = $bits(acg_pkg::acg_ctx_req_t),
    localparam int unsigned       BEAT_W  = $bits(acg_pkg::acg_ctx_beat_t),
    localparam int unsigned       WB_W    = $bits(acg_pkg::acg_ctx_wb_t),
    localparam int unsigned       CRD_W   = $bits(acg_pkg::acg_cfg_rd_req_t),
    localparam int unsigned       NCOWB_W = $bits(acg_pkg::acg_nco_wb_t),
    localparam int unsigned       EV_W    = $bits(acg_pkg::acg_chan_ev_t),
    localparam int unsigned       HO_W    = $bits(acg_pkg::acg_ho_req_t),
    localparam int unsigned       HORSP_W = $bits(acg_pkg::acg_ho_rsp_t)
) (
    // Clock and reset
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Lane context ports
    input  logic [                 NL-1:0] ctx_req_valid_i,
    output logic [                 NL-1:0] ctx_req_ready_o,
    input  logic [          NL*CREQ_W-1:0] ctx_req_i,
    output logic [          NL*BEAT_W-1:0] ctx_beat_o,
    input  logic [                 NL-1:0] wb_valid_i,
    output logic [                 NL-1:0] wb_ready_o,
    input  logic [            NL*WB_W-1:0] wb_i,
    // Loop engine
    input  logic                           cfg_rd_valid_i,
    output logic                           cfg_rd_ready_o,
    input  logic [              CRD_W-1:0] cfg_rd_i,
    output logic [             BEAT_W-1:0] cfg_rd_beat_o,
    input  logic [            NCOWB_W-1:0] nco_wb_i,
    // Scheduler
    output logic [               EV_W-1:0] chan_ev_o,
    input  logic [                NCH-1:0] sched_idle_i,
    // Handover
    input  logic                           ho_valid_i,
    output logic                           ho_ready_o,
    input  logic [               HO_W-1:0] ho_i,
    output logic [            HORSP_W-1:0] ho_rsp_o,
    // Power control: propagate requests (channel, gap in epochs)
    input  logic                           prop_valid_i,
    output logic                           prop_ready_o,
    input  logic [ acg_pkg::CHAN_ID_W-1:0] prop_chan_i,
    input  logic [  acg_pkg::PROP_G_W-1:0] prop_epochs_i,
    output logic                           prop_busy_o,
    output logic                           prop_err_o,
    // Register port
    input  logic                           reg_valid,
    input  logic                           reg_write,
    input  logic [acg_pkg::REG_ADDR_W-1:0] reg_addr,
    input  logic [acg_pkg::REG_DATA_W-1:0] reg_wdata,
    input  logic [acg_pkg::REG_STRB_W-1:0] reg_wstrb,
    output logic                           reg_ready,
    output logic [acg_pkg::REG_DATA_W-1:0] reg_rdata,
    output logic                           reg_err,
    // Status
    output logic [                NCH-1:0] run_o
);

  // Reset arm (acg_tb_clk_rst): the unit's reset is held asserted until the test sets rst_arm
  // (with rst_ni low), so that no assertion samples the random initial state in the first
  // evaluation; the clock passes straight.
  logic rst_arm = 1'b0;
  logic rst_dut_n;

  acg_tb_clk_rst #(
      .CLK_HOLD       (1'b0),
      .RST_EDGE_ON_ARM(1'b0)
  ) u_clk_rst (
      .arm_i (rst_arm),
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .clk_o (),
      .rst_no(rst_dut_n)
  );

  acg_pkg::acg_reg_req_t             reg_req;
  acg_pkg::acg_reg_rsp_t             reg_rsp;
  acg_pkg::acg_ctx_req_t    [NL-1:0] ctx_req;
  acg_pkg::acg_ctx_beat_t   [NL-1:0] ctx_beat;
  acg_pkg::acg_ctx_wb_t     [NL-1:0] wb;
  acg_pkg::acg_cfg_rd_req_t          cfg_rd;
  acg_pkg::acg_ctx_beat_t            cfg_rd_beat;
  acg_pkg::acg_nco_wb_t              nco_wb;
  acg_pkg::acg_chan_ev_t             chan_ev;
  acg_pkg::acg_ho_req_t              ho;
  acg_pkg::acg_ho_rsp_t              ho_rsp;
  acg_pkg::acg_prop_req_t            prop;

  assign prop.chan   = prop_chan_i;
  assign prop.epochs = prop_epochs_i;

  acg_tb_reg_port u_reg_port (
      .valid_i(reg_valid),
      .write_i(reg_write),
      .addr_i (reg_addr),
      .wdata_i(reg_wdata),
      .wstrb_i(reg_wstrb),
      .ready_o(reg_ready),
      .rdata_o(reg_rdata),
      .err_o  (reg_err),
      .req_o  (reg_req),
      .rsp_i  (reg_rsp)
  );

  assign ctx_req       = ctx_req_i;
  assign ctx_beat_o    = ctx_beat;
  assign wb            = wb_i;
  assign cfg_rd        = cfg_rd_i;
  assign cfg_rd_beat_o = cfg_rd_beat;
  assign nco_wb        = nco_wb_i;
  assign chan_ev_o     = chan_ev;
  assign ho            = ho_i;
  assign ho_rsp_o      = ho_rsp;

  acg_chan #(
      .CFG      (CFG),
      .req_t    (acg_pkg::acg_reg_req_t),
      .rsp_t    (acg_pkg::acg_reg_rsp_t),
      .BASE_ADDR(20'h4_0000)
  ) u_chan (
      .clk_i          (clk_i),
      .rst_ni         (rst_dut_n),
      .ctx_req_valid_i(ctx_req_valid_i),
      .ctx_req_ready_o(ctx_req_ready_o),
      .ctx_req_i      (ctx_req),
      .ctx_beat_o     (ctx_beat),
      .wb_valid_i     (wb_valid_i),
      .wb_ready_o     (wb_ready_o),
      .wb_i           (wb),
      .cfg_rd_valid_i (cfg_rd_valid_i),
      .cfg_rd_ready_o (cfg_rd_ready_o),
      .cfg_rd_i       (cfg_rd),
      .cfg_rd_beat_o  (cfg_rd_beat),
      .nco_wb_i       (nco_wb),
      .chan_ev_o      (chan_ev),
      .sched_idle_i   (sched_idle_i),
      .ho_valid_i     (ho_valid_i),
      .ho_ready_o     (ho_ready_o),
      .ho_i           (ho),
      .ho_rsp_o       (ho_rsp),
      .reg_req_i      (reg_req),
      .reg_rsp_o      (reg_rsp),
      .prop_valid_i   (prop_valid_i),
      .prop_ready_o   (prop_ready_o),
      .prop_i         (prop),
      .prop_busy_o    (prop_busy_o),
      .prop_err_o     (prop_err_o),
      .run_o          (run_o)
  );

endmodule
