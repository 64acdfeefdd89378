// acg_pwr_tb: Verilator testbench wrapper of the core-domain power controller.
// Function: acg_pwr_core (CFG = `ACG_CFG, registers at 0x61000) with the struct ports
//   flattened into vectors of the same bits for cocotb (element 0 in the least significant
//   bits) and the propagate request split into its fields.
// Latency: none (wiring only).
// Handshakes: those of acg_pwr_core; clock, reset and all inputs come from the test.
`ifndef ACG_CFG
`define ACG_CFG acg_pkg::ACG_CFG_MAIN
`endif

module acg_pwr_tb #(
    parameter  acg_pkg::acg_cfg_t CFG     = `ACG_CFG,
    localparam int unsigned       NCH     = CFG.num_chan,
    localparam int unsigned       NL      = CFG.num_lanes,
    localparam int unsigned       NP      = CFG.num_ports,
    localparam int unsigned       WSTAT_W = $bits(acg_pkg::acg_sbuf_wstat_t),
    localparam int unsigned       DONE_W  = $bits(acg_pkg::acg_slot_done_t)
) (
    // Clock and reset
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Register port
    input  logic                           reg_valid,
    input  logic                           reg_write,
    input  logic [acg_pkg::REG_ADDR_W-1:0] reg_addr,
    input  logic [acg_pkg::REG_DATA_W-1:0] reg_wdata,
    input  logic [acg_pkg::REG_STRB_W-1:0] reg_wstrb,
    output logic                           reg_ready,
    output logic [acg_pkg::REG_DATA_W-1:0] reg_rdata,
    output logic                           reg_err,
    // Quiesce
    input  logic                           quiesce_req_i,
    output logic                           quiesce_done_o,
    output logic                           work_pending_o,
    output logic                           job_running_o,
    // Scheduler, lanes, bands
    output logic                           park_o,
    input  logic                           parked_i,
    output logic                           lane_clk_en_o,
    input  logic [          NL*DONE_W-1:0] done_i,
    input  logic [         NP*WSTAT_W-1:0] wstat_i,
    // Loop engine, job queue, acquisition
    input  logic                           trk_busy_i,
    output logic                           jobq_quiesce_o,
    input  logic                           jobq_busy_i,
    input  logic                           jobq_pending_i,
    input  logic                           acq_busy_i,
    // Channel unit
    input  logic [                NCH-1:0] run_i,
    output logic                           prop_valid_o,
    input  logic                           prop_ready_i,
    output logic [ acg_pkg::CHAN_ID_W-1:0] prop_chan_o,
    output logic [  acg_pkg::PROP_G_W-1:0] prop_epochs_o,
    input  logic                           prop_busy_i,
    input  logic                           prop_err_i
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
  acg_pkg::acg_slot_done_t  [NL-1:0] done;
  acg_pkg::acg_sbuf_wstat_t [NP-1:0] wstat;
  acg_pkg::acg_prop_req_t            prop;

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

  assign done          = done_i;
  assign wstat         = wstat_i;
  assign prop_chan_o   = prop.chan;
  assign prop_epochs_o = prop.epochs;

  acg_pwr_core #(
      .CFG      (CFG),
      .req_t    (acg_pkg::acg_reg_req_t),
      .rsp_t    (acg_pkg::acg_reg_rsp_t),
      .BASE_ADDR(20'h6_1000)
  ) u_pwr (
      .clk_i         (clk_i),
      .rst_ni        (rst_dut_n),
      .reg_req_i     (reg_req),
      .reg_rsp_o     (reg_rsp),
      .quiesce_req_i (quiesce_req_i),
      .quiesce_done_o(quiesce_done_o),
      .work_pending_o(work_pending_o),
      .job_running_o (job_running_o),
      .park_o        (park_o),
      .parked_i      (parked_i),
      .lane_clk_en_o (lane_clk_en_o),
      .done_i        (done),
      .wstat_i       (wstat),
      .trk_busy_i    (trk_busy_i),
      .jobq_quiesce_o(jobq_quiesce_o),
      .jobq_busy_i   (jobq_busy_i),
      .jobq_pending_i(jobq_pending_i),
      .acq_busy_i    (acq_busy_i),
      .run_i         (run_i),
      .prop_valid_o  (prop_valid_o),
      .prop_ready_i  (prop_ready_i),
      .prop_o        (prop),
      .prop_busy_i   (prop_busy_i),
      .prop_err_i    (prop_err_i)
  );

endmodule
