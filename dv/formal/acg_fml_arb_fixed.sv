// acg_fml_arb_fixed: formal harness of acg_arb_fixed (dv/formal/arb_fixed.sby).
// Function: free requests; the properties are the assertions of acg_arb_fixed (one-hot
//   grant, grant only to a requester, a grant for any request, lowest request first, index
//   matches the grant). The cell is combinational, so one step covers every input value.
// Latency: none (harness).
// Handshakes: none; every input is free.
module acg_fml_arb_fixed #(
    parameter int unsigned N = 8
) (
    // Free requests
    input logic [N-1:0] req_i
);

  acg_arb_fixed #(
      .N(N)
  ) u_dut (
      .req_i    (req_i),
      .gnt_o    (),
      .gnt_idx_o()
  );

endmodule
