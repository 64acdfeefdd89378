// acg_tb_code_ram: memory-code RAM of a testbench wrapper with one active read client.
// Function: acg_code_ram (u_code_ram, NUM_RD read clients, host window at BASE_ADDR) with
//   read client CLIENT on the mem_* ports and every other client idle (no request), and its
//   host window on the flat register port reg_* (acg_tb_reg_port) driven by the test.
// Latency: that of acg_code_ram (read data the cycle after the grant).
// Handshakes: mem_req_i held until mem_gnt_o; acg_pkg register port on reg_*.
module acg_tb_code_ram #(
    parameter acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    parameter int unsigned NUM_RD = CFG.num_lanes + 1,
    // The read client on the mem_* ports
    parameter int unsigned CLIENT = 0,
    parameter logic [acg_pkg::REG_ADDR_W-1:0] BASE_ADDR = acg_codegen_pkg::CODE_RAM_BASE,
    localparam int unsigned WORD_W = acg_codegen_pkg::MEM_WORD_W,
    localparam int unsigned ADDR_W = $clog2(CFG.code_slots * CFG.code_chips / WORD_W)
) (
    // Clock and reset
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Host window (flat register port, test side)
    input  logic                           reg_valid_i,
    input  logic                           reg_write_i,
    input  logic [acg_pkg::REG_ADDR_W-1:0] reg_addr_i,
    input  logic [acg_pkg::REG_DATA_W-1:0] reg_wdata_i,
    input  logic [acg_pkg::REG_STRB_W-1:0] reg_wstrb_i,
    output logic                           reg_ready_o,
    output logic [acg_pkg::REG_DATA_W-1:0] reg_rdata_o,
    output logic                           reg_err_o,
    // Read client CLIENT
    input  logic                           mem_req_i,
    input  logic [             ADDR_W-1:0] mem_addr_i,
    output logic                           mem_gnt_o,
    output logic                           mem_rvalid_o,
    output logic [             WORD_W-1:0] mem_rdata_o
);

  if (CLIENT >= NUM_RD) begin : g_param_check
    $error("acg_tb_code_ram: CLIENT must be below NUM_RD");
  end

  localparam logic [NUM_RD-1:0] IDLE_MASK = ~(NUM_RD'(1) << CLIENT);  // the idle clients

  acg_pkg::acg_reg_req_t                          reg_req;
  acg_pkg::acg_reg_rsp_t                          reg_rsp;
  logic                  [NUM_RD-1:0]             rd_req;
  logic                  [NUM_RD-1:0][ADDR_W-1:0] rd_addr;
  logic                  [NUM_RD-1:0]             rd_gnt;
  logic                  [NUM_RD-1:0]             rd_rvalid;

  acg_tb_reg_port u_reg_port (
      .valid_i(reg_valid_i),
      .write_i(reg_write_i),
      .addr_i (reg_addr_i),
      .wdata_i(reg_wdata_i),
      .wstrb_i(reg_wstrb_i),
      .ready_o(reg_ready_o),
      .rdata_o(reg_rdata_o),
      .err_o  (reg_err_o),
      .req_o  (reg_req),
      .rsp_i  (reg_rsp)
  );

  always_comb begin
    rd_req          = '0;
    rd_addr         = '0;
    rd_req[CLIENT]  = mem_req_i;
    rd_addr[CLIENT] = mem_addr_i;
  end

  assign mem_gnt_o    = rd_gnt[CLIENT];
  assign mem_rvalid_o = rd_rvalid[CLIENT];

  acg_code_ram #(
      .CFG      (CFG),
      .NUM_RD   (NUM_RD),
      .req_t    (acg_pkg::acg_reg_req_t),
      .rsp_t    (acg_pkg::acg_reg_rsp_t),
      .BASE_ADDR(BASE_ADDR)
  ) u_code_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .reg_req_i  (reg_req),
      .reg_rsp_o  (reg_rsp),
      .rd_req_i   (rd_req),
      .rd_addr_i  (rd_addr),
      .rd_gnt_o   (rd_gnt),
      .rd_rvalid_o(rd_rvalid),
      .rd_rdata_o (mem_rdata_o)
  );

  // An idle client is never granted and never gets read data.
  a_idle_no_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_gnt & IDLE_MASK) == '0);
  a_idle_no_rvalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_rvalid & IDLE_MASK) == '0);

endmodule
