// acg_lane_tb: Verilator testbench wrapper of the correlator lane.
// Function: acg_lane (CFG = `ACG_CFG, LANE 0) with the memory-code RAM acg_code_ram
//   (registers at 0x80000) on read client 0 through acg_tb_code_ram; the other read clients
//   are idle. The struct ports are flat vectors of the same bits for cocotb. dp_edges_o
//   counts the rising edges of the lane's gated datapath clock (a read-only probe of the
//   lane's gate output).
// Latency: none (wiring only).
// Handshakes: those of acg_lane and acg_code_ram; clock and reset come from the test.
`ifndef ACG_CFG
`define ACG_CFG acg_pkg::ACG_CFG_MAIN
`endif

module acg_lane_tb #(
    parameter  acg_pkg::acg_cfg_t CFG     = `ACG_CFG,
    localparam int unsigned       NUM_RD  = CFG.num_lanes + 1,
    localparam int unsigned       GRANT_W = $bits(acg_pkg::acg_slot_grant_t),
    localparam int unsigned       DONE_W  = $bits(acg_pkg::acg_slot_done_t),
    localparam int unsigned       CREQ_W  = $bits(acg_pkg::acg_ctx_req_t),
    localparam int unsigned       BEAT_W  = $bits(acg_pkg::acg_ctx_beat_t),
    localparam int unsigned       WB_W    = $bits(acg_pkg::acg_ctx_wb_t),
    localparam int unsigned       CMD_W   = $bits(acg_pkg::acg_sbuf_cmd_t),
    localparam int unsigned       DATA_W  = $bits(acg_pkg::acg_sbuf_data_t),
    localparam int unsigned       CLOSE_W = $bits(acg_pkg::acg_epoch_close_t)
) (
    // Clock and reset
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Test mode (forces the lane's datapath clock gate open)
    input  logic                           test_mode_i,
    // Rising edges of the lane's gated datapath clock (wraps)
    output logic [                   31:0] dp_edges_o,
    // Slot grant and slot end
    input  logic                           grant_valid_i,
    output logic                           grant_ready_o,
    input  logic [            GRANT_W-1:0] grant_i,
    output logic [             DONE_W-1:0] done_o,
    // Context load and write-back
    output logic                           ctx_req_valid_o,
    input  logic                           ctx_req_ready_i,
    output logic [             CREQ_W-1:0] ctx_req_o,
    input  logic [             BEAT_W-1:0] ctx_beat_i,
    output logic                           wb_valid_o,
    input  logic                           wb_ready_i,
    output logic [               WB_W-1:0] wb_o,
    // Sample-buffer read port
    output logic                           sb_cmd_valid_o,
    input  logic                           sb_cmd_ready_i,
    output logic [              CMD_W-1:0] sb_cmd_o,
    input  logic                           sb_data_valid_i,
    output logic                           sb_data_ready_o,
    input  logic [             DATA_W-1:0] sb_data_i,
    // Epoch close
    output logic                           close_valid_o,
    input  logic                           close_ready_i,
    output logic [            CLOSE_W-1:0] close_o,
    // Status
    output logic                           busy_o,
    output logic                           word_o,
    output logic                           active_o,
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

  acg_pkg::acg_slot_grant_t               grant;
  acg_pkg::acg_slot_done_t                done;
  acg_pkg::acg_ctx_req_t                  ctx_req;
  acg_pkg::acg_ctx_beat_t                 ctx_beat;
  acg_pkg::acg_ctx_wb_t                   wb;
  acg_pkg::acg_sbuf_cmd_t                 sb_cmd;
  acg_pkg::acg_sbuf_data_t                sb_data;
  acg_pkg::acg_epoch_close_t              close;
  logic                                   mem_req;
  logic                      [ADDR_W-1:0] mem_addr;
  logic                                   mem_gnt;
  logic                                   mem_rvalid;
  logic                      [      63:0] mem_rdata;

  assign grant     = grant_i;
  assign done_o    = done;
  assign ctx_req_o = ctx_req;
  assign ctx_beat  = ctx_beat_i;
  assign wb_o      = wb;
  assign sb_cmd_o  = sb_cmd;
  assign sb_data   = sb_data_i;
  assign close_o   = close;

  // Gated-clock edge counter: the testbench only reads the lane's gate output.
  always_ff @(posedge u_lane.clk_dp) begin
    dp_edges_o <= dp_edges_o + 32'd1;
  end

  acg_lane #(
      .CFG (CFG),
      .LANE(0)
  ) u_lane (
      .clk_i          (clk_i),
      .rst_ni         (rst_dut_n),
      .test_en_i      (test_mode_i),
      .grant_valid_i  (grant_valid_i),
      .grant_ready_o  (grant_ready_o),
      .grant_i        (grant),
      .done_o         (done),
      .ctx_req_valid_o(ctx_req_valid_o),
      .ctx_req_ready_i(ctx_req_ready_i),
      .ctx_req_o      (ctx_req),
      .ctx_beat_i     (ctx_beat),
      .wb_valid_o     (wb_valid_o),
      .wb_ready_i     (wb_ready_i),
      .wb_o           (wb),
      .sb_cmd_valid_o (sb_cmd_valid_o),
      .sb_cmd_ready_i (sb_cmd_ready_i),
      .sb_cmd_o       (sb_cmd),
      .sb_data_valid_i(sb_data_valid_i),
      .sb_data_ready_o(sb_data_ready_o),
      .sb_data_i      (sb_data),
      .close_valid_o  (close_valid_o),
      .close_ready_i  (close_ready_i),
      .close_o        (close),
      .mem_req_o      (mem_req),
      .mem_addr_o     (mem_addr),
      .mem_gnt_i      (mem_gnt),
      .mem_rvalid_i   (mem_rvalid),
      .mem_rdata_i    (mem_rdata),
      .busy_o         (busy_o),
      .word_o         (word_o),
      .active_o       (active_o)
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
