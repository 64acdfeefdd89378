// acg_acq_sec: one group-correlator section.
// Function: the partial correlation of the data block with the section's code holding
//   register, P = sum over t < N of z[t] * (c[t] ? -1 : +1), for the I and the Q component
//   (formats chapter, section Acquisition engine). z[t] is a 4-bit signed sample component
//   (-7 .. +7), so its negation fits the same width. Each component has a balanced adder
//   tree; the first LA levels are computed in the input cycle and registered, the remaining
//   levels in the next cycle, so no cycle holds more than four small adders in series.
// Latency: 2 cycles: inputs in cycle C with valid_i, p_o valid in C + 2 (registered). One
//   partial correlation a cycle.
// Handshakes: none; valid_i enables the pipeline registers (no stall).
module acg_acq_sec #(
    parameter  acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       N   = CFG.acq_taps,
    localparam int unsigned       ZW  = acg_acq_pkg::ZQ_W,
    localparam int unsigned       LV  = $clog2(N),
    localparam int unsigned       P_W = ZW + LV
) (
    // Clock and reset
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Data block and code holding register of the cycle ([t][0] I, [t][1] Q; 1 = -1)
    input  logic                                 valid_i,
    input  logic        [N-1:0][    1:0][ZW-1:0] blk_i,
    input  logic        [N-1:0]                  code_i,
    // Partial correlation ([0] I, [1] Q)
    output logic signed [  1:0][P_W-1:0]         p_o
);

  if (!acg_pkg::cfg_ok(CFG) || (N < 16)) begin : g_cfg_check
    $error("acg_acq_sec: invalid configuration (at least 16 taps)");
  end

  localparam int unsigned LA = 3;  // tree levels before the first register

  // Elements at tree level l: ceil(N / 2^l); an odd element passes to the next level.
  function automatic int unsigned lvl_cnt(int unsigned l);
    return (N + (1 << l) - 1) >> l;
  endfunction

  logic valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_comp
    for (genvar l = 0; l <= LV; l++) begin : g_lvl
      localparam int unsigned C = lvl_cnt(l);
      localparam int unsigned W = ZW + l;
      logic signed [C-1:0][W-1:0] sum;  // sums of this level, combinational
      logic signed [C-1:0][W-1:0] val;  // the level as the next level reads it

      if (l == 0) begin : g_leaf
        // Products by +-1.
        always_comb begin
          for (int t = 0; t < N; t++) begin
            sum[t] = code_i[t] ? -$signed(blk_i[t][c]) : $signed(blk_i[t][c]);
          end
        end
      end else begin : g_node
        always_comb begin
          for (int i = 0; i < C; i++) begin
            if (2 * i + 1 < lvl_cnt(l - 1)) begin
              sum[i] = W'($signed(g_lvl[l-1].val[2*i])) + W'($signed(g_lvl[l-1].val[2*i+1]));
            end else begin
              sum[i] = W'($signed(g_lvl[l-1].val[2*i]));
            end
          end
        end
      end

      if ((l == LA) || (l == LV)) begin : g_reg
        // Pipeline register: after level LA (input cycle) and at the root (output).
        logic signed [C-1:0][W-1:0] sum_q;
        if (l == LA) begin : g_first
          always_ff @(posedge clk_i) begin
            if (valid_i) begin
              sum_q <= sum;
            end
          end
        end else begin : g_root
          always_ff @(posedge clk_i) begin
            if (valid_q) begin
              sum_q <= sum;
            end
          end
        end
        assign val = sum_q;
      end else begin : g_wire
        assign val = sum;
      end
    end

    assign p_o[c] = P_W'($signed(g_lvl[LV].val[0]));
  end

  // Assertions
`ifndef SYNTHESIS
  logic out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= valid_q;
    end
  end

  a_p_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_q |-> !$isunknown(p_o))
  else $error("acg_acq_sec: partial correlation unknown");
`endif

endmodule
