// acg_codegen_tb: Verilator testbench wrapper of the lane code generator.
// Function: acg_codegen (CFG = `ACG_CFG) with the memory-code RAM acg_code_ram (registers at
//   0x80000) on read client 0 through acg_tb_code_ram; the other read clients are idle.
//   Struct ports are flat vectors of the same bits for cocotb; rep_o element [f][n] is bits
//   [5*(f*L+n) +: 5].
// Latency: none (wiring only).
// Handshakes: those of acg_codegen and acg_code_ram; clock and reset come from the test.
`ifndef ACG_CFG
`define ACG_CFG acg_pkg::ACG_CFG_MAIN
`endif

module acg_codegen_tb #(
    parameter  acg_pkg::acg_cfg_t CFG     = `ACG_CFG,
    localparam int unsigned       L       = CFG.lane_smp,
    localparam int unsigned       F       = CFG.num_fingers,
    localparam int unsigned       NUM_RD  = CFG.num_lanes + 1,
    localparam int unsigned       STATE_W = $bits(acg_pkg::acg_lane_state_t),
    localparam int unsigned       CFG_W   = $bits(acg_pkg::acg_lane_cfg_t),
    localparam int unsigned       WB_W    = $bits(acg_codegen_pkg::acg_cg_wb_t),
    localparam int unsigned       REP_W   = acg_codegen_pkg::REP_W
) (
    // Clock and reset
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Next context
    input  logic                           nxt_valid_i,
    output logic                           nxt_ready_o,
    input  logic [            STATE_W-1:0] nxt_state_i,
    input  logic [              CFG_W-1:0] nxt_cfg_i,
    // Word stream
    input  logic                           swap_i,
    input  logic                           adv_i,
    // Replica output
    output logic                           rep_valid_o,
    output logic [          F*L*REP_W-1:0] rep_o,
    output logic [                  L-1:0] mask_o,
    output logic                           close_o,
    output logic [                    3:0] bpos_o,
    output logic [               WB_W-1:0] wb_code_o,
    // Host window of the memory-code RAM
    input  logic                           reg_valid,
    input  logic                           reg_write,
    input  logic [acg_pkg::REG_ADDR_W-1:0] reg_addr,
    input  logic [acg_pkg::REG_DATA_W-1:0] reg_wdata,
    input  logic [acg_pkg::REG_STRB_W-1:0] reg_wstrb,
    output logic                           reg_ready,
    output logic [acg_pkg::REG_DATA_W-1:0] reg_rdata,
    output logic                           reg_err
);

  localparam int unsigned ADDR_W = $clog2(CFG.code_slots * CFG.code_chips / 64);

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

  acg_codegen_pkg::acg_cg_wb_t                                wb_code;
  logic signed                 [     F-1:0][L-1:0][REP_W-1:0] rep;
  logic                        [     4-1:0]                   bpos;
  logic                                                       mem_req;
  logic                        [ADDR_W-1:0]                   mem_addr;
  logic                                                       mem_gnt;
  logic                                                       mem_rvalid;
  logic                        [      63:0]                   mem_rdata;

  assign rep_o     = rep;
  assign bpos_o    = bpos;
  assign wb_code_o = wb_code;

  acg_codegen #(
      .CFG(CFG)
  ) u_codegen (
      .clk_i       (clk_i),
      .rst_ni      (rst_dut_n),
      .nxt_valid_i (nxt_valid_i),
      .nxt_ready_o (nxt_ready_o),
      .nxt_state_i (nxt_state_i),
      .nxt_cfg_i   (nxt_cfg_i),
      .swap_i      (swap_i),
      .adv_i       (adv_i),
      .rep_valid_o (rep_valid_o),
      .rep_o       (rep),
      .mask_o      (mask_o),
      .close_o     (close_o),
      .bpos_o      (bpos),
      .wb_code_o   (wb_code),
      .mem_req_o   (mem_req),
      .mem_addr_o  (mem_addr),
      .mem_gnt_i   (mem_gnt),
      .mem_rvalid_i(mem_rvalid),
      .mem_rdata_i (mem_rdata)
  );

  acg_tb_code_ram #(
      .CFG      (CFG),
      .NUM_RD   (NUM_RD),
      .CLIENT   (0),
      .BASE_ADDR(20'h8_0000)
  ) u_cram (
      .clk_i       (clk_i),
      .rst_ni      (rst_dut_n),
      .reg_valid_i (reg_valid),
      .reg_write_i (reg_write),
      .reg_addr_i  (reg_addr),
      .reg_wdata_i (reg_wdata),
      .reg_wstrb_i (reg_wstrb),
      .reg_ready_o (reg_ready),
      .reg_rdata_o (reg_rdata),
      .reg_err_o   (reg_err),
      .mem_req_i   (mem_req),
      .mem_addr_i  (mem_addr),
      .mem_gnt_o   (mem_gnt),
      .mem_rvalid_o(mem_rvalid),
      .mem_rdata_o (mem_rdata)
  );

endmodule
