// acg_lock_tb: Verilator testbench wrapper of the lock, C/N0 and bit-sync unit.
// Function: acg_lock (CFG = `ACG_CFG, BASE_ADDR 0x98000) with the request and response
//   structs opened into flat fields, so that the test drives and reads them by name and not
//   by struct layout.
// Latency: none (wiring only).
// Handshakes: those of acg_lock; clock and reset come from the test.
`ifndef ACG_CFG
`define ACG_CFG acg_pkg::ACG_CFG_MAIN
`endif

module acg_lock_tb #(
    parameter  acg_pkg::acg_cfg_t CFG = `ACG_CFG,
    localparam int unsigned       NCH = CFG.num_chan
) (
    // Clock and reset
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Lock request
    input  logic                           lreq_valid_i,
    input  logic [                    6:0] lreq_chan_i,
    input  logic [                    3:0] lreq_gen_i,
    input  logic                           lreq_first_i,
    input  logic                           lreq_overrun_i,
    input  logic                           lreq_bs_en_i,
    input  logic                           lreq_sc_en_i,
    input  logic                           lreq_fl_en_i,
    input  logic                           lreq_cn0_en_i,
    input  logic                           lreq_sym_en_i,
    input  logic [                   31:0] lreq_i_p_i,
    input  logic [                   31:0] lreq_q_p_i,
    input  logic [                   31:0] lreq_code_corr_i,
    input  logic [                    6:0] lreq_sec_len_i,
    input  logic [                  127:0] lreq_sec_code_i,
    input  logic [                    6:0] lreq_sec_idx_i,
    input  logic [                  153:0] lreq_prof_i,
    // Lock response
    output logic                           lrsp_valid_o,
    output logic [                    6:0] lrsp_chan_o,
    output logic [                    3:0] lrsp_gen_o,
    output logic                           lrsp_opt_lock_o,
    output logic                           lrsp_pess_lock_o,
    output logic                           lrsp_false_lock_o,
    output logic [                   31:0] lrsp_fl_corr_o,
    output logic                           lrsp_bit_sync_o,
    output logic [                    4:0] lrsp_bit_pos_o,
    output logic                           lrsp_sec_sync_o,
    output logic                           lrsp_sec_new_o,
    output logic                           lrsp_sec_neg_o,
    output logic                           lrsp_cn0_valid_o,
    output logic [                   15:0] lrsp_cn0_o,
    output logic                           lrsp_sym_valid_o,
    output logic                           lrsp_sym_bit_o,
    output logic [                   15:0] lrsp_sym_soft_o,
    // Channel state
    output logic [                NCH-1:0] pess_lock_o,
    input  logic [                NCH-1:0] run_i,
    output logic                           lock_evt_o,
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

  // Reset arm and clock hold (acg_tb_clk_rst, as in the loop-engine wrapper): rst_arm is low
  // from time 0 and set by the test once rst_ni is driven low, so the asynchronous reset acts
  // on an edge from the random initial state; the unit's clock is held low until the first
  // falling edge of clk_i after that, so that no clock edge reaches an assertion before the
  // reset has acted.
  logic rst_arm = 1'b0;
  logic rst_dut_n;
  logic clk_dut;

  acg_tb_clk_rst #(
      .CLK_HOLD       (1'b1),
      .RST_EDGE_ON_ARM(1'b1)
  ) u_clk_rst (
      .arm_i (rst_arm),
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .clk_o (clk_dut),
      .rst_no(rst_dut_n)
  );

  acg_pkg::acg_lock_req_t lock_req;
  acg_pkg::acg_lock_rsp_t lock_rsp;
  acg_pkg::acg_reg_req_t  reg_req;
  acg_pkg::acg_reg_rsp_t  reg_rsp;

  always_comb begin
    lock_req           = '0;
    lock_req.valid     = lreq_valid_i;
    lock_req.chan      = lreq_chan_i;
    lock_req.gen       = lreq_gen_i;
    lock_req.first     = lreq_first_i;
    lock_req.overrun   = lreq_overrun_i;
    lock_req.bs_en     = lreq_bs_en_i;
    lock_req.sc_en     = lreq_sc_en_i;
    lock_req.fl_en     = lreq_fl_en_i;
    lock_req.cn0_en    = lreq_cn0_en_i;
    lock_req.sym_en    = lreq_sym_en_i;
    lock_req.i_p       = lreq_i_p_i;
    lock_req.q_p       = lreq_q_p_i;
    lock_req.code_corr = lreq_code_corr_i;
    lock_req.sec_len   = lreq_sec_len_i;
    lock_req.sec_code  = lreq_sec_code_i;
    lock_req.sec_idx   = lreq_sec_idx_i;
    lock_req.prof      = lreq_prof_i;
  end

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

  acg_lock #(
      .CFG      (CFG),
      .req_t    (acg_pkg::acg_reg_req_t),
      .rsp_t    (acg_pkg::acg_reg_rsp_t),
      .BASE_ADDR(20'h9_8000)
  ) u_lock (
      .clk_i      (clk_dut),
      .rst_ni     (rst_dut_n),
      .lock_req_i (lock_req),
      .lock_rsp_o (lock_rsp),
      .pess_lock_o(pess_lock_o),
      .run_i      (run_i),
      .lock_evt_o (lock_evt_o),
      .reg_req_i  (reg_req),
      .reg_rsp_o  (reg_rsp)
  );

  assign lrsp_valid_o      = lock_rsp.valid;
  assign lrsp_chan_o       = lock_rsp.chan;
  assign lrsp_gen_o        = lock_rsp.gen;
  assign lrsp_opt_lock_o   = lock_rsp.opt_lock;
  assign lrsp_pess_lock_o  = lock_rsp.pess_lock;
  assign lrsp_false_lock_o = lock_rsp.false_lock;
  assign lrsp_fl_corr_o    = lock_rsp.fl_corr;
  assign lrsp_bit_sync_o   = lock_rsp.bit_sync;
  assign lrsp_bit_pos_o    = lock_rsp.bit_pos;
  assign lrsp_sec_sync_o   = lock_rsp.sec_sync;
  assign lrsp_sec_new_o    = lock_rsp.sec_new;
  assign lrsp_sec_neg_o    = lock_rsp.sec_neg;
  assign lrsp_cn0_valid_o  = lock_rsp.cn0_valid;
  assign lrsp_cn0_o        = lock_rsp.cn0;
  assign lrsp_sym_valid_o  = lock_rsp.sym_valid;
  assign lrsp_sym_bit_o    = lock_rsp.sym_bit;
  assign lrsp_sym_soft_o   = lock_rsp.sym_soft;

endmodule
