// acg_trk_filt: carrier and code loop filters of the tracking-loop engine.
// Function: carrier: FLL-assisted PLL filter of second or third order (KP3, KF2 mantissas
//   zeroed in second order): a_new, v_mid and w as in the formats chapter (exact sums, then
//   sat_64), FW_loop = w >>> 32; host override (a kept, v_mid = sat_32(host - aid) << 32,
//   FW_loop = sat_32(host - aid)); RESUME and OVERRUN keep a and v (FW_loop reported 0)
//   and take precedence over the override. Code: ci_new = sat_64(ci + T(KD2, D)) (kept under
//   OVR_CODE, RESUME and OVERRUN), CODE_CORR = sat_64(ci_new + T(KD1, D)) >>> 32; then the
//   lock-unit request. T(K, e) = (e * M) << S: one 17 x 16 multiplier per filter, time
//   shared, then a shifter. Sums run in split accumulators (32-bit low part, 36-bit high
//   part, low carry added one cycle later), so no add is wider than 36 bits per cycle;
//   (x + y) >>> 1 is taken as (x >>> 1) + (y >>> 1) + (x[0] & y[0]).
// Latency: carrier j = 0 .. 10 from cf_start_i (k = 24): products at j = 0 .. 4 (KP3, KF2,
//   KP2, KF1, KP1), a_new at 4, v_mid at 7, FW_loop at 9; cf_o, cf_wr_o at j = 10 (k = 34).
//   Code c = 0 .. 6 from cd_start_i (k = 41): ci_new at 3, CODE_CORR at 5; cd_o, cd_wr_o and
//   lock_req_o at c = 6 (k = 47).
// Handshakes: valid only; filt_i must be valid from cf_start_i for 8 cycles and code_i from
//   cd_start_i for 8 cycles (slot RAM read data); starts at least 8 cycles apart.
module acg_trk_filt #(
    parameter type lock_req_t = acg_pkg::acg_lock_req_t
) (
    // Clock and reset
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Carrier filter
    input  logic                                   cf_start_i,
    input  acg_trk_pkg::acg_trk_slot_filt_t        filt_i,
    input  logic signed                     [15:0] e_p_i,
    input  logic signed                     [15:0] e_f_i,
    input  logic                                   fll_valid_i,
    output logic                                   cf_wr_o,
    output acg_trk_pkg::acg_trk_slot_cf_t          cf_o,
    // Code filter
    input  logic                                   cd_start_i,
    input  logic signed                     [16:0] d_i,
    input  logic signed                     [16:0] d_loop_i,
    input  acg_trk_pkg::acg_trk_slot_code_t        code_i,
    output logic                                   cd_wr_o,
    output acg_trk_pkg::acg_trk_slot_cd_t          cd_o,
    // Lock-unit request (valid only)
    output lock_req_t                              lock_req_o
);

  import acg_pkg::*;
  import acg_trk_pkg::*;

  localparam int unsigned CF_STEPS = 11;  // j = 0 .. 10
  localparam int unsigned CD_STEPS = 7;  // c = 0 .. 6

  typedef logic signed [32:0] prod_t;  // 17 x 16 signed

  // (e * M), registered with S for the shift that follows.
  typedef struct packed {
    prod_t      p;
    logic [4:0] s;
  } mul_t;

  // Split accumulator: value = (hi + c) * 2^32 + lo, exact for sums of up to eight 64-bit
  // terms (hi holds 36 bits).
  typedef struct packed {
    logic signed [35:0] hi;
    logic [31:0]        lo;
    logic               c;
  } sacc_t;

  function automatic logic signed [63:0] shl(mul_t m);
    return 64'($signed(m.p)) <<< m.s;
  endfunction

  function automatic mul_t mul(logic signed [16:0] e, acg_trk_coef_t k);
    mul_t r;
    r.p = prod_t'(e) * prod_t'($signed(k.m));
    r.s = k.s;
    return r;
  endfunction

  function automatic sacc_t sacc_load(logic signed [63:0] x);
    sacc_t r;
    r.hi = 36'($signed(x[63:32]));
    r.lo = x[31:0];
    r.c  = 1'b0;
    return r;
  endfunction

  // One step: low 32 bits with carry in, high part with the previous step's carry.
  function automatic sacc_t sacc_add(sacc_t s, logic signed [63:0] t, logic cin);
    sacc_t r;
    {r.c, r.lo} = 33'(s.lo) + 33'(t[31:0]) + 33'(cin);
    r.hi        = s.hi + 36'($signed(t[63:32])) + 36'(s.c);
    return r;
  endfunction

  // Resolve the pending carry and clamp to the signed 64-bit range.
  function automatic logic signed [63:0] sacc_sat64(sacc_t s);
    logic signed [35:0] hi;
    hi = s.hi + 36'(s.c);
    if ((hi[35:31] != '0) && (hi[35:31] != '1)) begin
      return hi[35] ? {1'b1, 63'd0} : {1'b0, {63{1'b1}}};
    end
    return {hi[31:0], s.lo};
  endfunction

  // ------------------------------------------------------------------------------------------
  // Carrier filter
  // ------------------------------------------------------------------------------------------
  logic          [CF_STEPS-1:0] cf_vq;
  logic                         cf_v        [CF_STEPS];
  logic signed   [        16:0] ep;
  logic signed   [        16:0] ef;
  logic signed   [        16:0] cf_e;
  acg_trk_coef_t                cf_k;
  mul_t                         cf_mul_q;
  logic signed   [        63:0] cf_t_q;
  logic signed   [        63:0] p1_q;
  sacc_t                        acc_a_q;
  sacc_t                        acc_v_q;
  sacc_t                        acc_w_q;
  logic                         v_lsb_q;
  logic signed   [        31:0] ovr_fw_q;
  logic signed   [        63:0] a_new_q;
  logic signed   [        63:0] v_mid_q;
  logic signed   [        63:0] w;
  logic signed   [        31:0] fw_loop_q;
  logic                         ovr_q;
  logic                         hold_q;
  logic signed   [        15:0] rec_ep_q;
  logic signed   [        15:0] rec_ef_q;
  logic                         rec_fllv_q;
  logic          [        31:0] unused_w_lo;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cf_vq <= '0;
    end else begin
      cf_vq <= {cf_vq[CF_STEPS-2:0], cf_start_i};
    end
  end

  // cf_v[j] is high in step j of the sequence.
  always_comb begin
    cf_v[0] = cf_start_i;
    for (int j = 1; j < CF_STEPS; j++) begin
      cf_v[j] = cf_vq[j-1];
    end
  end

  assign ep = filt_i.pll_en ? 17'(e_p_i) : '0;
  assign ef = 17'(e_f_i);

  // Multiplier schedule: j = 0 KP3 ep, 1 KF2 ef, 2 KP2 ep, 3 KF1 ef, 4 KP1 ep.
  always_comb begin
    cf_e = ep;
    cf_k = filt_i.kp3;
    if (cf_v[1]) begin
      cf_e = ef;
      cf_k = filt_i.kf2;
    end else if (cf_v[2]) begin
      cf_k = filt_i.kp2;
    end else if (cf_v[3]) begin
      cf_e = ef;
      cf_k = filt_i.kf1;
    end else if (cf_v[4]) begin
      cf_k = filt_i.kp1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|{cf_v[4], cf_v[3], cf_v[2], cf_v[1], cf_v[0]}) begin
      cf_mul_q <= mul(cf_e, cf_k);
    end
  end

  // Shifted product T: KP3 at j = 2, KF2 at 3, KP2 at 4, KF1 at 5; KP1 kept in p1_q from 6.
  always_ff @(posedge clk_i) begin
    if (|{cf_v[4], cf_v[3], cf_v[2], cf_v[1]}) begin
      cf_t_q <= shl(cf_mul_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cf_v[5]) begin
      p1_q <= shl(cf_mul_q);
    end
  end

  // a_new = sat_64(a + T(KP3, ep) + T(KF2, ef)): load at j = 0, T at 2 and 3, clamp at 4.
  always_ff @(posedge clk_i) begin
    if (cf_v[0]) begin
      acc_a_q <= sacc_load(filt_i.a);
    end else if (cf_v[2] || cf_v[3]) begin
      acc_a_q <= sacc_add(acc_a_q, cf_t_q, 1'b0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cf_v[4]) begin
      a_new_q    <= (filt_i.ovr_carr || filt_i.hold) ? filt_i.a : sacc_sat64(acc_a_q);
      ovr_q      <= filt_i.ovr_carr;
      hold_q     <= filt_i.hold;
      rec_ep_q   <= e_p_i;
      rec_ef_q   <= e_f_i;
      rec_fllv_q <= fll_valid_i;
    end
  end

  // v_mid = sat_64(v + ((a + a_new) >>> 1) + T(KP2, ep) + T(KF1, ef) + (AID_DFW << 16)):
  // load v at j = 0, AID_DFW << 16 at 1, a >>> 1 at 2, T at 4 and 5, a_new >>> 1 with the
  // carry a[0] & a_new[0] at 6, clamp at 7.
  always_ff @(posedge clk_i) begin
    if (cf_v[0]) begin
      acc_v_q <= sacc_load(filt_i.v);
    end else if (cf_v[1]) begin
      acc_v_q <= sacc_add(acc_v_q, 64'($signed(filt_i.aid_dfw)) <<< 16, 1'b0);
    end else if (cf_v[2]) begin
      acc_v_q <= sacc_add(acc_v_q, $signed(filt_i.a) >>> 1, 1'b0);
    end else if (cf_v[4] || cf_v[5]) begin
      acc_v_q <= sacc_add(acc_v_q, cf_t_q, 1'b0);
    end else if (cf_v[6]) begin
      acc_v_q <= sacc_add(acc_v_q, a_new_q >>> 1, filt_i.a[0] & a_new_q[0]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cf_v[0]) begin
      v_lsb_q  <= filt_i.v[0];
      ovr_fw_q <= sat32(34'($signed(filt_i.carr_fw_host)) - 34'($signed(filt_i.aid)));
    end
  end

  always_ff @(posedge clk_i) begin
    if (cf_v[7]) begin
      if (filt_i.hold) begin
        v_mid_q <= filt_i.v;
      end else if (filt_i.ovr_carr) begin
        v_mid_q <= {ovr_fw_q, 32'd0};
      end else begin
        v_mid_q <= sacc_sat64(acc_v_q);
      end
    end
  end

  // w = sat_64(((v + v_mid) >>> 1) + T(KP1, ep)): load v >>> 1 at j = 1, T at 6, v_mid >>> 1
  // with the carry v[0] & v_mid[0] at 8, clamp and FW_loop = w >>> 32 at 9. Every register
  // of the sequence is read at most 8 steps after its first write, because the next
  // message's sequence starts 8 or more cycles later and rewrites it.
  always_ff @(posedge clk_i) begin
    if (cf_v[1]) begin
      acc_w_q <= sacc_load($signed(filt_i.v) >>> 1);
    end else if (cf_v[6]) begin
      acc_w_q <= sacc_add(acc_w_q, p1_q, 1'b0);
    end else if (cf_v[8]) begin
      acc_w_q <= sacc_add(acc_w_q, v_mid_q >>> 1, v_lsb_q & v_mid_q[0]);
    end
  end

  assign w           = sacc_sat64(acc_w_q);
  assign unused_w_lo = w[31:0];

  always_ff @(posedge clk_i) begin
    if (cf_v[9]) begin
      if (hold_q) begin
        fw_loop_q <= '0;
      end else if (ovr_q) begin
        fw_loop_q <= v_mid_q[63:32];
      end else begin
        fw_loop_q <= w[63:32];
      end
    end
  end

  assign cf_wr_o        = cf_v[10];
  assign cf_o.a_new     = a_new_q;
  assign cf_o.v_mid     = v_mid_q;
  assign cf_o.fw_loop   = fw_loop_q;
  assign cf_o.e_p       = rec_ep_q;
  assign cf_o.e_f       = rec_ef_q;
  assign cf_o.fll_valid = rec_fllv_q;

  // ------------------------------------------------------------------------------------------
  // Code filter and lock request
  // ------------------------------------------------------------------------------------------
  logic        [CD_STEPS-1:0] cd_vq;
  logic                       cd_v           [CD_STEPS];
  mul_t                       cd_mul_q;
  logic signed [        63:0] cd_t_q;
  logic signed [        16:0] d_q;
  logic signed [        16:0] d_rep_q;
  sacc_t                      acc_c_q;
  sacc_t                      acc_k_q;
  logic signed [        63:0] ci_new_q;
  logic signed [        63:0] corr_sum;
  logic signed [        31:0] code_corr;
  logic signed [        31:0] code_corr_q;
  logic        [        31:0] unused_corr_lo;
  logic                       lock_valid_q;
  lock_req_t                  lock_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cd_vq <= '0;
    end else begin
      cd_vq <= {cd_vq[CD_STEPS-2:0], cd_start_i};
    end
  end

  always_comb begin
    cd_v[0] = cd_start_i;
    for (int c = 1; c < CD_STEPS; c++) begin
      cd_v[c] = cd_vq[c-1];
    end
  end

  // c = 0: D * KD2; c = 1: D * KD1. Each product is shifted in the next cycle.
  always_ff @(posedge clk_i) begin
    if (cd_v[0]) begin
      cd_mul_q <= mul(d_loop_i, code_i.kd2);
      d_q      <= d_loop_i;
      d_rep_q  <= d_i;
    end else if (cd_v[1]) begin
      cd_mul_q <= mul(d_q, code_i.kd1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cd_v[1] || cd_v[2]) begin
      cd_t_q <= shl(cd_mul_q);
    end
  end

  // ci_new = sat_64(ci + T(KD2, D)): load at c = 1, T at 2, clamp at 3; kept under override
  // and without an update.
  always_ff @(posedge clk_i) begin
    if (cd_v[1]) begin
      acc_c_q <= sacc_load(code_i.ci);
    end else if (cd_v[2]) begin
      acc_c_q <= sacc_add(acc_c_q, cd_t_q, 1'b0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cd_v[3]) begin
      ci_new_q <= (code_i.ovr_code || code_i.hold) ? code_i.ci : sacc_sat64(acc_c_q);
    end
  end

  // CODE_CORR = sat_32(sat_64(ci_new + T(KD1, D)) >>> 32): sum at c = 4, clamp at 5; the
  // outer clamp never acts.
  always_ff @(posedge clk_i) begin
    if (cd_v[4]) begin
      acc_k_q <= sacc_add(sacc_load(ci_new_q), cd_t_q, 1'b0);
    end
  end

  assign corr_sum       = sacc_sat64(acc_k_q);
  assign unused_corr_lo = corr_sum[31:0];
  assign code_corr      = code_i.no_corr ? '0 : corr_sum[63:32];

  always_ff @(posedge clk_i) begin
    if (cd_v[5]) begin
      code_corr_q <= code_corr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_valid_q <= 1'b0;
    end else begin
      lock_valid_q <= cd_v[5];
    end
  end

  always_ff @(posedge clk_i) begin
    if (cd_v[5]) begin
      lock_req_q.valid     <= 1'b1;  // replaced by lock_valid_q at the port
      lock_req_q.chan      <= code_i.chan;
      lock_req_q.gen       <= code_i.gen;
      lock_req_q.first     <= code_i.first;
      lock_req_q.overrun   <= code_i.overrun;
      lock_req_q.bs_en     <= code_i.bs_en;
      lock_req_q.sc_en     <= code_i.sc_en;
      lock_req_q.fl_en     <= code_i.fl_en;
      lock_req_q.cn0_en    <= code_i.cn0_en;
      lock_req_q.sym_en    <= code_i.sym_en;
      lock_req_q.i_p       <= code_i.i_p;
      lock_req_q.q_p       <= code_i.q_p;
      lock_req_q.code_corr <= code_corr;
      lock_req_q.sec_len   <= code_i.sec_len;
      lock_req_q.sec_code  <= code_i.sec_code;
      lock_req_q.sec_idx   <= code_i.sec_idx;
      lock_req_q.prof      <= code_i.prof;
    end
  end

  always_comb begin
    lock_req_o       = lock_req_q;
    lock_req_o.valid = lock_valid_q;
  end

  assign cd_wr_o        = cd_v[6];
  assign cd_o.d         = d_rep_q;
  assign cd_o.ci_new    = ci_new_q;
  assign cd_o.code_corr = code_corr_q;
  assign cd_o.i_p       = code_i.i_p;
  assign cd_o.q_p       = code_i.q_p;

  // Assertions
`ifndef SYNTHESIS
  a_cf_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cf_start_i |-> (cf_vq[TRK_II-2:0] == '0))
  else $error("acg_trk_filt: carrier filter restarted within the initiation interval");

  a_cd_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cd_start_i |-> (cd_vq == '0))
  else $error("acg_trk_filt: code filter restarted within its sequence");

  logic [4:0] mul_steps;

  assign mul_steps = {cf_v[4], cf_v[3], cf_v[2], cf_v[1], cf_v[0]};

  a_mul_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(mul_steps))
  else $error("acg_trk_filt: two carrier products in one cycle");

  // Cover points: a 64-bit state or output clamped by sat_64
  function automatic logic sacc_clamps(logic signed [35:0] hi, logic c);
    logic signed [35:0] top;
    top = hi + 36'(c);
    return (top > 36'sh0_7FFF_FFFF) || (top < -36'sh0_8000_0000);
  endfunction

  cp_filter_saturation :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (cf_v[4] && sacc_clamps(
      acc_a_q.hi, acc_a_q.c
  )) || (cf_v[7] && sacc_clamps(
      acc_v_q.hi, acc_v_q.c
  )) || (cf_v[9] && sacc_clamps(
      acc_w_q.hi, acc_w_q.c
  )) || (cd_v[3] && sacc_clamps(
      acc_c_q.hi, acc_c_q.c
  )));
`endif

endmodule
