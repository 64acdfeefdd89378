// acg_fml_reg_bridge: formal harness of acg_reg_bridge (dv/formal/reg_bridge.sby).
// Function: two free clocks (each solver step may raise or lower either clock) with at most
//   two destination edges between two source edges (a destination clock up to twice as fast
//   as the source, any amount slower: the ratio ALIVE_CYCLES = 4 is set for), and two free
//   resets, both low in the first step. The requester keeps the register port rule: once
//   valid, it holds the same access until ready (while its side is out of reset). The
//   responder answers only a presented access; its ready timing, rdata and err are free. The
//   request type is narrowed to a few bits (the bridge moves it as a whole); the response is
//   acg_pkg's. The synchronizers are modelled as two ideal flops. The properties are the
//   assertions of acg_reg_bridge: four-phase order, exclusive levels, the bridge's side of
//   both ports, at most one access in flight, each access performed and answered once, and
//   the answer matches its request.
// Latency: none (harness).
// Handshakes: register port (acg_pkg) on both sides, as above.
module acg_fml_reg_bridge (
    // Clocks and resets
    input logic                           src_clk_i,
    input logic                           src_rst_ni,
    input logic                           dst_clk_i,
    input logic                           dst_rst_ni,
    // Free requester access
    input logic                           req_valid_i,
    input logic                           req_write_i,
    input logic [                    1:0] req_addr_i,
    input logic [                    1:0] req_wdata_i,
    // Free responder answer
    input logic                           rsp_ready_i,
    input logic [acg_pkg::REG_DATA_W-1:0] rsp_rdata_i,
    input logic                           rsp_err_i
);

  typedef struct packed {
    logic       valid;
    logic       write;
    logic [1:0] addr;
    logic [1:0] wdata;
  } fml_req_t;

  typedef acg_pkg::acg_reg_rsp_t rsp_t;

  fml_req_t src_req;
  rsp_t     src_rsp;
  fml_req_t dst_req;
  rsp_t     dst_rsp;

  assign src_req.valid = req_valid_i;
  assign src_req.write = req_write_i;
  assign src_req.addr  = req_addr_i;
  assign src_req.wdata = req_wdata_i;

  always_comb begin
    dst_rsp       = '0;
    dst_rsp.ready = rsp_ready_i;
    dst_rsp.rdata = rsp_rdata_i;
    dst_rsp.err   = rsp_err_i;
  end

  // Both resets low until the first edge of each clock.
  acg_fml_reset_first u_src_reset_first (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni)
  );

  acg_fml_reset_first u_dst_reset_first (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni)
  );

  // Clock ratio, as ALIVE_CYCLES = 4 requires: at most two destination edges between two
  // source edges (a destination edge in the step of a source edge counts after it). This
  // covers the core-domain bridge, 400 MHz into 409.2 MHz, where two core edges fall
  // between two bus edges about once in 43 bus cycles. Counters (modulo 4) of the
  // destination edges and of that count at the last source edge (formal only: solver
  // initial state zero); the destination clock may be any amount slower.
  logic [1:0] dst_edges_q = 2'd0;
  logic [1:0] dst_edges_at_src_q = 2'd0;

  always_ff @(posedge dst_clk_i) begin
    dst_edges_q <= dst_edges_q + 2'd1;
  end

  always_ff @(posedge src_clk_i) begin
    dst_edges_at_src_q <= dst_edges_q;
  end

  always_comb begin
    m_clock_ratio : assume ((dst_edges_q - dst_edges_at_src_q) <= 2'd2);
  end

  // Requester: an access, once presented, is held unchanged until ready.
  logic     src_stall_q;
  fml_req_t src_req_q;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_stall_q <= 1'b0;
    end else begin
      src_stall_q <= src_req.valid & ~src_rsp.ready;
    end
  end

  always_ff @(posedge src_clk_i) begin
    src_req_q <= src_req;
  end

  always_comb begin
    if (src_rst_ni && src_stall_q) begin
      m_req_hold : assume (src_req == src_req_q);
    end
  end

  // Responder: ready only to a presented access.
  always_comb begin
    if (!dst_req.valid) begin
      m_rsp_with_req : assume (!rsp_ready_i);
    end
  end

  acg_reg_bridge #(
      .req_t       (fml_req_t),
      .rsp_t       (rsp_t),
      .ALIVE_CYCLES(4)
  ) u_dut (
      .src_clk_i (src_clk_i),
      .src_rst_ni(src_rst_ni),
      .src_req_i (src_req),
      .src_rsp_o (src_rsp),
      .dst_clk_i (dst_clk_i),
      .dst_rst_ni(dst_rst_ni),
      .dst_req_o (dst_req),
      .dst_rsp_i (dst_rsp)
  );

endmodule
