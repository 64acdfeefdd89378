// acg_trk_disc: discriminators of the tracking-loop engine.
// Function: per issued message: Costas phase E_P = atan2 of the prompt folded into the
//   right half-plane, after norm_24; cross-dot FLL E_F = atan2(cross, dot) of norm_11 of the
//   previous and present prompts (folded for data channels); normalized early-minus-late
//   envelope D = (mE - mL) / (mE + mL), Q1.15, with one norm_24 shift for the four early and
//   late sums. One acg_cordic_vec (inputs early, late, Costas, FLL at k = 3 .. 6) and one
//   acg_div_iter. (0, 0) CORDIC inputs give phase 0; a zero denominator gives D = 0; D = 0
//   without DLL_EN; E_F = 0 without fll_valid_i (FLL_EN with a valid previous prompt).
// Latency (k = cycles after valid_i): k = 0 magnitudes and fold registered; k = 1 shift
//   amounts (OR of magnitudes, leading-zero count); k = 2 normalization; k = 3 FLL products;
//   k = 4 cross, dot, fold. mE at k = 20, divider operands at 21, e_p_o from k = 23, e_f_o
//   and fll_valid_o from k = 24, each held for at least 8 cycles; d_o with d_valid_o at
//   k = 41 (divider latency 19).
// Handshakes: valid only; valid_i at most once every 8 cycles (asserted).
module acg_trk_disc (
    // Clock and reset
    input  logic               clk_i,
    input  logic               rst_ni,
    // Issued message (cycle k = 0)
    input  logic               valid_i,
    input  logic signed [31:0] i_p_i,
    input  logic signed [31:0] q_p_i,
    input  logic signed [31:0] i_e_i,
    input  logic signed [31:0] q_e_i,
    input  logic signed [31:0] i_l_i,
    input  logic signed [31:0] q_l_i,
    input  logic signed [31:0] prev_i_i,
    input  logic signed [31:0] prev_q_i,
    input  logic               fll_valid_i,
    input  logic               fll_fold_i,
    input  logic               dll_en_i,
    // Phase discriminators (held registers)
    output logic signed [15:0] e_p_o,
    output logic signed [15:0] e_f_o,
    output logic               fll_valid_o,
    // DLL discriminator
    output logic               d_valid_o,
    output logic signed [16:0] d_o,
    output logic signed [16:0] d_loop_o
);

  import acg_trk_pkg::TRK_II;

  localparam int unsigned IN_W = 24;  // CORDIC input width
  localparam int unsigned MAG_W = IN_W + 2;
  localparam int unsigned PH_W = 16;
  localparam int unsigned NORM_C = 24;  // norm_24: Costas, early and late
  localparam int unsigned NORM_F = 11;  // norm_11: FLL
  localparam int unsigned DIV_W = MAG_W + 1;

  typedef enum logic [1:0] {
    CIN_COSTAS = 2'd0,
    CIN_EARLY  = 2'd1,
    CIN_LATE   = 2'd2,
    CIN_FLL    = 2'd3
  } cin_kind_e;

  typedef struct packed {
    cin_kind_e kind;
    logic      zero;  // (0, 0) input: phase replaced by 0
    logic      flag;  // FLL: fll_valid; late: DLL_EN
  } cin_tag_t;

  typedef struct packed {logic dll_en;} div_tag_t;

  // Magnitude of a 32-bit signed value (|-2^31| = 2^31 fits 32 bits unsigned).
  function automatic logic [31:0] mag32(logic signed [31:0] v);
    return v[31] ? 32'(-v) : 32'(v);
  endfunction

  // Shift of norm_N from the OR of the magnitudes: max(0, bitlen - (N - 1)).
  function automatic logic [4:0] norm_shift(logic [5:0] lzc, int unsigned n);
    logic [5:0] bitlen;
    bitlen = 6'd32 - lzc;
    return (bitlen > 6'(n - 1)) ? 5'(bitlen - 6'(n - 1)) : 5'd0;
  endfunction

  // Valid of the stages k = 1 .. 6 (vld_q[k] high in cycle k).
  logic        [       6:1] vld_q;

  // k = 0 -> 1: magnitudes and the Costas fold
  logic signed [      32:0] c_x_q;
  logic signed [      32:0] c_y_q;
  logic        [      31:0] c_or_q;
  logic signed [      31:0] el_q             [4];
  logic        [      31:0] el_or_q;
  logic signed [      31:0] f_q              [4];
  logic        [      31:0] f_or_q;
  logic                     fll_valid_q1;
  logic                     fll_fold_q1;
  logic                     dll_en_q1;

  // k = 1 -> 2: shift amounts
  logic        [       5:0] c_lzc;
  logic        [       5:0] el_lzc;
  logic        [       5:0] f_lzc;
  logic        [       4:0] c_sh_q;
  logic        [       4:0] el_sh_q;
  logic        [       4:0] f_sh_q;

  // k = 2 -> 3: normalized values
  logic signed [  IN_W-1:0] cx_n_q;
  logic signed [  IN_W-1:0] cy_n_q;
  logic signed [  IN_W-1:0] el_n_q           [4];
  logic signed [NORM_F-1:0] f_n_q            [4];
  logic                     fll_valid_q3;
  logic                     fll_fold_q3;
  logic                     dll_en_q3;

  // k = 3 -> 4: FLL products; k = 4 -> 5: cross and dot
  logic signed [      21:0] p_ad_q;
  logic signed [      21:0] p_cb_q;
  logic signed [      21:0] p_ac_q;
  logic signed [      21:0] p_bd_q;
  logic signed [      22:0] cross_p;
  logic signed [      22:0] dot_p;
  logic signed [      22:0] cross_q;
  logic signed [      22:0] dot_q;

  // CORDIC
  logic                     cin_valid;
  logic signed [  IN_W-1:0] cin_x;
  logic signed [  IN_W-1:0] cin_y;
  cin_tag_t                 cin_tag;
  logic                     cout_valid;
  logic        [ MAG_W-1:0] cout_mag;
  logic signed [  PH_W-1:0] cout_phase;
  cin_tag_t                 cout_tag;

  // Unused flags of the common cells (the zero cases are handled by the shift rule)
  logic        [       2:0] unused_lzc_empty;
  logic                     unused_div_sat;

  // Results
  logic signed [  PH_W-1:0] e_p_q;
  logic signed [  PH_W-1:0] e_f_q;
  logic                     fll_valid_q;
  logic        [ MAG_W-1:0] m_e_q;
  logic                     div_valid_q;
  logic signed [ DIV_W-1:0] div_num_q;
  logic        [ DIV_W-1:0] div_den_q;
  div_tag_t                 div_tag_q;
  logic                     dout_valid;
  logic signed [      16:0] dout_quo;
  logic                     dout_dz;
  div_tag_t                 dout_tag;

  // ------------------------------------------------------------------------------------------
  // Stage valids
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vld_q <= '0;
    end else begin
      vld_q <= {vld_q[5:1], valid_i};
    end
  end

  // ------------------------------------------------------------------------------------------
  // k = 0: Costas fold x = |I_P|, y = sign(I_P) * Q_P (33 bits: -(-2^31) fits); magnitudes
  // and their ORs for the three normalization groups.
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      c_x_q        <= i_p_i[31] ? -33'(i_p_i) : 33'(i_p_i);
      c_y_q        <= i_p_i[31] ? -33'(q_p_i) : 33'(q_p_i);
      c_or_q       <= mag32(i_p_i) | mag32(q_p_i);
      el_q[0]      <= i_e_i;
      el_q[1]      <= q_e_i;
      el_q[2]      <= i_l_i;
      el_q[3]      <= q_l_i;
      el_or_q      <= mag32(i_e_i) | mag32(q_e_i) | mag32(i_l_i) | mag32(q_l_i);
      // FLL order a, b, c, d = previous I, previous Q, present I, present Q.
      f_q[0]       <= prev_i_i;
      f_q[1]       <= prev_q_i;
      f_q[2]       <= i_p_i;
      f_q[3]       <= q_p_i;
      f_or_q       <= mag32(prev_i_i) | mag32(prev_q_i) | mag32(i_p_i) | mag32(q_p_i);
      fll_valid_q1 <= fll_valid_i;
      fll_fold_q1  <= fll_fold_i;
      dll_en_q1    <= dll_en_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // k = 1: leading-zero counts of the ORs give the block shifts.
  // ------------------------------------------------------------------------------------------
  acg_lzc #(
      .WIDTH(32)
  ) u_lzc_c (
      .in_i   (c_or_q),
      .cnt_o  (c_lzc),
      .empty_o(unused_lzc_empty[0])
  );

  acg_lzc #(
      .WIDTH(32)
  ) u_lzc_el (
      .in_i   (el_or_q),
      .cnt_o  (el_lzc),
      .empty_o(unused_lzc_empty[1])
  );

  acg_lzc #(
      .WIDTH(32)
  ) u_lzc_f (
      .in_i   (f_or_q),
      .cnt_o  (f_lzc),
      .empty_o(unused_lzc_empty[2])
  );

  always_ff @(posedge clk_i) begin
    if (vld_q[1]) begin
      c_sh_q  <= norm_shift(c_lzc, NORM_C);
      el_sh_q <= norm_shift(el_lzc, NORM_C);
      f_sh_q  <= norm_shift(f_lzc, NORM_F);
    end
  end

  // ------------------------------------------------------------------------------------------
  // k = 2: arithmetic right shifts (floor); every result fits its N-bit signed range.
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (vld_q[2]) begin
      cx_n_q <= IN_W'(c_x_q >>> c_sh_q);
      cy_n_q <= IN_W'(c_y_q >>> c_sh_q);
      for (int i = 0; i < 4; i++) begin
        el_n_q[i] <= IN_W'(el_q[i] >>> el_sh_q);
        f_n_q[i]  <= NORM_F'(f_q[i] >>> f_sh_q);
      end
      fll_valid_q3 <= fll_valid_q1;
      fll_fold_q3  <= fll_fold_q1;
      dll_en_q3    <= dll_en_q1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // k = 3: FLL products (11 x 11); k = 4: cross = a d - c b, dot = a c + b d, fold.
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (vld_q[3]) begin
      p_ad_q <= 22'(f_n_q[0] * f_n_q[3]);
      p_cb_q <= 22'(f_n_q[2] * f_n_q[1]);
      p_ac_q <= 22'(f_n_q[0] * f_n_q[2]);
      p_bd_q <= 22'(f_n_q[1] * f_n_q[3]);
    end
  end

  assign cross_p = 23'(p_ad_q) - 23'(p_cb_q);
  assign dot_p   = 23'(p_ac_q) + 23'(p_bd_q);

  always_ff @(posedge clk_i) begin
    if (vld_q[4]) begin
      if (fll_fold_q3 && dot_p[22]) begin
        cross_q <= -cross_p;
        dot_q   <= -dot_p;
      end else begin
        cross_q <= cross_p;
        dot_q   <= dot_p;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // CORDIC inputs, one per cycle: k = 3 early, 4 late, 5 Costas, 6 FLL (dot, cross).
  // ------------------------------------------------------------------------------------------
  always_comb begin
    cin_valid = 1'b0;
    cin_x     = '0;
    cin_y     = '0;
    cin_tag   = '0;
    if (vld_q[3]) begin
      cin_valid    = 1'b1;
      cin_x        = el_n_q[0];
      cin_y        = el_n_q[1];
      cin_tag.kind = CIN_EARLY;
    end else if (vld_q[4]) begin
      cin_valid    = 1'b1;
      cin_x        = el_n_q[2];
      cin_y        = el_n_q[3];
      cin_tag.kind = CIN_LATE;
      cin_tag.flag = dll_en_q3;
    end else if (vld_q[5]) begin
      cin_valid    = 1'b1;
      cin_x        = cx_n_q;
      cin_y        = cy_n_q;
      cin_tag.kind = CIN_COSTAS;
      cin_tag.zero = (cx_n_q == '0) && (cy_n_q == '0);
    end else if (vld_q[6]) begin
      cin_valid    = 1'b1;
      cin_x        = IN_W'(dot_q);
      cin_y        = IN_W'(cross_q);
      cin_tag.kind = CIN_FLL;
      cin_tag.zero = (dot_q == '0) && (cross_q == '0);
      cin_tag.flag = fll_valid_q3;
    end
  end

  acg_cordic_vec #(
      .IN_W (IN_W),
      .ITER (16),
      .PH_W (PH_W),
      .GUARD(2),
      .tag_t(cin_tag_t)
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cin_valid),
      .x_i    (cin_x),
      .y_i    (cin_y),
      .tag_i  (cin_tag),
      .valid_o(cout_valid),
      .mag_o  (cout_mag),
      .phase_o(cout_phase),
      .tag_o  (cout_tag)
  );

  // ------------------------------------------------------------------------------------------
  // CORDIC outputs: k = 20 mE, 21 mL (divider operands mE - mL and mE + mL registered, the
  // divider input at k = 22), 22 E_P, 23 E_F.
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (cout_valid) begin
      unique case (cout_tag.kind)
        CIN_COSTAS: e_p_q <= cout_tag.zero ? '0 : cout_phase;
        CIN_EARLY:  m_e_q <= cout_mag;
        CIN_LATE: begin
          div_num_q        <= DIV_W'(m_e_q) - DIV_W'(cout_mag);
          div_den_q        <= DIV_W'(m_e_q) + DIV_W'(cout_mag);
          div_tag_q.dll_en <= cout_tag.flag;
        end
        CIN_FLL: begin
          e_f_q       <= (cout_tag.zero || !cout_tag.flag) ? '0 : cout_phase;
          fll_valid_q <= cout_tag.flag;
        end
        default:    ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_valid_q <= 1'b0;
    end else begin
      div_valid_q <= cout_valid && (cout_tag.kind == CIN_LATE);
    end
  end

  // Starts are at least 8 cycles apart (valid_i at most once every 8 cycles): three iterative
  // units cover the 19-cycle latency.
  acg_div_iter #(
      .NUM_W(DIV_W),
      .DEN_W(DIV_W),
      .Q_W  (17),
      .FRAC (15),
      .II   (8),
      .tag_t(div_tag_t)
  ) u_div (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (div_valid_q),
      .num_i        (div_num_q),
      .den_i        (div_den_q),
      .tag_i        (div_tag_q),
      .valid_o      (dout_valid),
      .quo_o        (dout_quo),
      .sat_o        (unused_div_sat),
      .div_by_zero_o(dout_dz),
      .tag_o        (dout_tag)
  );

  assign e_p_o       = e_p_q;
  assign e_f_o       = e_f_q;
  assign fll_valid_o = fll_valid_q;
  assign d_valid_o   = dout_valid;
  // D is reported whatever DLL_EN; the code filter takes 0 instead of D without DLL_EN.
  assign d_o         = dout_dz ? '0 : dout_quo;
  assign d_loop_o    = dout_tag.dll_en ? d_o : '0;

  // Assertions
`ifndef SYNTHESIS
  logic [TRK_II-2:0] recent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_q <= '0;
    end else begin
      recent_q <= {recent_q[TRK_II-3:0], valid_i};
    end
  end

  a_issue_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> (recent_q == '0))
  else $error("acg_trk_disc: inputs closer than the initiation interval");

  a_cordic_one_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(vld_q[6:3]))
  else $error("acg_trk_disc: two messages compete for the CORDIC input");

  a_fold_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vld_q[5] |-> ((cross_q >= -23'sd2097152) && (cross_q <= 23'sd2097152)))
  else $error("acg_trk_disc: cross product outside +-2^21");

  // Cover points
  cp_cordic_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cin_valid && cin_tag.zero);

  cp_fll_fold :
  cover property (@(posedge clk_i) disable iff (!rst_ni) vld_q[4] && fll_fold_q3 && dot_p[22]);

  cp_dll_den_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dout_valid && dout_dz);
`endif

endmodule
