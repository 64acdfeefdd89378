// acg_dma_b: B router of the results DMA.
// Function: BREADY is always high; each B handshake is registered and presented to the ring
//   named by its BID in the next cycle, with BRESP.
// Latency: 1 cycle from the B handshake to b_valid_o.
// Handshakes: AXI B (always ready); b_valid_o is a one-cycle event per response.
module acg_dma_b (
    // Clock and reset (bus domain)
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // AXI B channel
    input  logic                          b_valid_i,
    output logic                          b_ready_o,
    input  logic [ acg_pkg::AXI_ID_W-1:0] b_id_i,
    input  logic [                   1:0] b_resp_i,
    // Responses to the rings
    output logic [acg_pkg::DMA_RINGS-1:0] b_valid_o,
    output logic [                   1:0] b_resp_o
);

  localparam int unsigned RINGS = acg_pkg::DMA_RINGS;

  if (RINGS != (1 << acg_pkg::AXI_ID_W)) begin : g_param_check
    $error("acg_dma_b: one AXI ID per ring is required");
  end

  logic                         valid_q;
  logic [acg_pkg::AXI_ID_W-1:0] id_q;
  logic [                  1:0] resp_q;

  assign b_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= b_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_i) begin
      id_q   <= b_id_i;
      resp_q <= b_resp_i;
    end
  end

  always_comb begin
    b_valid_o       = '0;
    b_valid_o[id_q] = valid_q;
  end

  assign b_resp_o = resp_q;

  // Assertions
  // Each property is one expression, so that the same text runs in simulation and in the
  // formal proof (dv/formal/dma_b.sby); the proof has no unknown values.
`ifndef SYNTHESIS
  logic b_known;
`ifdef FORMAL
  assign b_known = 1'b1;
`else
  assign b_known = !$isunknown({b_id_i, b_resp_i});
`endif

  // A response carries a known BID and BRESP.
  a_b_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !b_valid_i || b_known)
  else $error("acg_dma_b: unknown BID or BRESP");

  a_b_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (b_valid_o & (b_valid_o - 1'b1)) == '0)
  else $error("acg_dma_b: response routed to two rings");

  // Previous-cycle B handshake, so that the routing check is one expression.
  logic                         b_valid_prev_q;
  logic [acg_pkg::AXI_ID_W-1:0] b_id_prev_q;
  logic [                  1:0] b_resp_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_prev_q <= 1'b0;
      b_id_prev_q    <= '0;
      b_resp_prev_q  <= '0;
    end else begin
      b_valid_prev_q <= b_valid_i;
      b_id_prev_q    <= b_id_i;
      b_resp_prev_q  <= b_resp_i;
    end
  end

  // Each response (an error as well) reaches the ring of its BID, and only that ring, in the
  // next cycle, with its BRESP: no other ring sees it.
  a_b_route :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (b_valid_o == (b_valid_prev_q ? (RINGS'(1) << b_id_prev_q) : '0)) &&
      (!b_valid_prev_q || (b_resp_o == b_resp_prev_q)))
  else $error("acg_dma_b: response not routed to its ring alone");
`endif

endmodule
