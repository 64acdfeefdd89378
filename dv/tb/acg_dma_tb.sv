// acg_dma_tb: unit testbench wrapper of acg_dma for cocotb on Verilator.
// Function: instantiates acg_dma (u_dma) with CFG = `ACG_CFG and the default register base
//   0x01000, breaks the record-port array, the register port and the AXI4 write manager
//   structs into flat signals (m_axi_* named for cocotbext-axi), and checks the AXI4 write
//   channels with acg_axi_wr_chk.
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

  // The simulator's random initial state may start a clock input high, which it takes as a
  // rising edge at time 0 with random inputs. The design sees each clock only from the
  // first falling edge that the test drives.
  logic clk_core_run;
  logic clk_core_g;
  logic clk_bus_run;
  logic clk_bus_g;
  initial begin
    clk_core_run = 1'b0;
    clk_bus_run  = 1'b0;
  end
  always @(negedge clk_core) clk_core_run <= 1'b1;
  always @(negedge clk_bus) clk_bus_run <= 1'b1;
  assign clk_core_g = clk_core & clk_core_run;
  assign clk_bus_g  = clk_bus & clk_bus_run;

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

  always_comb begin
    reg_req       = '0;
    reg_req.valid = reg_valid;
    reg_req.write = reg_write;
    reg_req.addr  = reg_addr;
    reg_req.wdata = reg_wdata;
    reg_req.wstrb = reg_wstrb;
  end

  assign reg_ready     = reg_rsp.ready;
  assign reg_rdata     = reg_rsp.rdata;
  assign reg_err       = reg_rsp.err;

  assign m_axi_awid    = axi_req.awid;
  assign m_axi_awaddr  = axi_req.awaddr;
  assign m_axi_awlen   = axi_req.awlen;
  assign m_axi_awsize  = axi_req.awsize;
  assign m_axi_awburst = axi_req.awburst;
  assign m_axi_awlock  = axi_req.awlock;
  assign m_axi_awcache = axi_req.awcache;
  assign m_axi_awprot  = axi_req.awprot;
  assign m_axi_awqos   = axi_req.awqos;
  assign m_axi_awvalid = axi_req.awvalid;
  assign m_axi_wdata   = axi_req.wdata;
  assign m_axi_wstrb   = axi_req.wstrb;
  assign m_axi_wlast   = axi_req.wlast;
  assign m_axi_wvalid  = axi_req.wvalid;
  assign m_axi_bready  = axi_req.bready;

  always_comb begin
    axi_rsp         = '0;
    axi_rsp.awready = m_axi_awready;
    axi_rsp.wready  = m_axi_wready;
    axi_rsp.bid     = m_axi_bid;
    axi_rsp.bresp   = m_axi_bresp;
    axi_rsp.bvalid  = m_axi_bvalid;
  end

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
      .full_drop_o      (full_drop)
  );

  acg_axi_wr_chk u_axi_chk (
      .clk_i      (clk_bus_g),
      .rst_ni     (rst_bus_n),
      .awid_i     (m_axi_awid),
      .awaddr_i   (m_axi_awaddr),
      .awlen_i    (m_axi_awlen),
      .awsize_i   (m_axi_awsize),
      .awburst_i  (m_axi_awburst),
      .awlock_i   (m_axi_awlock),
      .awcache_i  (m_axi_awcache),
      .awprot_i   (m_axi_awprot),
      .awqos_i    (m_axi_awqos),
      .awvalid_i  (m_axi_awvalid),
      .awready_i  (m_axi_awready),
      .wdata_i    (m_axi_wdata),
      .wstrb_i    (m_axi_wstrb),
      .wlast_i    (m_axi_wlast),
      .wvalid_i   (m_axi_wvalid),
      .wready_i   (m_axi_wready),
      .bid_i      (m_axi_bid),
      .bresp_i    (m_axi_bresp),
      .bvalid_i   (m_axi_bvalid),
      .bready_i   (m_axi_bready),
      .aw_cnt_o   (chk_axi_aw_cnt),
      .wlast_cnt_o(chk_axi_wlast_cnt),
      .b_cnt_o    (chk_axi_b_cnt)
  );

endmodule
