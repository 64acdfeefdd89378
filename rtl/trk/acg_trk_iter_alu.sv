// acg_trk_iter_alu: shared arithmetic of the loop engine's iterative form.
// Function: one 17 x 17 signed multiplier with its product registered (with the shift of the
//   coefficient or partial product), one left shifter T = product << S into 64 bits
//   (registered), and one adder with its accumulator. The adder has an upper half of 36 bits
//   and a lower half of 32 bits; a 64-bit term adds in both halves with the lower half's carry
//   kept and added to the upper half in the next step (the split accumulators of the pipelined
//   filters), and a step with B = 0 resolves it. A 32/33-bit term adds in the upper half only
//   (lower half 0), so a 64-bit term whose value is x << 32 is that term in the upper half.
//   sat_o is sat_64 of the resolved accumulator (sat_32 in its upper 32 bits for 32/33-bit
//   results). Operand selection and the forcing of B to 0 under holds and overrides follow the
//   step of acg_trk_iter (acg_trk_pkg::iter_step).
// Latency: product one cycle after its operands, T one cycle after the product, the
//   accumulator one cycle after its step.
// Handshakes: none (fixed schedule).
module acg_trk_iter_alu (
    // Clock and reset
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Step of the micro-sequence
    input  acg_trk_pkg::acg_trk_step_t             step_i,
    // Slot words (read data, held between reads)
    input  acg_trk_pkg::acg_trk_slot_filt_t        filt_i,
    input  acg_trk_pkg::acg_trk_slot_code_t        code_i,
    input  acg_trk_pkg::acg_trk_slot_out_t         out_i,
    input  acg_trk_pkg::acg_trk_slot_cf_t          cf_i,
    input  acg_trk_pkg::acg_trk_slot_cd_t          cd_i,
    // Discriminator values
    input  logic signed                     [15:0] e_p_i,
    input  logic signed                     [15:0] e_f_i,
    input  logic signed                     [16:0] dd_i,
    input  logic signed                     [10:0] fa_i,
    input  logic signed                     [10:0] fb_i,
    input  logic signed                     [10:0] fc_i,
    input  logic signed                     [10:0] fd_i,
    input  logic                            [25:0] me_i,
    input  logic                            [25:0] ml_i,
    // Result registers read as operands
    input  logic signed                     [63:0] a_new_i,
    input  logic signed                     [63:0] v_mid_i,
    input  logic signed                     [31:0] fl_i,
    input  logic signed                     [31:0] fw_next_i,
    input  logic signed                     [32:0] fd_q_i,
    input  logic signed                     [29:0] caid_i,
    // Accumulator and its clamp
    output logic signed                     [35:0] acc_hi_o,
    output logic                            [31:0] acc_lo_o,
    output logic signed                     [63:0] sat_o
);

  import acg_trk_pkg::*;

  localparam int unsigned HI_W = 36;
  localparam int unsigned LO_W = 32;
  localparam int unsigned OP_W = 17;
  localparam int unsigned P_W = 2 * OP_W;

  typedef logic signed [OP_W-1:0] op_t;
  typedef logic signed [P_W-1:0] prod_t;

  // B term: upper half (36 bits, sign-extended) and lower half
  typedef struct packed {
    logic signed [HI_W-1:0] hi;
    logic [LO_W-1:0]        lo;
  } term_t;

  function automatic term_t t64(logic signed [63:0] x);
    term_t t;
    t.hi = HI_W'($signed(x[63:32]));
    t.lo = x[31:0];
    return t;
  endfunction

  function automatic term_t t32(logic signed [32:0] x);
    term_t t;
    t.hi = HI_W'(x);
    t.lo = '0;
    return t;
  endfunction

  function automatic op_t coef_m(logic [15:0] m);
    return op_t'($signed(m));
  endfunction

  // ------------------------------------------------------------------------------------------
  // Multiplier: operands, product and the shift that goes with it
  // ------------------------------------------------------------------------------------------
  op_t         mul_a;
  op_t         mul_b;
  logic  [4:0] mul_s;
  prod_t       prod_q;
  logic  [4:0] prod_s_q;
  logic        alt;
  logic        hold_car;
  logic        hold_code;

  always_comb begin
    unique case (step_i.mul_a)
      MA_EP:   mul_a = filt_i.pll_en ? op_t'(e_p_i) : '0;
      MA_EF:   mul_a = op_t'(e_f_i);
      MA_DD:   mul_a = op_t'(dd_i);
      MA_FA:   mul_a = op_t'(fa_i);
      MA_FB:   mul_a = op_t'(fb_i);
      MA_FC:   mul_a = op_t'(fc_i);
      MA_FDL:  mul_a = op_t'({1'b0, fd_q_i[15:0]});
      MA_FDH:  mul_a = op_t'(fd_q_i[32:16]);
      default: mul_a = '0;
    endcase
  end

  always_comb begin
    mul_s = '0;
    unique case (step_i.mul_b)
      MB_KP1:  {mul_b, mul_s} = {coef_m(filt_i.kp1.m), filt_i.kp1.s};
      MB_KP2:  {mul_b, mul_s} = {coef_m(filt_i.kp2.m), filt_i.kp2.s};
      MB_KP3:  {mul_b, mul_s} = {coef_m(filt_i.kp3.m), filt_i.kp3.s};
      MB_KF1:  {mul_b, mul_s} = {coef_m(filt_i.kf1.m), filt_i.kf1.s};
      MB_KF2:  {mul_b, mul_s} = {coef_m(filt_i.kf2.m), filt_i.kf2.s};
      MB_KD1:  {mul_b, mul_s} = {coef_m(code_i.kd1.m), code_i.kd1.s};
      MB_KD2:  {mul_b, mul_s} = {coef_m(code_i.kd2.m), code_i.kd2.s};
      MB_FB:   mul_b = op_t'(fb_i);
      MB_FC:   mul_b = op_t'(fc_i);
      MB_FD:   mul_b = op_t'(fd_i);
      // Partial products of fd x CAR_AID: fd = fd[32:16] 2^16 + fd[15:0], CAR_AID =
      // CAR_AID[23:12] 2^12 + CAR_AID[11:0].
      MB_CAL: begin
        mul_b = op_t'({1'b0, out_i.car_aid[11:0]});
        mul_s = (step_i.mul_a == MA_FDH) ? 5'd16 : 5'd0;
      end
      MB_CAH: begin
        mul_b = op_t'({1'b0, out_i.car_aid[23:12]});
        mul_s = (step_i.mul_a == MA_FDH) ? 5'd28 : 5'd12;
      end
      default: mul_b = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (step_i.mul_a != MA_NONE) begin
      prod_q   <= mul_a * mul_b;
      prod_s_q <= mul_s;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Shifter: T = product << S (exact: |product| < 2^32, S <= 31)
  // ------------------------------------------------------------------------------------------
  logic signed [63:0] t_q;

  always_ff @(posedge clk_i) begin
    if (step_i.shl) begin
      t_q <= 64'(prod_q) <<< prod_s_q;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Adder
  // ------------------------------------------------------------------------------------------
  term_t                  b;
  logic                   b_sub;
  logic                   b_zero;
  logic                   lo_cin;
  logic signed [HI_W-1:0] a_hi;
  logic        [LO_W-1:0] a_lo;
  logic signed [HI_W-1:0] acc_hi_q;
  logic        [LO_W-1:0] acc_lo_q;
  logic                   acc_c_q;
  logic                   hi_cin;
  logic        [  LO_W:0] lo_sum;
  logic signed [HI_W-1:0] hi_sum;
  logic signed [    63:0] sat;

  // Override of the carrier loop (not with RESUME or OVERRUN, which keep the state): v_mid is
  // sat_32(CARR_FW_HOST - aid) << 32 (its lower half cleared by acg_trk_iter).
  assign hold_car  = filt_i.ovr_carr | filt_i.hold;
  assign alt       = filt_i.ovr_carr & ~filt_i.hold;
  assign hold_code = code_i.ovr_code | code_i.hold;

  // B source: a 64-bit term (both halves) or a 32/33-bit term (upper half).
  logic               src_is64;
  logic signed [63:0] src64;
  logic signed [32:0] src32;

  always_comb begin
    b_sub    = step_i.add_sub;
    src_is64 = 1'b1;
    src64    = '0;
    src32    = '0;
    unique case (step_i.add_b)
      AB_T:       src64 = t_q;
      AB_A:       src64 = filt_i.a;
      AB_V_ALT: begin
        if (alt) begin
          src_is64 = 1'b0;
          src32    = 33'($signed(filt_i.carr_fw_host));
        end else begin
          src64 = filt_i.v;
        end
      end
      AB_ADFW: begin
        // AID_DFW << 16; -aid under the override; 0 under RESUME and OVERRUN (below)
        if (alt) begin
          src_is64 = 1'b0;
          src32    = 33'($signed(filt_i.aid));
          b_sub    = 1'b1;
        end else begin
          src64 = 64'($signed(filt_i.aid_dfw)) <<< 16;
        end
      end
      AB_ANEW:    src64 = a_new_i;
      AB_VMID:    src64 = v_mid_i;
      AB_V:       src64 = filt_i.v;
      AB_CI:      src64 = code_i.ci;
      AB_VMID_WB: src64 = cf_i.v_mid;
      default:    src_is64 = 1'b0;
    endcase
    unique case (step_i.add_b)
      AB_MULQ:   src32 = 33'(prod_q);
      AB_ME:     src32 = 33'(me_i);
      AB_ML:     src32 = 33'(ml_i);
      AB_FWL:    src32 = 33'(cf_i.fw_loop);
      AB_AID_WB: src32 = 33'(out_i.aid);
      AB_FL:     src32 = 33'(fl_i);
      AB_FWN:    src32 = 33'(fw_next_i);
      AB_IFFW:   src32 = 33'($signed(out_i.if_fw));
      AB_CAID:   src32 = 33'(caid_i);
      AB_NOM:    src32 = {1'b0, out_i.code_step_nom};
      AB_CORR:   src32 = 33'(cd_i.code_corr);
      default:   ;
    endcase
  end

  // Forcing to 0 under holds and overrides; B >>> 1 (64-bit terms).
  always_comb begin
    unique case (step_i.add_gate)
      AG_CODE: b_zero = hold_code;
      AG_CAR:  b_zero = hold_car;
      default: b_zero = (step_i.add_b == AB_ADFW) && filt_i.hold;
    endcase
    if (src_is64) begin
      b = t64(step_i.add_shr1 ? (src64 >>> 1) : src64);
    end else begin
      b = t32(src32);
    end
    if (b_zero) begin
      b = '0;
    end
  end

  always_comb begin
    unique case (step_i.add_cin)
      AC_A:    lo_cin = filt_i.a[0] & a_new_i[0];
      AC_V:    lo_cin = filt_i.v[0] & v_mid_i[0];
      default: lo_cin = 1'b0;
    endcase
    lo_cin = lo_cin & ~b_zero;
  end

  // Operand A: 0, the accumulator, or its clamp (after a resolving step).
  always_comb begin
    unique case (step_i.add_a)
      AA_ACC: begin
        a_hi = acc_hi_q;
        a_lo = acc_lo_q;
      end
      AA_SAT: begin
        a_hi = HI_W'($signed(sat[63:32]));
        a_lo = sat[31:0];
      end
      default: begin
        a_hi = '0;
        a_lo = '0;
      end
    endcase
  end

  // A subtraction is of a 32/33-bit term (upper half only): A - B = A + ~B + 1. A 64-bit term
  // takes the carry kept from the previous step's lower half (0 after a load or a 32-bit step).
  assign hi_cin = b_sub | ((step_i.add_a == AA_ACC) & acc_c_q);
  assign lo_sum = (LO_W + 1)'(a_lo) + (LO_W + 1)'(b.lo) + (LO_W + 1)'(lo_cin);
  assign hi_sum = a_hi + (b_sub ? ~b.hi : b.hi) + HI_W'(hi_cin);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_c_q <= 1'b0;
    end else if (step_i.add) begin
      acc_c_q <= lo_sum[LO_W];
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i.add) begin
      acc_hi_q <= hi_sum;
      acc_lo_q <= lo_sum[LO_W-1:0];
    end
  end

  // sat_64 of the accumulator (its carry resolved): the upper half clamped to 32 bits signed.
  always_comb begin
    sat = {acc_hi_q[31:0], acc_lo_q};
    if ((acc_hi_q[35:31] != '0) && (acc_hi_q[35:31] != '1)) begin
      sat = acc_hi_q[35] ? {1'b1, 63'd0} : {1'b0, {63{1'b1}}};
    end
  end

  // The step and the slot words carry every unit's fields; this module reads its own.
  logic unused_in;
  assign unused_in = ^{step_i, code_i, out_i, cf_i, cd_i};

  assign acc_hi_o  = acc_hi_q;
  assign acc_lo_o  = acc_lo_q;
  assign sat_o     = sat;

  // Assertions
`ifndef SYNTHESIS
  // The clamp is read only with the carry resolved.
  a_sat_resolved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (step_i.add && (step_i.add_a == AA_SAT)) |-> !acc_c_q)
  else $error("acg_trk_iter_alu: clamp of an accumulator with a pending carry");

  a_sub_short :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (step_i.add && b_sub) |-> (b.lo == '0))
  else $error("acg_trk_iter_alu: subtraction of a 64-bit term");
`endif

endmodule
