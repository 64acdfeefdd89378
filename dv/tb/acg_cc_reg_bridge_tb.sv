// acg_cc_reg_bridge_tb: test wrapper of acg_reg_bridge with the acg_pkg register-port structs.
// Function: flat source-side requester port (src_*) and destination-side responder port
//   (dst_*) for cocotb; no logic.
// Latency: that of acg_reg_bridge.
// Handshakes: acg_pkg register port on both sides.
module acg_cc_reg_bridge_tb #(
    parameter int unsigned ALIVE_CYCLES = 4
) (
    // Source domain
    input  logic                           src_clk,
    input  logic                           src_rst_n,
    input  logic                           src_valid,
    input  logic                           src_write,
    input  logic [acg_pkg::REG_ADDR_W-1:0] src_addr,
    input  logic [acg_pkg::REG_DATA_W-1:0] src_wdata,
    input  logic [acg_pkg::REG_STRB_W-1:0] src_wstrb,
    output logic                           src_ready,
    output logic [acg_pkg::REG_DATA_W-1:0] src_rdata,
    output logic                           src_err,
    // Destination domain
    input  logic                           dst_clk,
    input  logic                           dst_rst_n,
    output logic                           dst_valid,
    output logic                           dst_write,
    output logic [acg_pkg::REG_ADDR_W-1:0] dst_addr,
    output logic [acg_pkg::REG_DATA_W-1:0] dst_wdata,
    output logic [acg_pkg::REG_STRB_W-1:0] dst_wstrb,
    input  logic                           dst_ready,
    input  logic [acg_pkg::REG_DATA_W-1:0] dst_rdata,
    input  logic                           dst_err
);

  // The design sees each clock only from the clock's first falling edge that the test
  // drives (acg_tb_clk_rst: the random initial state may start a clock input high, a
  // rising edge at time 0 with random inputs); the resets pass straight.
  logic src_clk_g;
  logic dst_clk_g;

  acg_tb_clk_rst #(
      .CLK_HOLD       (1'b1),
      .RST_EDGE_ON_ARM(1'b0)
  ) u_src_clk_rst (
      .arm_i (1'b1),
      .clk_i (src_clk),
      .rst_ni(src_rst_n),
      .clk_o (src_clk_g),
      .rst_no()
  );

  acg_tb_clk_rst #(
      .CLK_HOLD       (1'b1),
      .RST_EDGE_ON_ARM(1'b0)
  ) u_dst_clk_rst (
      .arm_i (1'b1),
      .clk_i (dst_clk),
      .rst_ni(dst_rst_n),
      .clk_o (dst_clk_g),
      .rst_no()
  );

  acg_pkg::acg_reg_req_t src_req;
  acg_pkg::acg_reg_rsp_t src_rsp;
  acg_pkg::acg_reg_req_t dst_req;
  acg_pkg::acg_reg_rsp_t dst_rsp;

  // Source side: the test's requester. Destination side: the test's responder, opened here
  // (the one responder-side port among the wrappers).
  acg_tb_reg_port u_src_port (
      .valid_i(src_valid),
      .write_i(src_write),
      .addr_i (src_addr),
      .wdata_i(src_wdata),
      .wstrb_i(src_wstrb),
      .ready_o(src_ready),
      .rdata_o(src_rdata),
      .err_o  (src_err),
      .req_o  (src_req),
      .rsp_i  (src_rsp)
  );

  always_comb begin
    dst_rsp       = '0;
    dst_rsp.ready = dst_ready;
    dst_rsp.rdata = dst_rdata;
    dst_rsp.err   = dst_err;
  end

  assign dst_valid = dst_req.valid;
  assign dst_write = dst_req.write;
  assign dst_addr  = dst_req.addr;
  assign dst_wdata = dst_req.wdata;
  assign dst_wstrb = dst_req.wstrb;

  acg_reg_bridge #(
      .req_t       (acg_pkg::acg_reg_req_t),
      .rsp_t       (acg_pkg::acg_reg_rsp_t),
      .ALIVE_CYCLES(ALIVE_CYCLES)
  ) u_dut (
      .src_clk_i (src_clk_g),
      .src_rst_ni(src_rst_n),
      .src_req_i (src_req),
      .src_rsp_o (src_rsp),
      .dst_clk_i (dst_clk_g),
      .dst_rst_ni(dst_rst_n),
      .dst_req_o (dst_req),
      .dst_rsp_i (dst_rsp)
  );

endmodule
