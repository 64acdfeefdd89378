// acg_sched_tree: earliest-deadline-first comparator tree of the channel scheduler.
// Function: among the candidate channels (valid_i) returns the one with the earliest deadline:
//   overrun candidates (ovr_i) first, then the earliest key in wrapping order (a before b
//   when the relative deadline signed_KW(KEY_a - KEY_b) < 0), the lowest index among equal
//   keys.
//   A binary tree of log2(NCH) comparator levels over the per-channel deadline registers;
//   never a sequential search. The leaf stage registers the candidate flags only: the keys
//   are the refresh's key registers, which change only with a refresh of the channel (a key
//   one cycle newer than its flags at a refresh write is rechecked by the issue stage like
//   any stale result). A node of level k holds the k low bits of its winner's index (the
//   rest is the node's position).
// Latency: LAT = log2(NCH) + 1 cycles: the leaf flag stage, then one register stage per
//   level (main: 7 levels, 8 cycles; smallest: 3 levels, 4 cycles). A new result every
//   cycle.
// Handshakes: none; the result may be stale by LAT cycles and is rechecked by the issue stage.
module acg_sched_tree #(
    parameter  int unsigned NCH  = 128,
    parameter  int unsigned KW   = 16,
    localparam int unsigned IDXW = (NCH > 1) ? $clog2(NCH) : 1,
    localparam int unsigned LV   = $clog2(NCH),
    localparam int unsigned LAT  = LV + 1
) (
    // Clock and reset
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Candidates
    input  logic [ NCH-1:0]         valid_i,
    input  logic [ NCH-1:0]         ovr_i,
    input  logic [ NCH-1:0][KW-1:0] key_i,
    // Earliest candidate, LAT cycles after its inputs
    output logic                    valid_o,
    output logic                    ovr_o,
    output logic [IDXW-1:0]         idx_o
);

  if ((NCH < 2) || ((NCH & (NCH - 1)) != 0)) begin : g_param_check
    $error("acg_sched_tree: NCH must be a power of two of at least 2");
  end
  if (KW < 2) begin : g_kw_check
    $error("acg_sched_tree: key of at least 2 bits");
  end

  // b (the higher-index node) wins only when strictly earlier than a.
  function automatic logic b_wins(logic a_valid, logic a_ovr, logic [KW-1:0] a_key, logic b_valid,
                                  logic b_ovr, logic [KW-1:0] b_key);
    logic [KW-1:0] rel;  // deadline of b relative to a, wrapping
    rel = b_key - a_key;
    if (!b_valid) begin
      return 1'b0;
    end
    if (!a_valid) begin
      return 1'b1;
    end
    if (a_ovr != b_ovr) begin
      return b_ovr;
    end
    return rel[KW-1];
  endfunction

  // Level 0 is the leaf flag stage (keys straight from the refresh registers); level k
  // (k >= 1) holds NCH >> k registered nodes, each with the k low bits of its winner's index.
  for (genvar k = 0; k <= LV; k++) begin : g_level
    localparam int unsigned NN = NCH >> k;
    localparam int unsigned IW = (k > 0) ? k : 1;
    logic [NN-1:0]         vld_q;
    logic [NN-1:0]         ovr_q;
    logic [NN-1:0][KW-1:0] key_q;
    logic [NN-1:0][IW-1:0] idx_q;

    if (k == 0) begin : g_leaf
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          vld_q <= '0;
          ovr_q <= '0;
        end else begin
          vld_q <= valid_i;
          ovr_q <= ovr_i;
        end
      end
      assign key_q = key_i;
      assign idx_q = '0;
      // Level 1 takes its index bit from the compare alone.
      logic unused_leaf_idx;
      assign unused_leaf_idx = ^idx_q;
    end else begin : g_cmp
      for (genvar n = 0; n < NN; n++) begin : g_node
        logic sel_b;
        assign sel_b = b_wins(
            g_level[k-1].vld_q[2*n],
            g_level[k-1].ovr_q[2*n],
            g_level[k-1].key_q[2*n],
            g_level[k-1].vld_q[2*n+1],
            g_level[k-1].ovr_q[2*n+1],
            g_level[k-1].key_q[2*n+1]
        );

        // Control bits reset, keys and indices are datapath.
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            vld_q[n] <= 1'b0;
            ovr_q[n] <= 1'b0;
          end else begin
            vld_q[n] <= sel_b ? g_level[k-1].vld_q[2*n+1] : g_level[k-1].vld_q[2*n];
            ovr_q[n] <= sel_b ? g_level[k-1].ovr_q[2*n+1] : g_level[k-1].ovr_q[2*n];
          end
        end

        always_ff @(posedge clk_i) begin
          key_q[n] <= sel_b ? g_level[k-1].key_q[2*n+1] : g_level[k-1].key_q[2*n];
        end

        if (k == 1) begin : g_idx1
          always_ff @(posedge clk_i) begin
            idx_q[n] <= sel_b;
          end
        end else begin : g_idxk
          always_ff @(posedge clk_i) begin
            idx_q[n] <= {sel_b, sel_b ? g_level[k-1].idx_q[2*n+1] : g_level[k-1].idx_q[2*n]};
          end
        end
      end
    end
  end

  assign valid_o = g_level[LV].vld_q[0];
  assign ovr_o   = g_level[LV].ovr_q[0];
  assign idx_o   = IDXW'(g_level[LV].idx_q[0]);

  // The root's key is not needed beyond the tree.
  logic unused_root_key;
  assign unused_root_key = ^g_level[LV].key_q;

  // Assertions
`ifndef SYNTHESIS
  logic [LAT-1:0][NCH-1:0] vld_dly_q;
  always_ff @(posedge clk_i) begin
    vld_dly_q[0] <= valid_i;
    for (int unsigned i = 1; i < LAT; i++) begin
      vld_dly_q[i] <= vld_dly_q[i-1];
    end
  end

  // The result was a candidate LAT cycles earlier; candidates always give a result.
  a_result_was_cand :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (valid_o && $past(
      rst_ni, LAT
  )) |-> vld_dly_q[LAT-1][idx_o])
  else $error("acg_sched_tree: result was not a candidate when sampled");

  a_result_any :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($past(
      rst_ni, LAT
  ) && (vld_dly_q[LAT-1] != '0)) |-> valid_o)
  else $error("acg_sched_tree: candidates present but no result");
`endif

endmodule
