// acg_dma_tb: unit testbench wrapper of acg_dma for cocotb on Verilator.
// Function: instantiates acg_dma (u_dma) with CFG = `ACG_CFG and the default register base
//   0x01000, breaks the record-port array, the register port (acg_tb_reg_port) and the AXI4
//   write manager (acg_tb_axi_wr_port) into flat signals (m_axi_* named for cocotbext-axi),
//   and checks the AXI4 write channels with acg_axi_wr_chk (in acg_tb_axi_wr_port).
// Latency: none (wiring only).
// Handshakes: those of acg_dma: record beats are valid-only, the register port is the
//   APB-like acg_pkg register protocol, AXI4 AW/W/B are valid/ready.
`ifndef ACG_CFG
`define ACG_CFG acg_pkg::ACG_CFG_MAIN
`endif

module acg_dma_tb #(
    parameter acg_pkg::acg_cfg_t CFG = `ACG_CFG
) (
    // Core domain
    input  logic                           clk_core,
    input  logic                           rst_core_n,
    input  logic [ acg_pkg::DMA_RINGS-1:0] rec_valid,
    input  logic [ acg_pkg::DMA_RINGS-1:0] rec_last,
    input  logic [acg_pkg::DMA_BEAT_W-1:0] rec_data_0,
    input  logic [acg_pkg::DMA_BEAT_W-1:0] rec_data_1,
    input  logic [acg_pkg::DMA_BEAT_W-1:0] rec_data_2,
    input  logic [acg_pkg::DMA_BEAT_W-1:0] rec_data_3,
    output logic                           rec_drop_evt,
    // Bus domain clock and reset
    input  logic                           clk_bus,
    input  logic                           rst_bus_n,
    // Register port (bus domain)
    input  logic                           reg_valid,
    input  logic                           reg_write,
    input  logic [acg_pkg::REG_ADDR_W-1:0] reg_addr,
    input  logic [acg_pkg::REG_DATA_W-1:0] reg_wdata,
    input  logic [acg_pkg::REG_STRB_W-1:0] reg_wstrb,
    output logic                           reg_ready,
    output logic [acg_pkg::REG_DATA_W-1:0] reg_rdata,
    output logic                           reg_err,
    // AXI4 write manager (bus domain)
    output logic [  acg_pkg::AXI_ID_W-1:0] m_axi_awid,
    output logic [acg_pkg::AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [ acg_pkg::AXI_LEN_W-1:0] m_axi_awlen,
    output logic [                    2:0] m_axi_awsize,
    output logic [                    1:0] m_axi_awburst,
    output logic                           m_axi_awlock,
    output logic [                    3:0] m_axi_awcache,
    output logic [                    2:0] m_axi_awprot,
    output logic [                    3:0] m_axi_awqos,
    output logic                           m_axi_awvalid,
    input  logic                           m_axi_awready,
    output logic [acg_pkg::AXI_DATA_W-1:0] m_axi_wdata,
    output logic [acg_pkg::AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                           m_axi_wlast,
    output logic                           m_axi_wvalid,
    input  logic                           m_axi_wready,
    input  logic [  acg_pkg::AXI_ID_W-1:0] m_axi_bid,
    input  logic [                    1:0] m_axi_bresp,
    input  logic                           m_axi_bvalid,
    output logic                           m_axi_bready,
    // Events, quiesce and idle (bus domain)
    output logic [ acg_pkg::DMA_RINGS-1:0] ring_thresh_evt,
    output logic [ acg_pkg::DMA_RINGS-1:0] ring_err_evt,
    input  logic                           quiesce,
    output logic                           idle,
    output logic                           full_drop,
    // Protocol checker handshake counters, read by the tests at the end of a run
    output logic [                   31:0] chk_axi_aw_cnt,
    output logic [                   31:0] chk_axi_wlast_cnt,
    output logic [                   31:0] chk_axi_b_cnt
);

  // The design sees each clock only from the clock's first falling edge that the test
  // drives (acg_tb_clk_rst: the random initial state may start a clock input high, a
  // rising edge at time 0 with random inputs); the resets pass straight.
  logic clk_core_g;
  logic clk_bus_g;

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

  localparam logic [acg_pkg::REG_ADDR_W-1:0] DMA_BASE = 20'h0_1000;

  acg_pkg::acg_rec_beat_t [ acg_pkg::DMA_RINGS-1:0] rec;
  acg_pkg::acg_reg_req_t                            reg_req;
  acg_pkg::acg_reg_rsp_t                            reg_rsp;
  acg_pkg::acg_axi_req_t                            axi_req;
  acg_pkg::acg_axi_rsp_t                            axi_rsp;
  logic                   [acg_pkg::DMA_BEAT_W-1:0] rec_data[acg_pkg::DMA_RINGS];

  assign rec_data[0] = rec_data_0;
  assign rec_data[1] = rec_data_1;
  assign rec_data[2] = rec_data_2;
  assign rec_data[3] = rec_data_3;

  always_comb begin
    for (int unsigned r = 0; r < acg_pkg::DMA_RINGS; r++) begin
      rec[r].valid = rec_valid[r];
      rec[r].last  = rec_last[r];
      rec[r].data  = rec_data[r];
    end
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

  acg_dma #(
      .CFG      (CFG),
      .axi_req_t(acg_pkg::acg_axi_req_t),
      .axi_rsp_t(acg_pkg::acg_axi_rsp_t),
      .reg_req_t(acg_pkg::acg_reg_req_t),
      .reg_rsp_t(acg_pkg::acg_reg_rsp_t),
      .BASE     (DMA_BASE)
  ) u_dma (
      .clk_core_i       (clk_core_g),
      .rst_core_ni      (rst_core_n),
      .rec_i            (rec),
      .rec_drop_evt_o   (rec_drop_evt),
      .stage_drop_o     (),
      .rec_valid_o      (),
      .core_busy_o      (),
      .clk_bus_i        (clk_bus_g),
      .rst_bus_ni       (rst_bus_n),
      .reg_req_i        (reg_req),
      .reg_rsp_o        (reg_rsp),
      .axi_req_o        (axi_req),
      .axi_rsp_i        (axi_rsp),
      .ring_thresh_evt_o(ring_thresh_evt),
      .ring_err_evt_o   (ring_err_evt),
      .quiesce_i        (quiesce),
      .idle_o           (idle),
      .full_drop_o      (full_drop),
      .cg_idle_o        ()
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

endmodule
