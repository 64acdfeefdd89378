// acg_fml_arb_rr: formal harness of acg_arb_rr (dv/formal/arb_rr.sby).
// Function: free requests and acknowledge on one clock; reset in the first step and free after
//   it. The properties are the assertions of acg_arb_rr (one-hot grant, grant only to a
//   requester, a grant for any request, starvation bound of N - 1 taken grants to others).
// Latency: none (harness).
// Handshakes: none; every input is free.
module acg_fml_arb_rr #(
    parameter int unsigned N = 5
) (
    // Clock and reset
    input logic         clk_i,
    input logic         rst_ni,
    // Free requests and acknowledge
    input logic [N-1:0] req_i,
    input logic         ack_i
);

  // The first step is in reset.
  acg_fml_reset_first u_reset_first (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  acg_arb_rr #(
      .N(N)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .ack_i    (ack_i),
      .gnt_o    (),
      .gnt_idx_o()
  );

endmodule
