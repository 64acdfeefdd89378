// acg_tb_top: top-level testbench wrapper of acg_top for cocotb on Verilator.
// Function: instantiates acg_top (u_top) with CFG = `ACG_CFG, breaks its AXI4-Lite and AXI4
//   struct ports into flat signals named for cocotbext-axi (s_axil_* subordinate, m_axi_*
//   write manager through acg_tb_axi_wr_port), and instantiates the protocol checkers of
//   dv/sva on the AXI4-Lite subordinate, the AXI4 write manager (in acg_tb_axi_wr_port), the
//   RF sample ports and the Q-Channel.
// Latency: none (wiring only).
// Handshakes: those of acg_top's ports; all clocks and resets are driven by the test.
`ifndef ACG_CFG
`define ACG_CFG acg_pkg::ACG_CFG_MAIN
`endif

module acg_tb_top #(
    parameter acg_pkg::acg_cfg_t CFG = `ACG_CFG
) (
    // Clocks, resets, test mode
    input  logic                                                     clk_smp,
    input  logic                                                     clk_core,
    input  logic                                                     clk_bus,
    input  logic                                                     rst_smp_n,
    input  logic                                                     rst_core_n,
    input  logic                                                     rst_bus_n,
    input  logic                                                     test_mode,
    // RF sample ports (sample clock)
    input  logic [       CFG.num_ports-1:0]                          rf_valid,
    input  logic [       CFG.num_ports-1:0][acg_pkg::SMP_CODE_W-1:0] rf_i,
    input  logic [       CFG.num_ports-1:0][acg_pkg::SMP_CODE_W-1:0] rf_q,
    // AXI4-Lite subordinate (bus clock)
    input  logic [acg_pkg::AXIL_ADDR_W-1:0]                          s_axil_awaddr,
    input  logic [                     2:0]                          s_axil_awprot,
    input  logic                                                     s_axil_awvalid,
    output logic                                                     s_axil_awready,
    input  logic [acg_pkg::AXIL_DATA_W-1:0]                          s_axil_wdata,
    input  logic [acg_pkg::AXIL_STRB_W-1:0]                          s_axil_wstrb,
    input  logic                                                     s_axil_wvalid,
    output logic                                                     s_axil_wready,
    output logic [                     1:0]                          s_axil_bresp,
    output logic                                                     s_axil_bvalid,
    input  logic                                                     s_axil_bready,
    input  logic [acg_pkg::AXIL_ADDR_W-1:0]                          s_axil_araddr,
    input  logic [                     2:0]                          s_axil_arprot,
    input  logic                                                     s_axil_arvalid,
    output logic                                                     s_axil_arready,
    output logic [acg_pkg::AXIL_DATA_W-1:0]                          s_axil_rdata,
    output logic [                     1:0]                          s_axil_rresp,
    output logic                                                     s_axil_rvalid,
    input  logic                                                     s_axil_rready,
    // AXI4 write manager (bus clock)
    output logic [   acg_pkg::AXI_ID_W-1:0]                          m_axi_awid,
    output logic [ acg_pkg::AXI_ADDR_W-1:0]                          m_axi_awaddr,
    output logic [  acg_pkg::AXI_LEN_W-1:0]                          m_axi_awlen,
    output logic [                     2:0]                          m_axi_awsize,
    output logic [                     1:0]                          m_axi_awburst,
    output logic                                                     m_axi_awlock,
    output logic [                     3:0]                          m_axi_awcache,
    output logic [                     2:0]                          m_axi_awprot,
    output logic [                     3:0]                          m_axi_awqos,
    output logic                                                     m_axi_awvalid,
    input  logic                                                     m_axi_awready,
    output logic [ acg_pkg::AXI_DATA_W-1:0]                          m_axi_wdata,
    output logic [ acg_pkg::AXI_STRB_W-1:0]                          m_axi_wstrb,
    output logic                                                     m_axi_wlast,
    output logic                                                     m_axi_wvalid,
    input  logic                                                     m_axi_wready,
    input  logic [   acg_pkg::AXI_ID_W-1:0]                          m_axi_bid,
    input  logic [                     1:0]                          m_axi_bresp,
    input  logic                                                     m_axi_bvalid,
    output logic                                                     m_axi_bready,
    // Time-capture strobe (asynchronous)
    input  logic                                                     time_capture,
    // Q-Channel (bus clock)
    input  logic                                                     qreqn,
    output logic                                                     qacceptn,
    output logic                                                     qdeny,
    output logic                                                     qactive,
    // Interrupts (index = acg_pkg::acg_irq_e)
    output logic [    acg_pkg::NUM_IRQ-1:0]                          irq,
    // Protocol checker handshake counters, read by the tests at the end of a run
    output logic [                    31:0]                          chk_axil_aw_cnt,
    output logic [                    31:0]                          chk_axil_w_cnt,
    output logic [                    31:0]                          chk_axil_b_cnt,
    output logic [                    31:0]                          chk_axil_ar_cnt,
    output logic [                    31:0]                          chk_axil_r_cnt,
    output logic [                    31:0]                          chk_axi_aw_cnt,
    output logic [                    31:0]                          chk_axi_wlast_cnt,
    output logic [                    31:0]                          chk_axi_b_cnt
);

  // The design sees each clock only from the clock's first falling edge that the test
  // drives (acg_tb_clk_rst: the random initial state may start a clock input high, a
  // rising edge at time 0 with random inputs); the resets pass straight.
  logic clk_smp_g;
  logic clk_core_g;
  logic clk_bus_g;

  acg_tb_clk_rst #(
      .CLK_HOLD       (1'b1),
      .RST_EDGE_ON_ARM(1'b0)
  ) u_clk_smp_rst (
      .arm_i (1'b1),
      .clk_i (clk_smp),
      .rst_ni(rst_smp_n),
      .clk_o (clk_smp_g),
      .rst_no()
  );

  acg_tb_clk_rst #(
      .CLK_HOLD       (1'b1),
      .RST_EDGE_ON_ARM(1'b0)
  ) u_clk_core_rst (
      .arm_i (1'b1),
      .clk_i (clk_core),
      .rst_ni(rst_core_n),
      .clk_o (clk_core_g),
      .rst_no()
  );

  acg_tb_clk_rst #(
      .CLK_HOLD       (1'b1),
      .RST_EDGE_ON_ARM(1'b0)
  ) u_clk_bus_rst (
      .arm_i (1'b1),
      .clk_i (clk_bus),
      .rst_ni(rst_bus_n),
      .clk_o (clk_bus_g),
      .rst_no()
  );

  acg_pkg::acg_axil_req_t axil_req;
  acg_pkg::acg_axil_rsp_t axil_rsp;
  acg_pkg::acg_axi_req_t  axi_req;
  acg_pkg::acg_axi_rsp_t  axi_rsp;

  // AXI4-Lite request struct from the flat inputs
  always_comb begin
    axil_req         = '0;
    axil_req.awaddr  = s_axil_awaddr;
    axil_req.awprot  = s_axil_awprot;
    axil_req.awvalid = s_axil_awvalid;
    axil_req.wdata   = s_axil_wdata;
    axil_req.wstrb   = s_axil_wstrb;
    axil_req.wvalid  = s_axil_wvalid;
    axil_req.bready  = s_axil_bready;
    axil_req.araddr  = s_axil_araddr;
    axil_req.arprot  = s_axil_arprot;
    axil_req.arvalid = s_axil_arvalid;
    axil_req.rready  = s_axil_rready;
  end

  assign s_axil_awready = axil_rsp.awready;
  assign s_axil_wready  = axil_rsp.wready;
  assign s_axil_bresp   = axil_rsp.bresp;
  assign s_axil_bvalid  = axil_rsp.bvalid;
  assign s_axil_arready = axil_rsp.arready;
  assign s_axil_rdata   = axil_rsp.rdata;
  assign s_axil_rresp   = axil_rsp.rresp;
  assign s_axil_rvalid  = axil_rsp.rvalid;

  acg_top #(
      .CFG       (CFG),
      .axil_req_t(acg_pkg::acg_axil_req_t),
      .axil_rsp_t(acg_pkg::acg_axil_rsp_t),
      .axi_req_t (acg_pkg::acg_axi_req_t),
      .axi_rsp_t (acg_pkg::acg_axi_rsp_t)
  ) u_top (
      .clk_smp_i     (clk_smp_g),
      .rst_smp_ni    (rst_smp_n),
      .clk_core_i    (clk_core_g),
      .rst_core_ni   (rst_core_n),
      .clk_bus_i     (clk_bus_g),
      .rst_bus_ni    (rst_bus_n),
      .test_mode_i   (test_mode),
      .rf_valid_i    (rf_valid),
      .rf_i_i        (rf_i),
      .rf_q_i        (rf_q),
      .axil_req_i    (axil_req),
      .axil_rsp_o    (axil_rsp),
      .axi_req_o     (axi_req),
      .axi_rsp_i     (axi_rsp),
      .time_capture_i(time_capture),
      .qreqn_i       (qreqn),
      .qacceptn_o    (qacceptn),
      .qdeny_o       (qdeny),
      .qactive_o     (qactive),
      .irq_o         (irq)
  );

  // Protocol checkers (the AXI4 write manager's is in u_axi_port)

  acg_axil_chk u_axil_chk (
      .clk_i    (clk_bus_g),
      .rst_ni   (rst_bus_n),
      .awaddr_i (s_axil_awaddr),
      .awprot_i (s_axil_awprot),
      .awvalid_i(s_axil_awvalid),
      .awready_i(s_axil_awready),
      .wdata_i  (s_axil_wdata),
      .wstrb_i  (s_axil_wstrb),
      .wvalid_i (s_axil_wvalid),
      .wready_i (s_axil_wready),
      .bresp_i  (s_axil_bresp),
      .bvalid_i (s_axil_bvalid),
      .bready_i (s_axil_bready),
      .araddr_i (s_axil_araddr),
      .arprot_i (s_axil_arprot),
      .arvalid_i(s_axil_arvalid),
      .arready_i(s_axil_arready),
      .rdata_i  (s_axil_rdata),
      .rresp_i  (s_axil_rresp),
      .rvalid_i (s_axil_rvalid),
      .rready_i (s_axil_rready),
      .aw_cnt_o (chk_axil_aw_cnt),
      .w_cnt_o  (chk_axil_w_cnt),
      .b_cnt_o  (chk_axil_b_cnt),
      .ar_cnt_o (chk_axil_ar_cnt),
      .r_cnt_o  (chk_axil_r_cnt)
  );

  acg_tb_axi_wr_port u_axi_port (
      .clk_i          (clk_bus_g),
      .rst_ni         (rst_bus_n),
      .req_i          (axi_req),
      .rsp_o          (axi_rsp),
      .awid_o         (m_axi_awid),
      .awaddr_o       (m_axi_awaddr),
      .awlen_o        (m_axi_awlen),
      .awsize_o       (m_axi_awsize),
      .awburst_o      (m_axi_awburst),
      .awlock_o       (m_axi_awlock),
      .awcache_o      (m_axi_awcache),
      .awprot_o       (m_axi_awprot),
      .awqos_o        (m_axi_awqos),
      .awvalid_o      (m_axi_awvalid),
      .awready_i      (m_axi_awready),
      .wdata_o        (m_axi_wdata),
      .wstrb_o        (m_axi_wstrb),
      .wlast_o        (m_axi_wlast),
      .wvalid_o       (m_axi_wvalid),
      .wready_i       (m_axi_wready),
      .bid_i          (m_axi_bid),
      .bresp_i        (m_axi_bresp),
      .bvalid_i       (m_axi_bvalid),
      .bready_o       (m_axi_bready),
      .chk_aw_cnt_o   (chk_axi_aw_cnt),
      .chk_wlast_cnt_o(chk_axi_wlast_cnt),
      .chk_b_cnt_o    (chk_axi_b_cnt)
  );

  acg_rf_chk #(
      .NUM_PORTS(CFG.num_ports),
      .SMP_BITS (CFG.smp_bits)
  ) u_rf_chk (
      .clk_i     (clk_smp_g),
      .rst_ni    (rst_smp_n),
      .rf_valid_i(rf_valid),
      .rf_i_i    (rf_i),
      .rf_q_i    (rf_q)
  );

  acg_qch_chk u_qch_chk (
      .clk_i     (clk_bus_g),
      .rst_ni    (rst_bus_n),
      .qreqn_i   (qreqn),
      .qacceptn_i(qacceptn),
      .qdeny_i   (qdeny),
      .qactive_i (qactive)
  );

endmodule
