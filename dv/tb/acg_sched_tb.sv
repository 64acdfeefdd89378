// acg_sched_tb: Verilator testbench wrapper of the channel scheduler.
// Function: acg_sched (CFG = `ACG_CFG, registers at 0x60000) with every struct port and
//   every per-band or per-lane array flattened into a vector of the same bits for cocotb
//   (element 0 in the least significant bits).
// Latency: none (wiring only).
// Handshakes: those of acg_sched; clock, reset and all inputs come from the test.
`ifndef ACG_CFG
`define ACG_CFG acg_pkg::ACG_CFG_MAIN
`endif

module acg_sched_tb #(
    parameter  acg_pkg::acg_cfg_t CFG     = `ACG_CFG,
    localparam int unsigned       NCH     = CFG.num_chan,
    localparam int unsigned       NL      = CFG.num_lanes,
    localparam int unsigned       NP      = CFG.num_ports,
    localparam int unsigned       WSTAT_W = $bits(acg_pkg::acg_sbuf_wstat_t),
    localparam int unsigned       EV_W    = $bits(acg_pkg::acg_chan_ev_t),
    localparam int unsigned       GRANT_W = $bits(acg_pkg::acg_slot_grant_t),
    localparam int unsigned       DONE_W  = $bits(acg_pkg::acg_slot_done_t),
    localparam int unsigned       NCOWB_W = $bits(acg_pkg::acg_nco_wb_t)
) (
    // Clock and reset
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Writer status of each band
    input  logic [         NP*WSTAT_W-1:0] wstat_i,
    // Channel events
    input  logic [               EV_W-1:0] chan_ev_i,
    // Slot grants and slot ends
    output logic [                 NL-1:0] grant_valid_o,
    input  logic [                 NL-1:0] grant_ready_i,
    output logic [         NL*GRANT_W-1:0] grant_o,
    input  logic [          NL*DONE_W-1:0] done_i,
    // Loop engine write-back
    input  logic [            NCOWB_W-1:0] nco_wb_i,
    // Lane status
    input  logic [                 NL-1:0] lane_en_i,
    input  logic [                 NL-1:0] lane_busy_i,
    input  logic [                 NL-1:0] lane_word_i,
    // Channel unit, interrupt, power control
    output logic [                NCH-1:0] idle_o,
    output logic                           overrun_evt_o,
    input  logic                           park_i,
    output logic                           parked_o,
    // Register port
    input  logic                           reg_valid,
    input  logic                           reg_write,
    input  logic [acg_pkg::REG_ADDR_W-1:0] reg_addr,
    input  logic [acg_pkg::REG_DATA_W-1:0] reg_wdata,
    input  logic [acg_pkg::REG_STRB_W-1:0] reg_wstrb,
    output logic                           reg_ready,
    output logic [acg_pkg::REG_DATA_W-1:0] reg_rdata,
    output logic                           reg_err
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
  acg_pkg::acg_sbuf_wstat_t [NP-1:0] wstat;
  acg_pkg::acg_chan_ev_t             chan_ev;
  acg_pkg::acg_slot_grant_t [NL-1:0] grant;
  acg_pkg::acg_slot_done_t  [NL-1:0] done;
  acg_pkg::acg_nco_wb_t              nco_wb;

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

  assign wstat   = wstat_i;
  assign chan_ev = chan_ev_i;
  assign grant_o = grant;
  assign done    = done_i;
  assign nco_wb  = nco_wb_i;

  acg_sched #(
      .CFG      (CFG),
      .req_t    (acg_pkg::acg_reg_req_t),
      .rsp_t    (acg_pkg::acg_reg_rsp_t),
      .BASE_ADDR(20'h6_0000)
  ) u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_dut_n),
      .wstat_i      (wstat),
      .chan_ev_i    (chan_ev),
      .grant_valid_o(grant_valid_o),
      .grant_ready_i(grant_ready_i),
      .grant_o      (grant),
      .done_i       (done),
      .nco_wb_i     (nco_wb),
      .lane_en_i    (lane_en_i),
      .lane_busy_i  (lane_busy_i),
      .lane_word_i  (lane_word_i),
      .idle_o       (idle_o),
      .overrun_evt_o(overrun_evt_o),
      .park_i       (park_i),
      .parked_o     (parked_o),
      .reg_req_i    (reg_req),
      .reg_rsp_o    (reg_rsp)
  );

endmodule
