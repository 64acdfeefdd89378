// acg_fml_dma_b: formal harness of acg_dma_b (dv/formal/dma_b.sby).
// Function: free AXI B inputs on one clock; reset in the first step and free after it. The
//   properties are the assertions of acg_dma_b: every response, an error response as well,
//   reaches the ring of its BID and only that ring, one cycle later, with its BRESP.
// Latency: none (harness).
// Handshakes: none; every input is free.
module acg_fml_dma_b (
    // Clock and reset
    input logic                         clk_i,
    input logic                         rst_ni,
    // Free AXI B channel
    input logic                         b_valid_i,
    input logic [acg_pkg::AXI_ID_W-1:0] b_id_i,
    input logic [                  1:0] b_resp_i
);

  // The first step is in reset.
  acg_fml_reset_first u_reset_first (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  acg_dma_b u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .b_valid_i(b_valid_i),
      .b_ready_o(),
      .b_id_i   (b_id_i),
      .b_resp_i (b_resp_i),
      .b_valid_o(),
      .b_resp_o ()
  );

endmodule
