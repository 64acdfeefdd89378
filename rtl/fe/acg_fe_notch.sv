// acg_fe_notch: one adaptive complex notch filter of the front-end cascade (inside MIX).
// Function: while engaged, v[n] = clamp((u[n] * 2**16 - a u[n-1] + b v[n-1] + 2**15) >>> 16)
//   with b = a - (a >>> K), else u[n] passed unchanged (state v = 0); the block sign-LMS
//   gradient g = Im(v[n] conj(u[n])), summed over each block of 32 samples, its sign
//   reported after the block's last sample; the coefficient a = CS(TH) of
//   a rotation CORDIC (two iterations a cycle) and b, computed on a request from the notch
//   control into the next-block registers and taken with the engaged flag at the first
//   sample of the next block (front-end chapter, notch filters).
// Latency: none on the sample path (out_* is combinational from in_* and the state
//   registers: the products a u[n-1] and b v[n-1] come from registers, so only an add, the
//   rounding and the clamp lie between in_* and out_*; the cascade and the mixer share the
//   MIX cycle); the block sign two cycles after the block's last sample; the coefficient 10
//   cycles after cs_start_i.
// Handshakes: valid only (no stall); cs_start_i only while cs_busy_o is low (asserted).
module acg_fe_notch (
    // Clock and reset
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Control from the notch control
    input  logic                                  run_i,
    input  logic                                  cs_start_i,
    input  logic        [acg_fe_pkg::PHASE_W-1:0] cs_theta_i,
    input  logic        [   acg_fe_pkg::NK_W-1:0] cs_k_i,
    input  logic                                  eng_next_i,
    output logic                                  cs_busy_o,
    // Samples in
    input  logic                                  in_valid_i,
    input  logic        [ acg_fe_pkg::NBLK_W-1:0] in_pos_i,
    input  logic signed [   acg_fe_pkg::NF_W-1:0] in_u_i_i,
    input  logic signed [   acg_fe_pkg::NF_W-1:0] in_u_q_i,
    // Samples out (same cycle)
    output logic signed [   acg_fe_pkg::NF_W-1:0] out_u_i_o,
    output logic signed [   acg_fe_pkg::NF_W-1:0] out_u_q_o,
    output logic                                  out_sat_o,
    // Block gradient sign (+1, 0, -1) of the block that just ended
    output logic                                  d_valid_o,
    output logic signed [                    1:0] d_o
);

  import acg_fe_pkg::*;

  localparam int unsigned PS_W = NPROD_W + 1;  // sum of two coefficient products
  localparam int unsigned T_W = NSUM_W - NCOEF_ONE_SH;  // rounded sum before the clamp
  localparam logic [NBLK_W-1:0] POS_LAST = '1;
  localparam int signed V_MAX = (1 <<< (NF_W - 1)) - 1;
  localparam int signed V_MIN = -(1 <<< (NF_W - 1));
  localparam int unsigned CS_STEPS = CS_ITER / 2;  // two iterations a cycle

  // Arctangent table T[i] = round(2**18 * atan(2**-i) / (2 pi)).
  function automatic logic signed [CS_Z_W-1:0] cs_atan(int unsigned i);
    unique case (i)
      0:       return CS_Z_W'(32768);
      1:       return CS_Z_W'(19344);
      2:       return CS_Z_W'(10221);
      3:       return CS_Z_W'(5188);
      4:       return CS_Z_W'(2604);
      5:       return CS_Z_W'(1303);
      6:       return CS_Z_W'(652);
      7:       return CS_Z_W'(326);
      8:       return CS_Z_W'(163);
      9:       return CS_Z_W'(81);
      10:      return CS_Z_W'(41);
      11:      return CS_Z_W'(20);
      12:      return CS_Z_W'(10);
      13:      return CS_Z_W'(5);
      14:      return CS_Z_W'(3);
      default: return CS_Z_W'(1);
    endcase
  endfunction

  // Coefficient times cascade value, exact (|.| < 2**31).
  function automatic logic signed [PS_W-1:0] mul(logic signed [NCO_W-1:0] c,
                                                 logic signed [NF_W-1:0] x);
    logic signed [PS_W-1:0] ce;
    logic signed [PS_W-1:0] xe;
    ce = PS_W'(c);
    xe = PS_W'(x);
    return ce * xe;
  endfunction

  typedef struct packed {
    logic signed [NCO_W-1:0] ai;
    logic signed [NCO_W-1:0] aq;
    logic signed [NCO_W-1:0] bi;
    logic signed [NCO_W-1:0] bq;
  } coef_t;

  // Coefficients and engaged flag
  coef_t                     coef_cur_q;
  coef_t                     coef_next_q;
  coef_t                     coef_use;
  logic                      eng_cur_q;
  logic                      eng_use;
  logic                      first;
  logic                      step;
  // CORDIC
  logic                      cs_busy_q;
  logic        [        3:0] cs_cnt_q;
  logic        [   NK_W-1:0] cs_k_q;
  logic signed [   CS_W-1:0] cs_x_q;
  logic signed [   CS_W-1:0] cs_y_q;
  logic signed [ CS_Z_W-1:0] cs_z_q;
  logic        [CS_PH_W-1:0] cs_ph;
  logic        [        1:0] cs_qd;
  logic        [CS_PH_W-1:0] cs_zr;
  logic signed [   CS_W-1:0] cs_x1;
  logic signed [   CS_W-1:0] cs_y1;
  logic signed [ CS_Z_W-1:0] cs_z1;
  logic signed [   CS_W-1:0] cs_x2;
  logic signed [   CS_W-1:0] cs_y2;
  logic signed [ CS_Z_W-1:0] cs_z2;
  logic signed [   CS_W-1:0] cs_ai_w;
  logic signed [   CS_W-1:0] cs_aq_w;
  logic signed [  NCO_W-1:0] cs_ai;
  logic signed [  NCO_W-1:0] cs_aq;
  logic                      cs_final;
  // Datapath
  logic signed [   NF_W-1:0] u_prev_i_q;
  logic signed [   NF_W-1:0] u_prev_q_q;
  logic signed [   NF_W-1:0] v_prev_i_q;
  logic signed [   NF_W-1:0] v_prev_q_q;
  logic signed [   PS_W-1:0] p_i;
  logic signed [   PS_W-1:0] p_q;
  logic signed [   PS_W-1:0] q_i;
  logic signed [   PS_W-1:0] q_q;
  logic signed [ NSUM_W-1:0] s_i;
  logic signed [ NSUM_W-1:0] s_q;
  logic signed [ NSUM_W-1:0] t_i;
  logic signed [ NSUM_W-1:0] t_q;
  logic signed [   NF_W-1:0] v_i;
  logic signed [   NF_W-1:0] v_q;
  logic                      sat;
  // Gradient stage inputs
  logic                      g_valid_q;
  logic        [ NBLK_W-1:0] g_pos_q;
  logic                      g_eng_q;
  logic signed [   NF_W-1:0] g_v_i_q;
  logic signed [   NF_W-1:0] g_v_q_q;
  logic signed [   NF_W-1:0] g_u_i_q;
  logic signed [   NF_W-1:0] g_u_q_q;
  // Gradient stage
  logic signed [     NG_W:0] g;
  logic signed [  NGS_W-1:0] g_sum_q;
  logic signed [  NGS_W-1:0] g_tot;
  logic                      d_valid_q;
  logic signed [        1:0] d_q;

  assign step     = in_valid_i & run_i;
  assign first    = (in_pos_i == '0);

  // ------------------------------------------------------------------------------------------
  // Coefficient and engaged flag of the current block: the next-block values are taken by the
  // block's first sample (and used for it).
  // ------------------------------------------------------------------------------------------
  assign coef_use = first ? coef_next_q : coef_cur_q;
  assign eng_use  = first ? eng_next_i : eng_cur_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_cur_q <= 1'b0;
    end else if (!run_i) begin
      eng_cur_q <= 1'b0;
    end else if (step && first) begin
      eng_cur_q <= eng_next_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step && first) begin
      coef_cur_q <= coef_next_q;
    end
  end

  // ------------------------------------------------------------------------------------------
  // CORDIC CS(TH): nearest quarter turn, then 16 micro-rotations, two a cycle.
  // ------------------------------------------------------------------------------------------
  assign cs_ph = cs_theta_i[PHASE_W-1-:CS_PH_W];
  assign cs_qd = 2'((cs_ph + CS_PH_W'(1 << (CS_PH_W - 3))) >> (CS_PH_W - 2));
  assign cs_zr = cs_ph - {cs_qd, {(CS_PH_W - 2) {1'b0}}};

  always_comb begin
    int unsigned i0;
    i0 = 2 * 32'(cs_cnt_q);
    if (cs_z_q >= 0) begin
      cs_x1 = cs_x_q - (cs_y_q >>> i0);
      cs_y1 = cs_y_q + (cs_x_q >>> i0);
      cs_z1 = cs_z_q - cs_atan(i0);
    end else begin
      cs_x1 = cs_x_q + (cs_y_q >>> i0);
      cs_y1 = cs_y_q - (cs_x_q >>> i0);
      cs_z1 = cs_z_q + cs_atan(i0);
    end
    if (cs_z1 >= 0) begin
      cs_x2 = cs_x1 - (cs_y1 >>> (i0 + 1));
      cs_y2 = cs_y1 + (cs_x1 >>> (i0 + 1));
      cs_z2 = cs_z1 - cs_atan(i0 + 1);
    end else begin
      cs_x2 = cs_x1 + (cs_y1 >>> (i0 + 1));
      cs_y2 = cs_y1 - (cs_x1 >>> (i0 + 1));
      cs_z2 = cs_z1 + cs_atan(i0 + 1);
    end
  end

  // Final rounding of the two guard bits (the iterations are complete in x, y).
  assign cs_ai_w  = (cs_x_q + CS_W'(1 << (CS_GUARD - 1))) >>> CS_GUARD;
  assign cs_aq_w  = (cs_y_q + CS_W'(1 << (CS_GUARD - 1))) >>> CS_GUARD;
  assign cs_ai    = NCO_W'(cs_ai_w);
  assign cs_aq    = NCO_W'(cs_aq_w);
  assign cs_final = cs_busy_q && (cs_cnt_q == 4'(CS_STEPS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cs_busy_q <= 1'b0;
      cs_cnt_q  <= '0;
    end else if (cs_start_i) begin
      cs_busy_q <= 1'b1;
      cs_cnt_q  <= '0;
    end else if (cs_final) begin
      cs_busy_q <= 1'b0;
    end else if (cs_busy_q) begin
      cs_cnt_q <= cs_cnt_q + 4'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cs_start_i) begin
      cs_k_q <= cs_k_i;
      cs_z_q <= CS_Z_W'($signed(cs_zr));
      unique case (cs_qd)
        2'd0: begin
          cs_x_q <= CS_W'(CS_C);
          cs_y_q <= '0;
        end
        2'd1: begin
          cs_x_q <= '0;
          cs_y_q <= CS_W'(CS_C);
        end
        2'd2: begin
          cs_x_q <= -CS_W'(CS_C);
          cs_y_q <= '0;
        end
        default: begin
          cs_x_q <= '0;
          cs_y_q <= -CS_W'(CS_C);
        end
      endcase
    end else if (cs_busy_q && !cs_final) begin
      cs_x_q <= cs_x2;
      cs_y_q <= cs_y2;
      cs_z_q <= cs_z2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cs_final) begin
      coef_next_q.ai <= cs_ai;
      coef_next_q.aq <= cs_aq;
      coef_next_q.bi <= cs_ai - (cs_ai >>> cs_k_q);
      coef_next_q.bq <= cs_aq - (cs_aq >>> cs_k_q);
    end
  end

  assign cs_busy_o = cs_busy_q;

  // ------------------------------------------------------------------------------------------
  // Notch arithmetic (one cycle): p = a u[n-1], q = b v[n-1], one rounding, clamp.
  // ------------------------------------------------------------------------------------------
  always_comb begin
    p_i = mul(coef_use.ai, u_prev_i_q) - mul(coef_use.aq, u_prev_q_q);
    p_q = mul(coef_use.ai, u_prev_q_q) + mul(coef_use.aq, u_prev_i_q);
    q_i = mul(coef_use.bi, v_prev_i_q) - mul(coef_use.bq, v_prev_q_q);
    q_q = mul(coef_use.bi, v_prev_q_q) + mul(coef_use.bq, v_prev_i_q);
    // q - p depends on the state only; the sample adds last (the short path).
    s_i = (NSUM_W'(in_u_i_i) <<< NCOEF_ONE_SH) + (NSUM_W'(q_i) - NSUM_W'(p_i));
    s_q = (NSUM_W'(in_u_q_i) <<< NCOEF_ONE_SH) + (NSUM_W'(q_q) - NSUM_W'(p_q));
    t_i = (s_i + NSUM_W'(1 << (NCOEF_ONE_SH - 1))) >>> NCOEF_ONE_SH;
    t_q = (s_q + NSUM_W'(1 << (NCOEF_ONE_SH - 1))) >>> NCOEF_ONE_SH;
  end

  always_comb begin
    sat = 1'b0;
    if (t_i > NSUM_W'(V_MAX)) begin
      v_i = NF_W'(V_MAX);
      sat = 1'b1;
    end else if (t_i < NSUM_W'(V_MIN)) begin
      v_i = NF_W'(V_MIN);
      sat = 1'b1;
    end else begin
      v_i = NF_W'(t_i);
    end
    if (t_q > NSUM_W'(V_MAX)) begin
      v_q = NF_W'(V_MAX);
      sat = 1'b1;
    end else if (t_q < NSUM_W'(V_MIN)) begin
      v_q = NF_W'(V_MIN);
      sat = 1'b1;
    end else begin
      v_q = NF_W'(t_q);
    end
  end

  // Filter state: the previous input always; the previous output only while engaged.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u_prev_i_q <= '0;
      u_prev_q_q <= '0;
      v_prev_i_q <= '0;
      v_prev_q_q <= '0;
    end else if (!run_i) begin
      u_prev_i_q <= '0;
      u_prev_q_q <= '0;
      v_prev_i_q <= '0;
      v_prev_q_q <= '0;
    end else if (step) begin
      u_prev_i_q <= in_u_i_i;
      u_prev_q_q <= in_u_q_i;
      v_prev_i_q <= eng_use ? v_i : '0;
      v_prev_q_q <= eng_use ? v_q : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_valid_q <= 1'b0;
    end else begin
      g_valid_q <= step;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      g_pos_q <= in_pos_i;
      g_eng_q <= eng_use;
      g_v_i_q <= v_i;
      g_v_q_q <= v_q;
      g_u_i_q <= in_u_i_i;
      g_u_q_q <= in_u_q_i;
    end
  end

  assign out_u_i_o = eng_use ? v_i : in_u_i_i;
  assign out_u_q_o = eng_use ? v_q : in_u_q_i;
  assign out_sat_o = step & eng_use & sat;

  // ------------------------------------------------------------------------------------------
  // Gradient: g = vQ uI - vI uQ while engaged (the notch's own input u, not the delayed and
  // rotated one, so that signals far from the zero hardly bias it), summed over the block;
  // sign at its last sample.
  // ------------------------------------------------------------------------------------------
  always_comb begin
    g = '0;
    if (g_eng_q) begin
      g = (NG_W + 1)'($signed(NG_W'(g_v_q_q)) * $signed(NG_W'(g_u_i_q))) -
          (NG_W + 1)'($signed(NG_W'(g_v_i_q)) * $signed(NG_W'(g_u_q_q)));
    end
    g_tot = ((g_pos_q == '0) ? '0 : g_sum_q) + NGS_W'(g);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_sum_q   <= '0;
      d_valid_q <= 1'b0;
      d_q       <= '0;
    end else if (!run_i) begin
      g_sum_q   <= '0;
      d_valid_q <= 1'b0;
      d_q       <= '0;
    end else begin
      d_valid_q <= g_valid_q && (g_pos_q == POS_LAST);
      if (g_valid_q) begin
        g_sum_q <= g_tot;
        if (g_pos_q == POS_LAST) begin
          d_q <= (g_tot > 0) ? 2'sd1 : ((g_tot < 0) ? -2'sd1 : 2'sd0);
        end
      end
    end
  end

  assign d_valid_o = d_valid_q;
  assign d_o       = d_q;

  // The rounded sum's upper bits are range-checked only (assertion below); the rounded CORDIC
  // outputs' upper bits are sign copies (|a| <= 65540); TH's low bits are below CS's phase.
  logic unused_msb;
  assign unused_msb = ^{cs_theta_i[PHASE_W-CS_PH_W-1:0], t_i[NSUM_W-1:T_W], t_q[NSUM_W-1:T_W],
                        cs_ai_w[CS_W-1:NCO_W], cs_aq_w[CS_W-1:NCO_W]};

  // Assertions
`ifndef SYNTHESIS
  a_cs_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cs_start_i |-> !cs_busy_q)
  else $error("acg_fe_notch: coefficient requested while the CORDIC runs");

  // The coefficient of a block is complete before the block's first sample takes it.
  a_cs_ready_at_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (step && first) |-> !cs_busy_q)
  else $error("acg_fe_notch: block started before its coefficient was computed");

  a_t_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step |-> ((t_i < (1 <<< (T_W - 1))) && (t_i >= -(1 <<< (T_W - 1))) &&
                (t_q < (1 <<< (T_W - 1))) && (t_q >= -(1 <<< (T_W - 1)))))
  else $error("acg_fe_notch: rounded sum beyond its bound");

  a_state_zero_disengaged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (step && !eng_use) |=> ((v_prev_i_q == '0) && (v_prev_q_q == '0)))
  else $error("acg_fe_notch: state of a disengaged notch is not 0");
`endif

endmodule
