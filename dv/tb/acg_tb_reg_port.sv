// acg_tb_reg_port: flat requester side of an acg_pkg register port, for cocotb.
// Function: packs the flat request driven by the test (valid_i, write_i, addr_i, wdata_i,
//   wstrb_i) into req_o, every other bit 0, and opens the unit's response rsp_i into ready_o,
//   rdata_o and err_o.
// Latency: none (wiring only).
// Handshakes: the acg_pkg register-port protocol, passed through unchanged (the requester
//   holds valid and the request until the one-cycle ready).
module acg_tb_reg_port #(
    parameter type req_t = acg_pkg::acg_reg_req_t,
    parameter type rsp_t = acg_pkg::acg_reg_rsp_t
) (
    // Flat request and response (test side)
    input  logic                           valid_i,
    input  logic                           write_i,
    input  logic [acg_pkg::REG_ADDR_W-1:0] addr_i,
    input  logic [acg_pkg::REG_DATA_W-1:0] wdata_i,
    input  logic [acg_pkg::REG_STRB_W-1:0] wstrb_i,
    output logic                           ready_o,
    output logic [acg_pkg::REG_DATA_W-1:0] rdata_o,
    output logic                           err_o,
    // Request and response structs (unit side)
    output req_t                           req_o,
    input  rsp_t                           rsp_i
);

  localparam int unsigned REQ_W = 2 + acg_pkg::REG_ADDR_W + acg_pkg::REG_DATA_W +
      acg_pkg::REG_STRB_W;
  localparam int unsigned RSP_W = 2 + acg_pkg::REG_DATA_W;

  // The response is opened whole (no field hidden from the test); the request may carry
  // more fields than the flat side, which stay 0.
  if ($bits(req_t) < REQ_W || $bits(rsp_t) != RSP_W) begin : g_param_check
    $error("acg_tb_reg_port: req_t and rsp_t must have the fields of acg_pkg's register port");
  end

  always_comb begin
    req_o       = '0;
    req_o.valid = valid_i;
    req_o.write = write_i;
    req_o.addr  = addr_i;
    req_o.wdata = wdata_i;
    req_o.wstrb = wstrb_i;
  end

  assign ready_o = rsp_i.ready;
  assign rdata_o = rsp_i.rdata;
  assign err_o   = rsp_i.err;

endmodule
