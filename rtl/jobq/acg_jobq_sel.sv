// acg_jobq_sel: job selection tree of the acquisition job queue.
// Function: among the pending entries (valid_i) returns the one with the highest priority,
//   the oldest (lowest age rank) among equal priorities. A binary tree of log2(D) comparator
//   levels over the per-entry flops; never a search of the descriptor RAM. Pending entries
//   have unique ranks, so the winner is unique.
// Latency: LAT = ceil(log2(D) / 2) cycles: a register stage after every second level and
//   after the root (main, D = 16: 2 cycles; smallest, D = 4: 1 cycle). A new result every
//   cycle, computed from the inputs LAT cycles earlier.
// Handshakes: none; the caller uses the result only when the inputs have not changed for LAT
//   cycles (acg_jobq_ent fresh_o).
module acg_jobq_sel #(
    parameter  int unsigned D   = 16,
    localparam int unsigned IW  = $clog2(D),
    localparam int unsigned PW  = acg_jobq_pkg::PRIO_W,
    localparam int unsigned LV  = $clog2(D),
    localparam int unsigned LAT = (LV + 1) / 2
) (
    // Clock and reset
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Candidates
    input  logic [ D-1:0]         valid_i,
    input  logic [ D-1:0][PW-1:0] prio_i,
    input  logic [ D-1:0][IW-1:0] rank_i,
    // Winner, LAT cycles after its inputs
    output logic                  valid_o,
    output logic [IW-1:0]         idx_o
);

  localparam int unsigned KW = PW + IW;

  if ((D < 2) || ((D & (D - 1)) != 0)) begin : g_param_check
    $error("acg_jobq_sel: D must be a power of two of at least 2");
  end

  typedef struct packed {
    logic          valid;
    logic [KW-1:0] key;    // {PRIO, inverted rank}: the larger key wins
    logic [IW-1:0] idx;
  } node_t;

  // b (the higher-index node) wins only with a strictly larger key.
  function automatic logic b_wins(logic a_valid, logic [KW-1:0] a_key, logic b_valid,
                                  logic [KW-1:0] b_key);
    if (!b_valid) begin
      return 1'b0;
    end
    if (!a_valid) begin
      return 1'b1;
    end
    return b_key > a_key;
  endfunction

  // Level 0 holds the leaves; level k (k >= 1) holds D >> k nodes and is registered when k is
  // even or the root.
  for (genvar k = 0; k <= LV; k++) begin : g_level
    localparam int unsigned NN = D >> k;
    localparam bit REG = (k != 0) && (((k % 2) == 0) || (k == LV));
    node_t [NN-1:0] win;
    node_t [NN-1:0] out;

    if (k == 0) begin : g_leaf
      for (genvar n = 0; n < NN; n++) begin : g_node
        assign win[n] = '{valid: valid_i[n], key: {prio_i[n], ~rank_i[n]}, idx: IW'(n)};
      end
    end else begin : g_cmp
      for (genvar n = 0; n < NN; n++) begin : g_node
        logic sel_b;
        assign sel_b = b_wins(
            g_level[k-1].out[2*n].valid,
            g_level[k-1].out[2*n].key,
            g_level[k-1].out[2*n+1].valid,
            g_level[k-1].out[2*n+1].key
        );
        assign win[n] = sel_b ? g_level[k-1].out[2*n+1] : g_level[k-1].out[2*n];
      end
    end

    if (REG) begin : g_reg
      node_t [NN-1:0] out_q;
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          out_q <= '0;
        end else begin
          out_q <= win;
        end
      end
      assign out = out_q;
    end else begin : g_comb
      assign out = win;
    end
  end

  assign valid_o = g_level[LV].out[0].valid;
  assign idx_o   = g_level[LV].out[0].idx;

  // The root's key is not needed beyond the tree.
  logic unused_root_key;
  assign unused_root_key = ^g_level[LV].out[0].key;

  // Assertions
`ifndef SYNTHESIS
  logic [LAT-1:0][D-1:0] vld_dly_q;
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
  else $error("acg_jobq_sel: result was not a candidate when sampled");

  a_result_any :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($past(
      rst_ni, LAT
  ) && (vld_dly_q[LAT-1] != '0)) |-> valid_o)
  else $error("acg_jobq_sel: candidates present but no result");
`endif

endmodule
