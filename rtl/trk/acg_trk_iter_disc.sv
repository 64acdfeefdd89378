// acg_trk_iter_disc: discriminators of the loop engine's iterative form.
// Function: the normalizations, CORDIC inputs and outputs and the divider of acg_trk_disc,
//   one operation a step (acg_trk_pkg::iter_step): a 33-bit negation unit gives the
//   magnitudes (ORed into the norm_24 and norm_11 groups), the Costas fold and the FLL fold;
//   one leading-zero count gives the block shifts; two arithmetic right shifters give the
//   CORDIC inputs (early, late, Costas) and the FLL values a, b, c, d. One acg_cordic_iter
//   takes the four vectors per message (early, late, Costas, FLL), one acg_div_iter the
//   division (mE - mL) / (mE + mL); the FLL products, cross, dot and the divider operands are
//   formed in acg_trk_iter_alu. E_P = 0 for a (0, 0) Costas input; E_F = 0 without FLL valid
//   or for a (0, 0) input; D = 0 for a zero denominator, dd = 0 without DLL_EN.
// Latency: per step (k = cycles after the issue): CORDIC results at k = 24 (mE), 41 (mL),
//   58 (E_P), 75 (E_F); D at k = 64; each held until the next message's.
// Handshakes: none (fixed schedule); the discriminator word is valid from k = 1 to 96.
module acg_trk_iter_disc (
    // Clock and reset
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Step of the micro-sequence
    input  acg_trk_pkg::acg_trk_step_t             step_i,
    // Discriminator word (read data, held between reads)
    input  acg_trk_pkg::acg_trk_disc_word_t        dw_i,
    // Accumulator upper half (dot, cross, divider operands)
    input  logic signed                     [35:0] acc_hi_i,
    // Discriminator values
    output logic signed                     [15:0] e_p_o,
    output logic signed                     [15:0] e_f_o,
    output logic                                   fll_valid_o,
    output logic signed                     [16:0] d_o,
    output logic signed                     [16:0] dd_o,
    output logic signed                     [10:0] fa_o,
    output logic signed                     [10:0] fb_o,
    output logic signed                     [10:0] fc_o,
    output logic signed                     [10:0] fd_o,
    output logic                            [25:0] me_o,
    output logic                            [25:0] ml_o
);

  import acg_trk_pkg::*;

  localparam int unsigned IN_W = 24;  // CORDIC input width
  localparam int unsigned MAG_W = IN_W + 2;
  localparam int unsigned PH_W = 16;
  localparam int unsigned NORM_C = 24;  // norm_24: Costas, early and late
  localparam int unsigned NORM_F = 11;  // norm_11: FLL
  localparam int unsigned DIV_W = MAG_W + 1;
  localparam int unsigned V_W = 33;  // negation unit and shifter width

  typedef enum logic [1:0] {
    CK_EARLY  = 2'd0,
    CK_LATE   = 2'd1,
    CK_COSTAS = 2'd2,
    CK_FLL    = 2'd3
  } ckind_e;

  typedef struct packed {
    ckind_e kind;
    logic   zero;  // (0, 0) input: phase replaced by 0
  } ctag_t;

  // Shift of norm_N from the OR of the magnitudes: max(0, bitlen - (N - 1)).
  function automatic logic [4:0] norm_shift(logic [5:0] lzc, int unsigned n);
    logic [5:0] bitlen;
    bitlen = 6'd32 - lzc;
    return (bitlen > 6'(n - 1)) ? 5'(bitlen - 6'(n - 1)) : 5'd0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Negation unit: magnitudes (ORed into the groups), the Costas fold, the FLL fold
  // ------------------------------------------------------------------------------------------
  logic signed [V_W-1:0] neg_src;
  logic                  neg_do;
  logic signed [V_W-1:0] neg_res;
  logic        [   31:0] or_a_q;  // early/late group, then the Costas group
  logic        [   31:0] or_f_q;  // FLL group
  logic signed [V_W-1:0] cx_q;  // Costas x (|I_P|), then FLL dot
  logic signed [V_W-1:0] cy_q;  // Costas y (sign(I_P) Q_P), then FLL cross
  logic                  fold_neg_q;
  logic signed [V_W-1:0] acc_v;

  // dot and cross lie within +-2^22 (fold_range), so 33 bits of the upper half hold them.
  assign acc_v = V_W'(acc_hi_i);

  always_comb begin
    unique case (step_i.neg)
      NG_IE:    neg_src = V_W'(dw_i.i_e);
      NG_QE:    neg_src = V_W'(dw_i.q_e);
      NG_IL:    neg_src = V_W'(dw_i.i_l);
      NG_QL:    neg_src = V_W'(dw_i.q_l);
      NG_IP:    neg_src = V_W'(dw_i.i_p);
      NG_QPF:   neg_src = V_W'(dw_i.q_p);
      NG_QP:    neg_src = V_W'(dw_i.q_p);
      NG_PI:    neg_src = V_W'(dw_i.prev_i);
      NG_PQ:    neg_src = V_W'(dw_i.prev_q);
      NG_DOT:   neg_src = acc_v;
      NG_CROSS: neg_src = acc_v;
      default:  neg_src = '0;
    endcase
    unique case (step_i.neg)
      NG_QPF:   neg_do = dw_i.i_p[31];
      NG_DOT:   neg_do = dw_i.fll_fold & acc_v[V_W-1];
      NG_CROSS: neg_do = fold_neg_q;
      default:  neg_do = neg_src[V_W-1];
    endcase
  end

  assign neg_res = neg_do ? -neg_src : neg_src;

  always_ff @(posedge clk_i) begin
    unique case (step_i.neg)
      NG_IE, NG_IP:               or_a_q <= neg_res[31:0];
      NG_QE, NG_IL, NG_QL, NG_QP: or_a_q <= or_a_q | neg_res[31:0];
      default:                    ;
    endcase
  end

  always_ff @(posedge clk_i) begin
    unique case (step_i.neg)
      NG_IP:               or_f_q <= neg_res[31:0];
      NG_QP, NG_PI, NG_PQ: or_f_q <= or_f_q | neg_res[31:0];
      default:             ;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if ((step_i.neg == NG_IP) || (step_i.neg == NG_DOT)) begin
      cx_q <= neg_res;
    end
    if ((step_i.neg == NG_QPF) || (step_i.neg == NG_CROSS)) begin
      cy_q <= neg_res;
    end
    if (step_i.neg == NG_DOT) begin
      fold_neg_q <= neg_do;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Block shifts: one leading-zero count on the group's OR
  // ------------------------------------------------------------------------------------------
  logic [5:0] lzc;
  logic       unused_lzc_empty;
  logic [4:0] sh_el_q;
  logic [4:0] sh_c_q;
  logic [4:0] sh_f_q;

  acg_lzc #(
      .WIDTH(32)
  ) u_lzc (
      .in_i   ((step_i.lzc == LZ_F) ? or_f_q : or_a_q),
      .cnt_o  (lzc),
      .empty_o(unused_lzc_empty)
  );

  always_ff @(posedge clk_i) begin
    unique case (step_i.lzc)
      LZ_EL:   sh_el_q <= norm_shift(lzc, NORM_C);
      LZ_C:    sh_c_q <= norm_shift(lzc, NORM_C);
      LZ_F:    sh_f_q <= norm_shift(lzc, NORM_F);
      default: ;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Right shifters (floor): CORDIC inputs and the FLL values a, b, c, d
  // ------------------------------------------------------------------------------------------
  logic signed [   V_W-1:0] shx_in;
  logic signed [   V_W-1:0] shy_in;
  logic        [       4:0] sh;
  logic signed [   V_W-1:0] shx;
  logic signed [   V_W-1:0] shy;
  logic signed [NORM_F-1:0] fa_q;
  logic signed [NORM_F-1:0] fb_q;
  logic signed [NORM_F-1:0] fc_q;
  logic signed [NORM_F-1:0] fd_q;

  always_comb begin
    shx_in = cx_q;
    shy_in = cy_q;
    sh     = '0;
    unique case (step_i.shr)
      SR_E:    {shx_in, shy_in, sh} = {V_W'(dw_i.i_e), V_W'(dw_i.q_e), sh_el_q};
      SR_L:    {shx_in, shy_in, sh} = {V_W'(dw_i.i_l), V_W'(dw_i.q_l), sh_el_q};
      SR_C:    sh = sh_c_q;
      SR_AB:   {shx_in, shy_in, sh} = {V_W'(dw_i.prev_i), V_W'(dw_i.prev_q), sh_f_q};
      SR_CD:   {shx_in, shy_in, sh} = {V_W'(dw_i.i_p), V_W'(dw_i.q_p), sh_f_q};
      default: ;
    endcase
  end

  assign shx = shx_in >>> sh;
  assign shy = shy_in >>> sh;

  // The shifted values fit their widths (24 bits CORDIC, 11 bits FLL) by the shift rule.
  logic unused_sh_hi;
  assign unused_sh_hi = ^{shx[V_W-1:IN_W], shy[V_W-1:IN_W]};

  always_ff @(posedge clk_i) begin
    if (step_i.shr == SR_AB) begin
      fa_q <= NORM_F'(shx);
      fb_q <= NORM_F'(shy);
    end
    if (step_i.shr == SR_CD) begin
      fc_q <= NORM_F'(shx);
      fd_q <= NORM_F'(shy);
    end
  end

  // ------------------------------------------------------------------------------------------
  // CORDIC: one vector per start; results by kind
  // ------------------------------------------------------------------------------------------
  logic                    cin_valid;
  logic                    cin_ready;
  logic signed [ IN_W-1:0] cin_x;
  logic signed [ IN_W-1:0] cin_y;
  ctag_t                   cin_tag;
  logic                    cout_valid;
  logic        [MAG_W-1:0] cout_mag;
  logic signed [ PH_W-1:0] cout_phase;
  ctag_t                   cout_tag;
  logic        [MAG_W-1:0] me_q;
  logic        [MAG_W-1:0] ml_q;
  logic signed [ PH_W-1:0] e_p_q;
  logic signed [ PH_W-1:0] e_f_q;
  logic                    fll_valid_q;

  assign cin_x     = IN_W'(shx);
  assign cin_y     = IN_W'(shy);
  assign cin_valid = step_i.shr inside {SR_E, SR_L, SR_C, SR_F};

  always_comb begin
    cin_tag      = '0;
    cin_tag.zero = (cin_x == '0) && (cin_y == '0);
    unique case (step_i.shr)
      SR_L:    cin_tag.kind = CK_LATE;
      SR_C:    cin_tag.kind = CK_COSTAS;
      SR_F:    cin_tag.kind = CK_FLL;
      default: cin_tag.kind = CK_EARLY;
    endcase
  end

  acg_cordic_iter #(
      .IN_W (IN_W),
      .ITER (16),
      .PH_W (PH_W),
      .GUARD(2),
      .tag_t(ctag_t)
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cin_valid),
      .ready_o(cin_ready),
      .x_i    (cin_x),
      .y_i    (cin_y),
      .tag_i  (cin_tag),
      .valid_o(cout_valid),
      .mag_o  (cout_mag),
      .phase_o(cout_phase),
      .tag_o  (cout_tag)
  );

  always_ff @(posedge clk_i) begin
    if (cout_valid) begin
      unique case (cout_tag.kind)
        CK_EARLY:  me_q <= cout_mag;
        CK_LATE:   ml_q <= cout_mag;
        CK_COSTAS: e_p_q <= cout_tag.zero ? '0 : cout_phase;
        CK_FLL: begin
          e_f_q       <= (cout_tag.zero || !dw_i.fll_valid) ? '0 : cout_phase;
          fll_valid_q <= dw_i.fll_valid;
        end
        default:   ;
      endcase
    end
  end

  // ------------------------------------------------------------------------------------------
  // Divider: den = mE + mL registered at IK_DEN, num = mE - mL in the accumulator at the start
  // ------------------------------------------------------------------------------------------
  logic        [DIV_W-1:0] den_q;
  logic                    dout_valid;
  logic signed [     16:0] dout_quo;
  logic                    dout_dz;
  logic                    unused_div_sat;
  logic                    unused_div_tag;

  always_ff @(posedge clk_i) begin
    if (step_i.rdst == RD_DEN) begin
      den_q <= DIV_W'(acc_hi_i);
    end
  end

  acg_div_iter #(
      .NUM_W(DIV_W),
      .DEN_W(DIV_W),
      .Q_W  (17),
      .FRAC (15),
      .II   (ITER_P),
      .tag_t(logic)
  ) u_div (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (step_i.div),
      .num_i        (DIV_W'(acc_hi_i)),
      .den_i        (den_q),
      .tag_i        (1'b0),
      .valid_o      (dout_valid),
      .quo_o        (dout_quo),
      .sat_o        (unused_div_sat),
      .div_by_zero_o(dout_dz),
      .tag_o        (unused_div_tag)
  );

  // The step carries the controls of every unit; this module reads those of its own.
  logic unused_step;
  assign unused_step = ^step_i;

  assign e_p_o       = e_p_q;
  assign e_f_o       = e_f_q;
  assign fll_valid_o = fll_valid_q;
  // D is reported whatever DLL_EN; the code filter takes 0 instead of D without DLL_EN.
  assign d_o         = dout_dz ? '0 : dout_quo;
  assign dd_o        = dw_i.dll_en ? d_o : '0;
  assign fa_o        = fa_q;
  assign fb_o        = fb_q;
  assign fc_o        = fc_q;
  assign fd_o        = fd_q;
  assign me_o        = me_q;
  assign ml_o        = ml_q;

  // Assertions
`ifndef SYNTHESIS
  a_cordic_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cin_valid |-> cin_ready)
  else $error("acg_trk_iter_disc: CORDIC start while it runs");

  a_fold_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (step_i.neg inside {NG_DOT, NG_CROSS}) |->
      ((acc_hi_i >= -36'sd4194304) && (acc_hi_i <= 36'sd4194304)))
  else $error("acg_trk_iter_disc: dot or cross outside +-2^22");

  a_den_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (step_i.rdst == RD_DEN) |-> (acc_hi_i[35:DIV_W] == '0))
  else $error("acg_trk_iter_disc: divider denominator wider than 27 bits");

  // Cover points
  cp_cordic_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cin_valid && cin_tag.zero);

  cp_fll_fold :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (step_i.neg == NG_DOT) && neg_do);

  cp_dll_den_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dout_valid && dout_dz);
`endif

endmodule
