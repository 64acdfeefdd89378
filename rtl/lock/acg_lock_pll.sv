// acg_lock_pll: optimistic and pessimistic phase-lock detectors of one request.
// Function: formats chapter, Lock detectors: LI += (K1 * ((|I_P| << 8) - LI)) >>> 16, the
//   same for LQ; good = ((K2 * LI) >> 16) > LQ; OPT_LOCK, PESS_LOCK and the run counter
//   (C_OPT or C_PESS, see acg_lock_pll_st_t) after the epoch. With update_i = 0 (OVERRUN) the
//   outputs repeat the inputs.
// Pipeline (r = cycles after valid_i): r0 (|I| << 8) - LI; r1 K1 partial products (16 x 14);
//   r2, r3 their sum and >>> 16; r4 LI_new; r5 K2 partial products; r6 A; r7 compare,
//   counters and flags. The Q lane's K1 products and the K2 products share three multipliers.
// Latency: PLL_LAT = 8: valid_o and the results 8 cycles after valid_i, held 8 cycles.
// Handshakes: valid only, at most one start per 8 cycles; st_i is held for cycles r0 .. r7,
//   the other inputs for r0 .. r6 (update_i, opt_i, pess_i, lo_i, lp_i are taken at r0).
module acg_lock_pll (
    // Clock and reset
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Start and inputs (st_i held r0 .. r7, the others r0 .. r6)
    input  logic                                  valid_i,
    input  logic                                  update_i,
    input  acg_lock_pkg::acg_lock_pll_st_t        st_i,
    input  logic                                  opt_i,
    input  logic                                  pess_i,
    input  logic                           [31:0] abs_i_i,
    input  logic                           [31:0] abs_q_i,
    input  logic                           [15:0] k1_i,
    input  logic                           [15:0] k2_i,
    input  logic                           [ 7:0] lo_i,
    input  logic                           [ 7:0] lp_i,
    // Results (held for 8 cycles from valid_o)
    output logic                                  valid_o,
    output acg_lock_pkg::acg_lock_pll_st_t        st_o,
    output logic                                  opt_o,
    output logic                                  pess_o
);

  import acg_lock_pkg::*;

  localparam int unsigned STAGES = PLL_LAT;
  // Stages that a start 7 or fewer cycles after the previous one would find busy.
  localparam int unsigned SPACE_CHK = (STAGES < LOCK_II - 1) ? STAGES : LOCK_II - 1;
  localparam int unsigned DIFF_W = LF_W + 2;  // (|x| << 8) - L: [-2^39, 2^40)

  logic        [  STAGES:1] vq;
  logic        [  STAGES:0] v;

  // One filter lane per component: index 0 for I, 1 for Q.
  logic signed [DIFF_W-1:0] diff_q                                 [2];
  logic        [      29:0] pp_lo_q                                [2];
  logic        [      29:0] pp_mid_q                               [2];
  logic signed [      29:0] pp_hi_q                                [2];
  logic        [      44:0] s1_q                                   [2];
  logic signed [      29:0] pp_hi2_q                               [2];
  logic signed [      42:0] delta_q                                [2];
  logic        [  LF_W-1:0] lf_new_q                               [2];
  logic        [      15:0] pa0_hi_q;  // (K2 * LI_new[15:0]) >> 16
  logic        [      31:0] pa0;
  logic        [      15:0] unused_pa0_lo;
  logic        [      31:0] pa1_q;
  logic        [      22:0] pa2_q;
  logic        [      39:0] a_q;
  logic        [  LF_W-1:0] lf_old                                 [2];
  logic        [      31:0] absv                                   [2];
  logic                     update_q;
  logic                     opt_q;
  logic                     pess_q;
  logic        [       7:0] lo_q;
  logic        [       7:0] lp_q;

  assign lf_old[0] = st_i.li;
  assign lf_old[1] = st_i.lq;
  assign absv[0]   = abs_i_i;
  assign absv[1]   = abs_q_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vq <= '0;
    end else begin
      vq <= {vq[STAGES-1:1], valid_i};
    end
  end

  always_comb begin
    v[0] = valid_i;
    for (int i = 1; i <= STAGES; i++) begin
      v[i] = vq[i];
    end
  end

  // Inputs used at r7, taken at r0.
  always_ff @(posedge clk_i) begin
    if (v[0]) begin
      update_q <= update_i;
      opt_q    <= opt_i;
      pess_q   <= pess_i;
      lo_q     <= lo_i;
      lp_q     <= lp_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Shared multipliers: the Q lane's K1 products at r1 and the K2 products at r5. The two uses
  // of a request are 4 cycles apart and requests are at least 8 apart, so they never meet.
  // The Q lane's operands: K1 (16 bits unsigned) by the 14-bit low and middle parts and the
  // signed 13-bit high part of its difference; the K2 operands: LI_new [15:0], [31:16] and
  // [38:32] (at most 2^23 as a product, positive).
  // ------------------------------------------------------------------------------------------
  logic        [15:0] mul_k;
  logic        [15:0] m0_b;
  logic        [15:0] m1_b;
  logic signed [12:0] m2_b;
  logic        [31:0] m0;
  logic        [31:0] m1;
  logic signed [29:0] m2;
  logic        [ 1:0] unused_m01_hi;  // K1 by 14 bits fits 30 bits
  logic        [ 6:0] unused_m2_hi;  // K2 by 7 bits fits 23 bits

  assign mul_k         = v[5] ? k2_i : k1_i;
  assign m0_b          = v[5] ? lf_new_q[0][15:0] : {2'b00, diff_q[1][13:0]};
  assign m1_b          = v[5] ? lf_new_q[0][31:16] : {2'b00, diff_q[1][27:14]};
  assign m2_b          = v[5] ? $signed({6'd0, lf_new_q[0][38:32]}) : diff_q[1][40:28];
  assign m0            = mul_k * m0_b;
  assign m1            = mul_k * m1_b;
  assign m2            = 30'($signed({1'b0, mul_k}) * m2_b);
  assign unused_m01_hi = m0[31:30] ^ m1[31:30];
  assign unused_m2_hi  = m2[29:23];

  // ------------------------------------------------------------------------------------------
  // r0 .. r4: low-pass filters. diff = hi * 2^28 + mid * 2^14 + lo (hi signed, 13 bits);
  // K1 * diff = pp_hi * 2^28 + pp_mid * 2^14 + pp_lo; >>> 16 keeps bits 16 and up.
  // ------------------------------------------------------------------------------------------
  for (genvar c = 0; c < 2; c++) begin : g_lf
    logic signed [30:0] upper;

    always_ff @(posedge clk_i) begin
      if (v[0]) begin
        diff_q[c] <= $signed({1'b0, absv[c], 8'd0}) - $signed({2'b00, lf_old[c]});
      end
    end

    // The I lane has its own K1 products; the Q lane's come from the multipliers that it
    // shares with the K2 products (r1 and r5 of a request).
    if (c == 0) begin : g_own
      always_ff @(posedge clk_i) begin
        if (v[1]) begin
          pp_lo_q[c]  <= k1_i * diff_q[c][13:0];
          pp_mid_q[c] <= k1_i * diff_q[c][27:14];
          pp_hi_q[c]  <= 30'($signed({1'b0, k1_i}) * $signed(diff_q[c][40:28]));
        end
      end
    end else begin : g_shared
      always_ff @(posedge clk_i) begin
        if (v[1]) begin
          pp_lo_q[c]  <= m0[29:0];
          pp_mid_q[c] <= m1[29:0];
          pp_hi_q[c]  <= m2;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (v[2]) begin
        s1_q[c]     <= 45'(pp_lo_q[c]) + {1'b0, pp_mid_q[c], 14'd0};
        pp_hi2_q[c] <= pp_hi_q[c];
      end
    end

    // Bits 28 and up of the product: s1[44:28] (unsigned) plus pp_hi.
    assign upper = $signed({14'd0, s1_q[c][44:28]}) + 31'(pp_hi2_q[c]);

    always_ff @(posedge clk_i) begin
      if (v[3]) begin
        delta_q[c] <= {upper[30:0], s1_q[c][27:16]};
      end
    end

    always_ff @(posedge clk_i) begin
      if (v[4]) begin
        lf_new_q[c] <= LF_W'($signed({4'd0, lf_old[c]}) + delta_q[c]);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // r5, r6: A = (K2 * LI_new) >> 16 = pa1 + (pa2 << 16) + (pa0 >> 16), LI_new split into
  // [15:0], [31:16], [38:32].
  // ------------------------------------------------------------------------------------------
  assign pa0           = m0;
  assign unused_pa0_lo = pa0[15:0];

  always_ff @(posedge clk_i) begin
    if (v[5]) begin
      pa0_hi_q <= pa0[31:16];
      pa1_q    <= m1;
      pa2_q    <= 23'(m2);
    end
  end

  always_ff @(posedge clk_i) begin
    if (v[6]) begin
      a_q <= 40'(pa1_q) + {1'b0, pa2_q, 16'd0} + 40'(pa0_hi_q);
    end
  end

  // ------------------------------------------------------------------------------------------
  // r7: comparison, counters, flags.
  // ------------------------------------------------------------------------------------------
  logic                         good;
  logic             [CNT_W-1:0] c_opt_old;
  logic             [CNT_W-1:0] c_pess_old;
  logic             [CNT_W-1:0] c_next;
  acg_lock_pll_st_t             st_next;
  logic                         opt_next;
  logic                         pess_next;

  assign good       = a_q > 40'(lf_new_q[1]);
  assign c_opt_old  = st_i.run_good ? '0 : st_i.run;
  assign c_pess_old = st_i.run_good ? st_i.run : '0;
  assign c_next     = CNT_W'(inc_sat(16'(good ? c_pess_old : c_opt_old), 16'd255));

  always_comb begin
    st_next   = st_i;
    opt_next  = opt_q;
    pess_next = pess_q;
    if (update_q) begin
      st_next.li       = lf_new_q[0];
      st_next.lq       = lf_new_q[1];
      st_next.run      = c_next;
      st_next.run_good = good;
      if (good) begin
        opt_next  = 1'b1;
        pess_next = pess_q | (c_next > lp_q);
      end else begin
        pess_next = 1'b0;
        opt_next  = opt_q & ~(c_next > lo_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (v[7]) begin
      st_o   <= st_next;
      opt_o  <= opt_next;
      pess_o <= pess_next;
    end
  end

  assign valid_o = v[STAGES];

  // Assertions
`ifndef SYNTHESIS
  a_start_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> (vq[SPACE_CHK:1] == '0))
  else $error("acg_lock_pll: starts closer than 8 cycles");

  // The filters stay in [0, 2^39) (K1 < 2^16): the 39-bit state holds every value.
  a_filter_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) v[4] |-> (($signed(
      {4'd0, lf_old[0]}
  ) + delta_q[0]) >= 0) && (($signed(
      {4'd0, lf_old[1]}
  ) + delta_q[1]) >= 0) && (($signed(
      {4'd0, lf_old[0]}
  ) + delta_q[0]) < $signed(
      43'(1) <<< LF_W
  )) && (($signed(
      {4'd0, lf_old[1]}
  ) + delta_q[1]) < $signed(
      43'(1) <<< LF_W
  )))
  else $error("acg_lock_pll: LI or LQ out of range");

  a_shared_mul_one_user :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(v[1] && v[5]))
  else $error("acg_lock_pll: shared multipliers used at r1 and r5 in one cycle");

  a_pess_implies_opt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> (!pess_o || opt_o))
  else $error("acg_lock_pll: PESS_LOCK without OPT_LOCK");
`endif

endmodule
