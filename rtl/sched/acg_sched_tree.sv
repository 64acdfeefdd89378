// acg_sched_tree: earliest-deadline-first comparator tree of the channel scheduler.
// Function: among the candidate channels (valid_i) returns the one with the earliest deadline:
//   overrun candidates (ovr_i) first, then the smallest key in wrapping order
//   (a before b when signed_32(KEY_a - KEY_b) < 0), the lowest index among equal keys.
//   A binary tree of log2(NCH) comparator levels over the per-channel deadline registers;
//   never a sequential search.
// Latency: LAT = log2(NCH) + 1 cycles: one leaf register stage, then one register stage per
//   level (main: 7 levels, 8 cycles; smallest: 3 levels, 4 cycles). A new result every cycle.
// Handshakes: none; the result may be stale by LAT cycles and is rechecked by the issue stage.
module acg_sched_tree #(
    parameter  int unsigned NCH  = 128,
    localparam int unsigned IDXW = (NCH > 1) ? $clog2(NCH) : 1,
    localparam int unsigned LV   = $clog2(NCH),
    localparam int unsigned LAT  = LV + 1
) (
    // Clock and reset
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Candidates
    input  logic [ NCH-1:0]       valid_i,
    input  logic [ NCH-1:0]       ovr_i,
    input  logic [ NCH-1:0][31:0] key_i,
    // Earliest candidate, LAT cycles after its inputs
    output logic                  valid_o,
    output logic                  ovr_o,
    output logic [IDXW-1:0]       idx_o
);

  if ((NCH < 2) || ((NCH & (NCH - 1)) != 0)) begin : g_param_check
    $error("acg_sched_tree: NCH must be a power of two of at least 2");
  end

  typedef struct packed {
    logic            valid;
    logic            ovr;
    logic [31:0]     key;
    logic [IDXW-1:0] idx;
  } node_t;

  // b (the higher-index node) wins only when strictly earlier than a.
  function automatic logic b_wins(logic a_valid, logic a_ovr, logic [31:0] a_key, logic b_valid,
                                  logic b_ovr, logic [31:0] b_key);
    if (!b_valid) begin
      return 1'b0;
    end
    if (!a_valid) begin
      return 1'b1;
    end
    if (a_ovr != b_ovr) begin
      return b_ovr;
    end
    return $signed(b_key - a_key) < 0;
  endfunction

  // Level 0 is the leaf register stage; level k (k >= 1) holds NCH >> k nodes.
  for (genvar k = 0; k <= LV; k++) begin : g_level
    localparam int unsigned NN = NCH >> k;
    logic  [NN-1:0]           vld_q;
    logic  [NN-1:0]           ovr_q;
    logic  [NN-1:0][    31:0] key_q;
    logic  [NN-1:0][IDXW-1:0] idx_q;
    node_t [NN-1:0]           win;

    if (k == 0) begin : g_leaf
      for (genvar n = 0; n < NN; n++) begin : g_node
        assign win[n] = '{valid: valid_i[n], ovr: ovr_i[n], key: key_i[n], idx: IDXW'(n)};
      end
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
        assign win[n] = sel_b ?
            '{
                valid: g_level[k-1].vld_q[2*n+1],
                ovr: g_level[k-1].ovr_q[2*n+1],
                key: g_level[k-1].key_q[2*n+1],
                idx: g_level[k-1].idx_q[2*n+1]
            } :
            '{
                valid: g_level[k-1].vld_q[2*n],
                ovr: g_level[k-1].ovr_q[2*n],
                key: g_level[k-1].key_q[2*n],
                idx: g_level[k-1].idx_q[2*n]
            };
      end
    end

    // Control bits reset, keys and indices are datapath.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        vld_q <= '0;
        ovr_q <= '0;
      end else begin
        for (int unsigned n = 0; n < NN; n++) begin
          vld_q[n] <= win[n].valid;
          ovr_q[n] <= win[n].ovr;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned n = 0; n < NN; n++) begin
        key_q[n] <= win[n].key;
        idx_q[n] <= win[n].idx;
      end
    end
  end

  assign valid_o = g_level[LV].vld_q[0];
  assign ovr_o   = g_level[LV].ovr_q[0];
  assign idx_o   = g_level[LV].idx_q[0];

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
