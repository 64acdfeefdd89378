// acg_lane_wipe: lane stages 2 and 3, code wipe-off and pre-integration over one lane word.
// Function: converts the L sign/magnitude sample codes to signed levels, multiplies each
//   level by every finger's replica value R[f][n] (-8 .. +8), zeroes the samples outside the
//   current epoch (mask) and sums the L products per finger and component (decimation by L).
//   Levels: 4-bit codes (2 mag + 1) with sign, 2-bit codes (2 mag[2] + 1) with sign.
// Latency: 2 cycles, fixed: products registered at the end of the input cycle (stage 2),
//   sums registered at the end of the next cycle (stage 3). No stall.
// Handshakes: none; in_valid_i marks a word, out_valid_o follows it 2 cycles later.
module acg_lane_wipe #(
    parameter  acg_pkg::acg_cfg_t CFG   = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       L     = CFG.lane_smp,
    localparam int unsigned       F     = CFG.num_fingers,
    localparam int unsigned       R_W   = 5,                            // replica value
    localparam int unsigned       LVL_W = (CFG.smp_bits == 4) ? 5 : 3,  // sample level
    localparam int unsigned       U_W   = LVL_W + 3,                    // product
    localparam int unsigned       S_W   = U_W + $clog2(CFG.lane_smp)    // word sum
) (
    // Clock (the lane's gated datapath clock) and reset
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Stage 2 input: sample word and replica of the same word
    input  logic                                         in_valid_i,
    input  acg_pkg::acg_smp_iq_t [L-1:0]                 smp_i,
    input  logic signed          [F-1:0][L-1:0][R_W-1:0] rep_i,
    input  logic                 [L-1:0]                 mask_i,
    // Stage 3 output: per finger, [f][0] I sum, [f][1] Q sum
    output logic                                         out_valid_o,
    output logic signed          [F-1:0][  1:0][S_W-1:0] sum_o
);

  import acg_pkg::*;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_lane_wipe: invalid configuration");
  end

  // Adder tree levels: L is 4 or 8.
  localparam int unsigned LVLS = $clog2(L);

  // ------------------------------------------------------------------------------------------
  // Stage 2: sample levels and finger products
  // ------------------------------------------------------------------------------------------
  logic signed [L-1:0][1:0][LVL_W-1:0]          level;
  logic signed [F-1:0][1:0][    L-1:0][U_W-1:0] prod_d;
  logic signed [F-1:0][1:0][    L-1:0][U_W-1:0] prod_q;
  logic                                         p2_valid_q;

  // Level of one component code: odd magnitudes, sign applied.
  function automatic logic signed [LVL_W-1:0] code_level(acg_smp_code_t c);
    logic [LVL_W-1:0] mag_lvl;
    if (CFG.smp_bits == 4) begin
      mag_lvl = LVL_W'({c.mag, 1'b1});
    end else begin
      mag_lvl = LVL_W'({c.mag[2], 1'b1});
    end
    return c.sign ? -$signed(mag_lvl) : $signed(mag_lvl);
  endfunction

  always_comb begin
    for (int n = 0; n < L; n++) begin
      level[n][0] = code_level(smp_i[n].i);
      level[n][1] = code_level(smp_i[n].q);
    end
  end

  // Masked products: |level| <= 15 and |R| <= 8 give |u| <= 120 (U_W bits signed).
  always_comb begin
    for (int f = 0; f < F; f++) begin
      for (int c = 0; c < 2; c++) begin
        for (int n = 0; n < L; n++) begin
          if (mask_i[n]) begin
            prod_d[f][c][n] = U_W'($signed(level[n][c])) * U_W'($signed(rep_i[f][n]));
          end else begin
            prod_d[f][c][n] = '0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      prod_q <= prod_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 3: balanced adder tree over the L products of each finger and component
  // ------------------------------------------------------------------------------------------
  logic signed [F-1:0][1:0][S_W-1:0] sum_d;
  logic signed [F-1:0][1:0][S_W-1:0] sum_q;
  logic                              p3_valid_q;

  always_comb begin
    logic signed [L-1:0][S_W-1:0] node;
    for (int f = 0; f < F; f++) begin
      for (int c = 0; c < 2; c++) begin
        for (int n = 0; n < L; n++) begin
          node[n] = S_W'($signed(prod_q[f][c][n]));
        end
        for (int lv = 0; lv < LVLS; lv++) begin
          for (int n = 0; n < (L >> (lv + 1)); n++) begin
            node[n] = $signed(node[2*n]) + $signed(node[2*n+1]);
          end
        end
        sum_d[f][c] = node[0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= p2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p2_valid_q) begin
      sum_q <= sum_d;
    end
  end

  assign out_valid_o = p3_valid_q;
  assign sum_o       = sum_q;

  // Assertions
`ifndef SYNTHESIS
  logic chk_rep_bad;
  always_comb begin
    chk_rep_bad = 1'b0;
    for (int f = 0; f < F; f++) begin
      for (int n = 0; n < L; n++) begin
        if (($signed(rep_i[f][n]) < -8) || ($signed(rep_i[f][n]) > 8)) begin
          chk_rep_bad = 1'b1;
        end
      end
    end
  end

  a_rep_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !chk_rep_bad)
  else $error("acg_lane_wipe: replica value outside -8 .. +8");

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(in_valid_i))
  else $error("acg_lane_wipe: unknown word valid");
`endif

endmodule
