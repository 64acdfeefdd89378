// acg_acq_sec: one group-correlator section.
// Function: the partial correlation of the data block with the section's code holding
//   register, P = sum over t < N of z[t] * (c[t] ? -1 : +1), for the I and the Q component
//   (formats chapter, section Acquisition engine). z[t] is a 4-bit signed sample component
//   (-7 .. +7), so its negation fits the same width. Each component is a balanced adder tree:
//   the products and the first three levels (sums of 8 taps) in the input cycle, registered,
//   the remaining levels (N / 8 partial sums) in the next cycle, so no cycle holds more than
//   four small adders in series.
// Latency: 2 cycles: inputs in cycle C with valid_i, p_o valid in C + 2 (registered). One
//   partial correlation a cycle.
// Handshakes: none; valid_i enables the pipeline registers (no stall).
module acg_acq_sec #(
    parameter  acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       N   = CFG.acq_taps,
    localparam int unsigned       ZW  = acg_acq_pkg::ZQ_W,
    localparam int unsigned       P_W = ZW + $clog2(N)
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

  localparam int unsigned GS = 8;  // taps summed in the input cycle
  localparam int unsigned NG = N / GS;  // partial sums
  localparam int unsigned G_W = ZW + $clog2(GS);  // one partial sum

  if (!acg_pkg::cfg_ok(CFG) || (N < 2 * GS) || ((N % GS) != 0)) begin : g_cfg_check
    $error("acg_acq_sec: invalid configuration (taps a multiple of 8, at least 16)");
  end

  typedef logic signed [G_W-1:0] part_t;
  typedef logic signed [P_W-1:0] p_t;

  // Sum of 8 products by +-1 as a three-level tree.
  function automatic part_t sum8(logic [GS-1:0][ZW-1:0] z, logic [GS-1:0] c);
    part_t v[GS];
    for (int t = 0; t < GS; t++) begin
      v[t] = c[t] ? -part_t'($signed(z[t])) : part_t'($signed(z[t]));
    end
    for (int d = 1; d < GS; d = 2 * d) begin
      for (int t = 0; t + d < GS; t = t + 2 * d) begin
        v[t] = v[t] + v[t+d];
      end
    end
    return v[0];
  endfunction

  // Sum of the partial sums, pairwise by levels (a balanced tree).
  function automatic p_t sum_parts(logic [NG-1:0][G_W-1:0] part);
    p_t v[NG];
    for (int g = 0; g < NG; g++) begin
      v[g] = p_t'($signed(part[g]));
    end
    for (int d = 1; d < NG; d = 2 * d) begin
      for (int g = 0; g + d < NG; g = g + 2 * d) begin
        v[g] = v[g] + v[g+d];
      end
    end
    return v[0];
  endfunction

  logic                        valid_q;
  logic [1:0][NG-1:0][G_W-1:0] part_q;  // [component][group]
  p_t   [1:0]                  p_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  // The trees are evaluated in the register blocks, so the simulator computes them once per
  // clock edge; the logic is that of the functions.
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int g = 0; g < NG; g++) begin
        logic [GS-1:0][ZW-1:0] zi;
        logic [GS-1:0][ZW-1:0] zq;
        for (int t = 0; t < GS; t++) begin
          zi[t] = blk_i[GS*g+t][0];
          zq[t] = blk_i[GS*g+t][1];
        end
        part_q[0][g] <= sum8(zi, code_i[GS*g+:GS]);
        part_q[1][g] <= sum8(zq, code_i[GS*g+:GS]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q) begin
      p_q[0] <= sum_parts(part_q[0]);
      p_q[1] <= sum_parts(part_q[1]);
    end
  end

  assign p_o = p_q;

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
