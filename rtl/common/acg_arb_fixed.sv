// acg_arb_fixed: fixed-priority arbiter, combinational.
// Function: grants the lowest-index request; gnt_o is one-hot (zero when no request) and
//   gnt_idx_o its index (zero when no request).
// Latency: 0 cycles.
// Handshakes: none; the requester holds its request until it sees its grant and the
//   surrounding logic decides when the grant is taken.
module acg_arb_fixed #(
    parameter  int unsigned N     = 2,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    // Requests, bit i from requester i
    input  logic [    N-1:0] req_i,
    // One-hot grant
    output logic [    N-1:0] gnt_o,
    // Index of the granted requester
    output logic [IDX_W-1:0] gnt_idx_o
);

  if (N < 2) begin : g_param_check
    $error("acg_arb_fixed: N must be at least 2");
  end

  // Lowest set bit: req & -req.
  assign gnt_o = req_i & (~req_i + N'(1));

  // One-hot to index: OR of the indices of the set bits.
  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt_o[i]) begin
        gnt_idx_o = gnt_idx_o | IDX_W'(i);
      end
    end
  end

  // Assertions
  // Each property is one expression, so that the same text runs in simulation and in the
  // formal proof (dv/formal/arb_fixed.sby); the proof has no unknown values.
`ifndef SYNTHESIS
  logic req_known;
`ifdef FORMAL
  assign req_known = 1'b1;
`else
  assign req_known = !$isunknown(req_i);
`endif

  always_comb begin
    if (req_known) begin
      a_gnt_onehot :
      assert final ((gnt_o & (gnt_o - N'(1))) == '0)
      else $error("acg_arb_fixed: grant not one-hot");
      a_gnt_subset :
      assert final ((gnt_o & ~req_i) == '0)
      else $error("acg_arb_fixed: grant without request");
      a_gnt_any :
      assert final ((req_i == '0) || (gnt_o != '0))
      else $error("acg_arb_fixed: requests without grant");
      // No request below the granted one.
      a_gnt_lowest :
      assert final ((gnt_o == '0) || ((req_i & (gnt_o - N'(1))) == '0))
      else $error("acg_arb_fixed: a lower request was passed over");
      a_gnt_idx :
      assert final ((gnt_o == '0) ? (gnt_idx_o == '0) : (gnt_o == (N'(1) << gnt_idx_o)))
      else $error("acg_arb_fixed: grant index differs from the grant");
    end
  end
`endif

endmodule
