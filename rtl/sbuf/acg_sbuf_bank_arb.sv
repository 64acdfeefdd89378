// acg_sbuf_bank_arb: access arbitration of one single-port band-buffer bank.
// Function: the writer has absolute priority; otherwise the first read request in the
//   cycle's port order wins. Each read port has two request slots, port r's first at index
//   2r and its second (the next entry, in another bank) at 2r + 1; ord_i lists the ports from
//   highest to lowest priority (a permutation, formed by acg_sbuf from registers: aged
//   background ports, lanes, other background ports), and a port's second slot ranks directly
//   after its first. Drives the bank's acg_ram_sp controls with the winner's row and, for a
//   write, its data.
// Latency: 0 cycles (combinational); the RAM reads at the end of the grant cycle.
// Handshakes: a read port holds its request until it sees rd_gnt_o; a request that loses
//   is retried by the port in the next cycle. The write is never refused.
module acg_sbuf_bank_arb #(
    parameter  int unsigned NUM_PORT = 4,
    parameter  int unsigned ROW_W    = 11,
    parameter  int unsigned DATA_W   = 65,
    localparam int unsigned NUM_REQ  = 2 * NUM_PORT,
    localparam int unsigned PORT_W   = (NUM_PORT > 1) ? $clog2(NUM_PORT) : 1
) (
    // Clock and reset (assertions only)
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Writer of the band: write request for this bank
    input  logic                            wr_req_i,
    input  logic [   ROW_W-1:0]             wr_row_i,
    input  logic [  DATA_W-1:0]             wr_data_i,
    // Port order of this cycle: ord_i[k] is the port at priority position k (0 highest)
    input  logic [NUM_PORT-1:0][PORT_W-1:0] ord_i,
    // Read requests for this bank (two per read port), row, one-hot grant
    input  logic [ NUM_REQ-1:0]             rd_req_i,
    input  logic [ NUM_REQ-1:0][ ROW_W-1:0] rd_row_i,
    output logic [ NUM_REQ-1:0]             rd_gnt_o,
    // RAM controls (acg_ram_sp)
    output logic                            ram_req_o,
    output logic                            ram_we_o,
    output logic [   ROW_W-1:0]             ram_addr_o,
    output logic [  DATA_W-1:0]             ram_wdata_o
);

  localparam int unsigned IDX_W = $clog2(NUM_REQ);

  if (NUM_PORT < 1) begin : g_param_check
    $error("acg_sbuf_bank_arb: NUM_PORT must be at least 1");
  end

  logic [NUM_REQ-1:0] rd_req_masked;
  logic [NUM_REQ-1:0] ord_req;
  logic [NUM_REQ-1:0] ord_gnt;
  logic [  IDX_W-1:0] ord_gnt_idx;
  logic [NUM_REQ-1:0] rd_gnt;
  logic [  ROW_W-1:0] rd_row;

  // A write takes the bank: no read request reaches the arbiter in that cycle.
  assign rd_req_masked = wr_req_i ? '0 : rd_req_i;

  // Requests in priority order: position k holds the two slots of port ord_i[k].
  always_comb begin
    for (int unsigned k = 0; k < NUM_PORT; k++) begin
      ord_req[2*k]   = rd_req_masked[2*32'(ord_i[k])];
      ord_req[2*k+1] = rd_req_masked[2*32'(ord_i[k])+1];
    end
  end

  acg_arb_fixed #(
      .N(NUM_REQ)
  ) u_arb (
      .req_i    (ord_req),
      .gnt_o    (ord_gnt),
      .gnt_idx_o(ord_gnt_idx)
  );

  // Grants back in slot order.
  always_comb begin
    rd_gnt = '0;
    for (int unsigned k = 0; k < NUM_PORT; k++) begin
      rd_gnt[2*32'(ord_i[k])]   = ord_gnt[2*k];
      rd_gnt[2*32'(ord_i[k])+1] = ord_gnt[2*k+1];
    end
  end

  // One-hot AND-OR selection of the granted row.
  always_comb begin
    rd_row = '0;
    for (int unsigned r = 0; r < NUM_REQ; r++) begin
      rd_row = rd_row | (rd_row_i[r] & {ROW_W{rd_gnt[r]}});
    end
  end

  assign rd_gnt_o    = rd_gnt;
  assign ram_req_o   = wr_req_i | (rd_req_masked != '0);
  assign ram_we_o    = wr_req_i;
  assign ram_addr_o  = wr_req_i ? wr_row_i : rd_row;
  assign ram_wdata_o = wr_data_i;

  // Assertions
`ifndef SYNTHESIS
  // The order lists every port once.
  logic [NUM_PORT-1:0] ord_seen;

  always_comb begin
    ord_seen = '0;
    for (int unsigned k = 0; k < NUM_PORT; k++) begin
      ord_seen[ord_i[k]] = 1'b1;
    end
  end

  a_ord_permutation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ord_seen == '1)
  else $error("acg_sbuf_bank_arb: port order is not a permutation");

  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_gnt_o))
  else $error("acg_sbuf_bank_arb: more than one read grant");

  a_gnt_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_gnt_o & ~rd_req_i) == '0)
  else $error("acg_sbuf_bank_arb: grant without request");

  a_gnt_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ord_gnt != '0) |-> (ord_gnt == (NUM_REQ'(1) << ord_gnt_idx)))
  else $error("acg_sbuf_bank_arb: grant index does not match the grant");

  a_write_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_req_i |-> (rd_gnt_o == '0))
  else $error("acg_sbuf_bank_arb: read granted in a write cycle");

  a_no_idle_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!wr_req_i && (rd_req_i != '0)) |-> (rd_gnt_o != '0))
  else $error("acg_sbuf_bank_arb: requests left without a grant");
`endif

endmodule
