// acg_fe_mix: IF translation stage (MIX) of the front-end conditioner.
// Function: 32-bit phase accumulator (phi[0] = 0, phi[n+1] = phi[n] + F[n]) and a
//   256-entry sin/cos table indexed by phi[31:24] (quarter-wave table of acg_fe_pkg);
//   y = z * (c - j*s) rounded as (v + 2**11) >>> 12, or y = (z + 16) >>> 5 in bypass
//   (mix_en_i = 0), z the notch cascade output with 8 fractional bits (z = 256 * x with no
//   notch engaged, which gives the unnotched formulas exactly).
// Latency: one cycle (last notch stage, or BLK without notches, to MIX).
// Handshakes: none (valid-tagged, no stall).
// Dynamic F: the working copy follows the host copy while disabled; the sample carrying
//   side.apply still uses the old accumulation and adds the new F for the next one.
module acg_fe_mix (
    // Clock and reset
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Control
    input  logic                                           run_i,
    input  logic                                           mix_en_i,
    input  logic                 [acg_fe_pkg::PHASE_W-1:0] freq_host_i,
    input  logic                 [acg_fe_pkg::PHASE_W-1:0] freq_snap_i,
    // Notch cascade output (or BLK stage)
    input  logic                                           blk_valid_i,
    input  acg_fe_pkg::fe_side_t                           blk_side_i,
    input  logic signed          [   acg_fe_pkg::NF_W-1:0] blk_lvl_i_i,
    input  logic signed          [   acg_fe_pkg::NF_W-1:0] blk_lvl_q_i,
    // MIX stage output
    output logic                                           mix_valid_o,
    output acg_fe_pkg::fe_side_t                           mix_side_o,
    output logic signed          [  acg_fe_pkg::MIX_W-1:0] mix_y_i_o,
    output logic signed          [  acg_fe_pkg::MIX_W-1:0] mix_y_q_o
);

  import acg_fe_pkg::*;

  logic                        step;
  logic        [  PHASE_W-1:0] freq_q;
  logic        [  PHASE_W-1:0] freq_use;
  logic        [  PHASE_W-1:0] phase_q;
  logic        [TAB_IDX_W-1:0] tab_idx;
  logic        [          1:0] quad;
  logic        [TAB_IDX_W-2:0] qi_fwd;
  logic        [TAB_IDX_W-2:0] qi_rev;
  logic signed [   TRIG_W-1:0] cos_v;
  logic signed [   TRIG_W-1:0] sin_v;
  logic signed [MIXIN_P_W-1:0] v_i;
  logic signed [MIXIN_P_W-1:0] v_q;
  logic signed [MIXIN_P_W-1:0] r_i;
  logic signed [MIXIN_P_W-1:0] r_q;
  // One bit above the cascade value: z + 16 must not wrap at z = 8191.
  logic signed [       NF_W:0] b_i;
  logic signed [       NF_W:0] b_q;
  logic signed [    MIX_W-1:0] y_i;
  logic signed [    MIX_W-1:0] y_q;
  logic                        mix_valid_q;
  fe_side_t                    mix_side_q;
  logic signed [    MIX_W-1:0] mix_y_i_q;
  logic signed [    MIX_W-1:0] mix_y_q_q;

  assign step    = blk_valid_i & run_i;

  // ------------------------------------------------------------------------------------------
  // Table look-up: k = 64 * quad + i; cos and sin from Q[i] and Q[64 - i] by quadrant.
  // ------------------------------------------------------------------------------------------
  assign tab_idx = phase_q[PHASE_W-1-:TAB_IDX_W];
  assign quad    = tab_idx[TAB_IDX_W-1-:2];
  assign qi_fwd  = {1'b0, tab_idx[TAB_IDX_W-3:0]};
  assign qi_rev  = 7'd64 - qi_fwd;

  always_comb begin
    unique case (quad)
      2'd0: begin
        cos_v = trig_value(qi_fwd, 1'b0);
        sin_v = trig_value(qi_rev, 1'b0);
      end
      2'd1: begin
        cos_v = trig_value(qi_rev, 1'b1);
        sin_v = trig_value(qi_fwd, 1'b0);
      end
      2'd2: begin
        cos_v = trig_value(qi_fwd, 1'b1);
        sin_v = trig_value(qi_rev, 1'b1);
      end
      default: begin
        cos_v = trig_value(qi_rev, 1'b0);
        sin_v = trig_value(qi_fwd, 1'b1);
      end
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Complex multiply by exp(-j*phi) and rounding, or bypass
  // ------------------------------------------------------------------------------------------
  always_comb begin
    v_i = MIXIN_P_W'(blk_lvl_i_i) * MIXIN_P_W'(cos_v) + MIXIN_P_W'(blk_lvl_q_i) * MIXIN_P_W'(sin_v);
    v_q = MIXIN_P_W'(blk_lvl_q_i) * MIXIN_P_W'(cos_v) - MIXIN_P_W'(blk_lvl_i_i) * MIXIN_P_W'(sin_v);
    r_i = (v_i + MIXIN_P_W'(1 << (MIX_RND_SH - 1))) >>> MIX_RND_SH;
    r_q = (v_q + MIXIN_P_W'(1 << (MIX_RND_SH - 1))) >>> MIX_RND_SH;
    // Bypass: 8 * z / 256 rounded half up, (z + 16) >>> 5; |z| <= 8192 gives |b| <= 256.
    b_i = ((NF_W + 1)'(blk_lvl_i_i) + (NF_W + 1)'(1 << (MIX_BYP_SH - 1))) >>> MIX_BYP_SH;
    b_q = ((NF_W + 1)'(blk_lvl_q_i) + (NF_W + 1)'(1 << (MIX_BYP_SH - 1))) >>> MIX_BYP_SH;
  end

  always_comb begin
    if (mix_en_i) begin
      y_i = MIX_W'(r_i);
      y_q = MIX_W'(r_q);
    end else begin
      y_i = MIX_W'(b_i);
      y_q = MIX_W'(b_q);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Phase accumulator and frequency working copy
  // ------------------------------------------------------------------------------------------
  assign freq_use = blk_side_i.apply ? freq_snap_i : freq_q;

  always_ff @(posedge clk_i) begin
    if (!run_i) begin
      phase_q <= '0;
      freq_q  <= freq_host_i;
    end else if (step) begin
      phase_q <= phase_q + freq_use;
      freq_q  <= freq_use;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mix_valid_q <= 1'b0;
    end else begin
      mix_valid_q <= step;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      mix_side_q <= blk_side_i;
      mix_y_i_q  <= y_i;
      mix_y_q_q  <= y_q;
    end
  end

  // The rounded products' upper bits are only range-checked (assertion below).
  logic unused_rnd_msb;
  assign unused_rnd_msb = ^{r_i[MIXIN_P_W-1:MIX_W], r_q[MIXIN_P_W-1:MIX_W], b_i[NF_W:MIX_W],
                            b_q[NF_W:MIX_W]};

  assign mix_valid_o = mix_valid_q;
  assign mix_side_o = mix_side_q;
  assign mix_y_i_o = mix_y_i_q;
  assign mix_y_q_o = mix_y_q_q;

  // Assertions
`ifndef SYNTHESIS
  // The rounded products stay within the 10-bit output (|y| <= 361 from |z| <= 8192).
  a_mix_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step |-> ((r_i <= 361) && (r_i >= -361) && (r_q <= 361) && (r_q >= -361)))
  else $error("acg_fe_mix: mixer output out of range");

  // Without an engaged notch (z a multiple of 256) the unnotched bounds hold: +-169, +-120.
  a_mix_range_bypass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (step && (blk_lvl_i_i[NF_FRAC-1:0] == '0) && (blk_lvl_q_i[NF_FRAC-1:0] == '0)) |->
      ((y_i <= 169) && (y_i >= -169) && (y_q <= 169) && (y_q >= -169)))
  else $error("acg_fe_mix: unnotched mixer output out of range");
`endif

endmodule
