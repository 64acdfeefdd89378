// acg_arb_rr: round-robin arbiter.
// Function: grants one of the requests, starting the search at the pointer (the index after
//   the last grant taken) and wrapping; gnt_o is one-hot (zero when no request), gnt_idx_o
//   its index. The grant is combinational from req_i and the pointer register.
// Latency: 0 cycles from req_i to gnt_o.
// Handshakes: ack_i high in a cycle means the current grant is taken; the pointer then moves
//   to gnt_idx_o + 1 (mod N) at the clock edge, so a requester that keeps its request waits
//   at most N - 1 taken grants. ack_i with no request is ignored. Requests may change at any
//   time; the grant follows them in the same cycle.
module acg_arb_rr #(
    parameter  int unsigned N     = 2,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    // Clock and reset
    input  logic             clk_i,
    input  logic             rst_ni,
    // Requests, bit i from requester i
    input  logic [    N-1:0] req_i,
    // The current grant is taken this cycle
    input  logic             ack_i,
    // One-hot grant
    output logic [    N-1:0] gnt_o,
    // Index of the granted requester
    output logic [IDX_W-1:0] gnt_idx_o
);

  localparam logic [IDX_W-1:0] LAST_IDX = IDX_W'(N - 1);

  if (N < 2) begin : g_param_check
    $error("acg_arb_rr: N must be at least 2");
  end

  logic [IDX_W-1:0] ptr_q;
  logic [    N-1:0] thermo_mask;
  logic [    N-1:0] req_masked;
  logic [    N-1:0] gnt_masked;
  logic [    N-1:0] gnt_unmasked;
  logic             any_masked;

  // Requests at or above the pointer win first; otherwise the lowest request overall.
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      thermo_mask[i] = (IDX_W'(i) >= ptr_q);
    end
  end

  assign req_masked   = req_i & thermo_mask;
  assign any_masked   = |req_masked;
  assign gnt_masked   = req_masked & (~req_masked + N'(1));
  assign gnt_unmasked = req_i & (~req_i + N'(1));
  assign gnt_o        = any_masked ? gnt_masked : gnt_unmasked;

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt_o[i]) begin
        gnt_idx_o = gnt_idx_o | IDX_W'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else if (ack_i && (req_i != '0)) begin
      ptr_q <= (gnt_idx_o == LAST_IDX) ? '0 : gnt_idx_o + IDX_W'(1);
    end
  end

  // Assertions
  // Each property is one expression, so that the same text runs in simulation and in the
  // formal proof (dv/formal/arb_rr.sby).
`ifndef SYNTHESIS
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & (gnt_o - N'(1))) == '0)
  else $error("acg_arb_rr: grant not one-hot");

  a_gnt_subset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0)
  else $error("acg_arb_rr: grant without request");

  a_gnt_any :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i == '0) || (gnt_o != '0))
  else $error("acg_arb_rr: requests without grant");

  a_gnt_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (gnt_o == '0) || (gnt_o == (N'(1) << gnt_idx_o)))
  else $error("acg_arb_rr: grant index differs from the grant");

  if ((N & (N - 1)) != 0) begin : g_ptr_range_check
    a_ptr_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ptr_q <= LAST_IDX)
    else $error("acg_arb_rr: pointer out of range");
  end

  // Starvation bound: per requester, the grants taken by others while its request is held;
  // the count restarts when the request drops or its own grant is taken. It never reaches N
  // (at most N - 1 taken grants to others).
  localparam int unsigned WAIT_W = IDX_W + 1;

  for (genvar i = 0; i < N; i++) begin : g_wait
    logic [WAIT_W-1:0] wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (!req_i[i] || (ack_i && gnt_o[i])) begin
        wait_q <= '0;
      end else if (ack_i && (wait_q != '1)) begin
        wait_q <= wait_q + WAIT_W'(1);
      end
    end

    a_no_starve :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q < WAIT_W'(N))
    else $error("acg_arb_rr: a held request waited N taken grants");

    // Why the bound holds: each grant taken by another requester moves the pointer at least
    // one step closer to i, so the count plus the pointer's distance to i stays below N (the
    // inductive form of the bound).
    logic [WAIT_W-1:0] ptr_dist_wrap;
    logic [WAIT_W-1:0] ptr_dist;

    // (i - ptr_q) modulo N, from i + N - ptr_q (1 to 2N - 1 with the pointer in range).
    assign ptr_dist_wrap = WAIT_W'(N + i) - WAIT_W'(ptr_q);
    assign ptr_dist = (ptr_dist_wrap >= WAIT_W'(N)) ? ptr_dist_wrap - WAIT_W'(N) : ptr_dist_wrap;

    a_wait_dist :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (wait_q + ptr_dist) < WAIT_W'(N))
    else $error("acg_arb_rr: wait count and pointer distance disagree");
  end
`endif

endmodule
