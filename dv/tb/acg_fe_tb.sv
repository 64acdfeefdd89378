// acg_fe_tb: Verilator testbench wrapper of one front-end conditioner and the time base.
// Function: instantiates acg_timebase (registers at 0x18000) and acg_fe (port 0, registers
//   at 0x10000) with CFG = `ACG_CFG, and breaks their register-port structs, the output
//   word and the spectrum-dump beat (its valid is spec_valid_o) into flat signals for cocotb.
//   The two register ports are separate (fe_reg_*, tb_reg_*); the test drives each with its
//   own requester.
// Latency: none (wiring only).
// Handshakes: those of acg_fe and acg_timebase; clocks and resets are driven by the test.
`ifndef ACG_CFG
`define ACG_CFG acg_pkg::ACG_CFG_MAIN
`endif

module acg_fe_tb #(
    parameter acg_pkg::acg_cfg_t CFG = `ACG_CFG
) (
    // Clocks and resets
    input  logic                                               clk_smp,
    input  logic                                               rst_smp_n,
    input  logic                                               clk_core,
    input  logic                                               rst_core_n,
    // RF sample port (sample clock)
    input  logic                                               rf_valid,
    input  logic [                    acg_pkg::SMP_CODE_W-1:0] rf_i,
    input  logic [                    acg_pkg::SMP_CODE_W-1:0] rf_q,
    // Time capture strobe (asynchronous) and time base count
    input  logic                                               tcap,
    output logic [                        acg_pkg::TIME_W-1:0] time_cnt,
    // Conditioner register port (sample clock)
    input  logic                                               fe_reg_valid,
    input  logic                                               fe_reg_write,
    input  logic [                    acg_pkg::REG_ADDR_W-1:0] fe_reg_addr,
    input  logic [                    acg_pkg::REG_DATA_W-1:0] fe_reg_wdata,
    input  logic [                    acg_pkg::REG_STRB_W-1:0] fe_reg_wstrb,
    output logic                                               fe_reg_ready,
    output logic [                    acg_pkg::REG_DATA_W-1:0] fe_reg_rdata,
    output logic                                               fe_reg_err,
    // Time base register port (sample clock)
    input  logic                                               tb_reg_valid,
    input  logic                                               tb_reg_write,
    input  logic [                    acg_pkg::REG_ADDR_W-1:0] tb_reg_addr,
    input  logic [                    acg_pkg::REG_DATA_W-1:0] tb_reg_wdata,
    input  logic [                    acg_pkg::REG_STRB_W-1:0] tb_reg_wstrb,
    output logic                                               tb_reg_ready,
    output logic [                    acg_pkg::REG_DATA_W-1:0] tb_reg_rdata,
    output logic                                               tb_reg_err,
    // Drop and interference events (sample clock)
    output logic                                               drop_evt,
    output logic                                               intf_evt,
    // Output word, FIFO read side (core clock)
    output logic                                               word_valid,
    input  logic                                               word_ready,
    output logic [acg_pkg::SMP_PER_WORD*acg_pkg::SMP_IQ_W-1:0] word_smp,
    output logic [                        acg_pkg::TIME_W-1:0] word_ttag,
    output logic                                               word_disc,
    // Spectrum-dump beats (core clock)
    output logic                                               spec_valid,
    input  logic                                               spec_ready,
    output logic                                               spec_last,
    output logic [                    acg_pkg::DMA_BEAT_W-1:0] spec_data
);

  // Reset arm (acg_tb_clk_rst): the units' resets are held asserted until the test sets
  // rst_arm (with the resets low), so that no assertion samples the random initial state in
  // the first evaluation; the clocks pass straight.
  logic rst_arm = 1'b0;
  logic rst_smp_dut_n;
  logic rst_core_dut_n;

  acg_tb_clk_rst #(
      .CLK_HOLD       (1'b0),
      .RST_EDGE_ON_ARM(1'b0)
  ) u_clk_smp_rst (
      .arm_i (rst_arm),
      .clk_i (clk_smp),
      .rst_ni(rst_smp_n),
      .clk_o (),
      .rst_no(rst_smp_dut_n)
  );

  acg_tb_clk_rst #(
      .CLK_HOLD       (1'b0),
      .RST_EDGE_ON_ARM(1'b0)
  ) u_clk_core_rst (
      .arm_i (rst_arm),
      .clk_i (clk_core),
      .rst_ni(rst_core_n),
      .clk_o (),
      .rst_no(rst_core_dut_n)
  );

  acg_pkg::acg_reg_req_t  fe_req;
  acg_pkg::acg_reg_rsp_t  fe_rsp;
  acg_pkg::acg_reg_req_t  tb_req;
  acg_pkg::acg_reg_rsp_t  tb_rsp;
  acg_pkg::acg_sword_t    word;
  acg_pkg::acg_rec_beat_t spec;

  acg_tb_reg_port u_fe_reg_port (
      .valid_i(fe_reg_valid),
      .write_i(fe_reg_write),
      .addr_i (fe_reg_addr),
      .wdata_i(fe_reg_wdata),
      .wstrb_i(fe_reg_wstrb),
      .ready_o(fe_reg_ready),
      .rdata_o(fe_reg_rdata),
      .err_o  (fe_reg_err),
      .req_o  (fe_req),
      .rsp_i  (fe_rsp)
  );

  acg_tb_reg_port u_tb_reg_port (
      .valid_i(tb_reg_valid),
      .write_i(tb_reg_write),
      .addr_i (tb_reg_addr),
      .wdata_i(tb_reg_wdata),
      .wstrb_i(tb_reg_wstrb),
      .ready_o(tb_reg_ready),
      .rdata_o(tb_reg_rdata),
      .err_o  (tb_reg_err),
      .req_o  (tb_req),
      .rsp_i  (tb_rsp)
  );

  assign word_smp  = word.smp;
  assign word_ttag = word.ttag;
  assign word_disc = word.disc;
  assign spec_last = spec.last;
  assign spec_data = spec.data;

  acg_timebase #(
      .req_t(acg_pkg::acg_reg_req_t),
      .rsp_t(acg_pkg::acg_reg_rsp_t),
      .BASE (20'h1_8000)
  ) u_timebase (
      .clk_i      (clk_smp),
      .rst_ni     (rst_smp_dut_n),
      .tcap_i     (tcap),
      .time_o     (time_cnt),
      .cap_valid_o(),
      .cap_time_o (),
      .reg_req_i  (tb_req),
      .reg_rsp_o  (tb_rsp)
  );

  acg_fe #(
      .CFG  (CFG),
      .req_t(acg_pkg::acg_reg_req_t),
      .rsp_t(acg_pkg::acg_reg_rsp_t),
      .BASE (20'h1_0000)
  ) u_fe (
      .clk_i       (clk_smp),
      .rst_ni      (rst_smp_dut_n),
      .rf_valid_i  (rf_valid),
      .rf_i_i      (rf_i),
      .rf_q_i      (rf_q),
      .time_i      (time_cnt),
      .reg_req_i   (fe_req),
      .reg_rsp_o   (fe_rsp),
      .drop_evt_o  (drop_evt),
      .intf_evt_o  (intf_evt),
      .core_clk_i  (clk_core),
      .core_rst_ni (rst_core_dut_n),
      .word_valid_o(word_valid),
      .word_o      (word),
      .word_ready_i(word_ready),
      .spec_valid_o(spec_valid),
      .spec_o      (spec),
      .spec_ready_i(spec_ready)
  );

  // The beat's own valid bit repeats spec_valid.
  logic unused_spec_valid_bit;
  assign unused_spec_valid_bit = spec.valid;

endmodule
