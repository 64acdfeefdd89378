// acg_tb_axi_wr_port: AXI4 write manager port of a testbench wrapper, flat for cocotbext-axi.
// Function: opens the unit's request struct req_i into the flat AW, W and B-ready outputs,
//   packs the flat AW-ready, W-ready and B inputs into rsp_o (every other bit 0), and checks
//   the flat channels with the protocol checker acg_axi_wr_chk (u_axi_chk), whose handshake
//   counters are outputs for the tests' end-of-run checks.
// Latency: none (wiring only; the checker only observes).
// Handshakes: AXI4 AW, W and B valid/ready, passed through unchanged.
module acg_tb_axi_wr_port #(
    parameter type req_t = acg_pkg::acg_axi_req_t,
    parameter type rsp_t = acg_pkg::acg_axi_rsp_t
) (
    // Bus clock and reset (checker)
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Request and response structs (unit side)
    input  req_t                           req_i,
    output rsp_t                           rsp_o,
    // AW channel (flat)
    output logic [  acg_pkg::AXI_ID_W-1:0] awid_o,
    output logic [acg_pkg::AXI_ADDR_W-1:0] awaddr_o,
    output logic [ acg_pkg::AXI_LEN_W-1:0] awlen_o,
    output logic [                    2:0] awsize_o,
    output logic [                    1:0] awburst_o,
    output logic                           awlock_o,
    output logic [                    3:0] awcache_o,
    output logic [                    2:0] awprot_o,
    output logic [                    3:0] awqos_o,
    output logic                           awvalid_o,
    input  logic                           awready_i,
    // W channel (flat)
    output logic [acg_pkg::AXI_DATA_W-1:0] wdata_o,
    output logic [acg_pkg::AXI_STRB_W-1:0] wstrb_o,
    output logic                           wlast_o,
    output logic                           wvalid_o,
    input  logic                           wready_i,
    // B channel (flat)
    input  logic [  acg_pkg::AXI_ID_W-1:0] bid_i,
    input  logic [                    1:0] bresp_i,
    input  logic                           bvalid_i,
    output logic                           bready_o,
    // Protocol checker handshake counters since reset
    output logic [                   31:0] chk_aw_cnt_o,
    output logic [                   31:0] chk_wlast_cnt_o,
    output logic [                   31:0] chk_b_cnt_o
);

  localparam int unsigned RSP_W = 2 + acg_pkg::AXI_ID_W + 2 + 1;

  // The request is opened whole (no field hidden from the test's subordinate); the response
  // may carry more fields than the flat side, which stay 0.
  if ($bits(req_t) != $bits(acg_pkg::acg_axi_req_t) || $bits(rsp_t) < RSP_W) begin : g_param_check
    $error("acg_tb_axi_wr_port: req_t and rsp_t must have the fields of acg_pkg's AXI4 port");
  end

  assign awid_o    = req_i.awid;
  assign awaddr_o  = req_i.awaddr;
  assign awlen_o   = req_i.awlen;
  assign awsize_o  = req_i.awsize;
  assign awburst_o = req_i.awburst;
  assign awlock_o  = req_i.awlock;
  assign awcache_o = req_i.awcache;
  assign awprot_o  = req_i.awprot;
  assign awqos_o   = req_i.awqos;
  assign awvalid_o = req_i.awvalid;
  assign wdata_o   = req_i.wdata;
  assign wstrb_o   = req_i.wstrb;
  assign wlast_o   = req_i.wlast;
  assign wvalid_o  = req_i.wvalid;
  assign bready_o  = req_i.bready;

  always_comb begin
    rsp_o         = '0;
    rsp_o.awready = awready_i;
    rsp_o.wready  = wready_i;
    rsp_o.bid     = bid_i;
    rsp_o.bresp   = bresp_i;
    rsp_o.bvalid  = bvalid_i;
  end

  acg_axi_wr_chk u_axi_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .awid_i     (awid_o),
      .awaddr_i   (awaddr_o),
      .awlen_i    (awlen_o),
      .awsize_i   (awsize_o),
      .awburst_i  (awburst_o),
      .awlock_i   (awlock_o),
      .awcache_i  (awcache_o),
      .awprot_i   (awprot_o),
      .awqos_i    (awqos_o),
      .awvalid_i  (awvalid_o),
      .awready_i  (awready_i),
      .wdata_i    (wdata_o),
      .wstrb_i    (wstrb_o),
      .wlast_i    (wlast_o),
      .wvalid_i   (wvalid_o),
      .wready_i   (wready_i),
      .bid_i      (bid_i),
      .bresp_i    (bresp_i),
      .bvalid_i   (bvalid_i),
      .bready_i   (bready_o),
      .aw_cnt_o   (chk_aw_cnt_o),
      .wlast_cnt_o(chk_wlast_cnt_o),
      .b_cnt_o    (chk_b_cnt_o)
  );

endmodule
