// acg_code_nco: code NCO of one context and the generator's cycle C0 for its words.
// Function: A[n] = CP_FRAC + n * CODE_STEP (n = 1 .. L) from the step multiples; c[n],
//   the top fraction bits, the code-wrap flag and the secondary chip of every sample; the
//   boundary position r (first n with c[n] >= EPOCH_CHIPS - EP_CHIP), the advance c' and
//   the NCO state after the word (doc/formats.rst, Code NCO). The remaining chips to the
//   epoch end (REM) and to the code end (CODE_LEN - CP_IDX) are registers, so the compares
//   are on 4-bit values; the next indices are selected from candidates computed in
//   parallel with the phase adders.
// Latency: ld_i loads the state; prep_i (the next cycle) computes the step multiples and
//   the remainders; from the cycle after prep_i the C0 outputs are valid. adv_i moves the
//   state to the values after the word at the clock edge.
// Handshakes: none. The configuration inputs are stable from prep_i on.
module acg_code_nco
  import acg_codegen_pkg::*;
#(
    parameter  acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       L   = CFG.lane_smp,
    localparam int unsigned       CIW = acg_pkg::CODE_IDX_W,
    localparam int unsigned       SIW = acg_pkg::SEC_IDX_W,
    localparam int unsigned       EPW = acg_pkg::EPCHIP_W,
    localparam int unsigned       NW  = acg_pkg::NCO_W
) (
    // Clock and reset
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // State load
    input  logic                                  ld_i,
    input  logic [        NW-1:0]                 ld_cp_frac_i,
    input  logic [       CIW-1:0]                 ld_cp_idx_i,
    input  logic [       SIW-1:0]                 ld_sec_idx_i,
    input  logic [       EPW-1:0]                 ld_ep_chip_i,
    input  logic [        NW-1:0]                 ld_code_step_i,
    // Configuration
    input  logic [       CIW-1:0]                 code_len_i,
    input  logic [       EPW-1:0]                 epoch_chips_i,
    input  logic [       SIW-1:0]                 sec_len_i,
    input  logic [SEC_CODE_W-1:0]                 sec_code_i,
    input  logic                                  sec_en_i,
    // Preparation and advance
    input  logic                                  prep_i,
    input  logic                                  adv_i,
    // C0 results of the word at this context's present state
    output logic [         L-1:0][    STEP_W-1:0] chip_adv_o,      // c[n]
    output logic [         L-1:0][FRAC_TOP_W-1:0] frac_top_o,      // frac[n][31:27]
    output logic [         L-1:0]                 sec_chip_o,      // SEC_EN and SEC_CODE[s[n]]
    output logic                                  bnd_o,           // boundary word
    output logic [    STEP_W-1:0]                 m_o,             // r, or L without boundary
    output logic [    STEP_W-1:0]                 cadv_o,          // c'
    // State after the word
    output logic [        NW-1:0]                 nxt_cp_frac_o,
    output logic [       CIW-1:0]                 nxt_cp_idx_o,
    output logic [       SIW-1:0]                 nxt_sec_idx_o,
    output logic [       EPW-1:0]                 nxt_ep_chip_o,
    // Present chip index (read once at preparation)
    output logic [       CIW-1:0]                 cp_idx_o
);

  localparam int unsigned MW = NW + 3;  // n * CODE_STEP, n <= 8
  localparam int unsigned AW = NW + STEP_W;  // A[n]

  if (!acg_pkg::cfg_ok(CFG) || (L > MAX_STEP)) begin : g_cfg_check
    $error("acg_code_nco: invalid configuration");
  end

  typedef logic [STEP_W-1:0] step_t;

  logic  [ NW-1:0]             cp_frac_q;
  logic  [CIW-1:0]             cp_idx_q;
  logic  [SIW-1:0]             sec_idx_q;
  logic  [EPW-1:0]             ep_chip_q;
  logic  [EPW-1:0]             rem_q;  // EPOCH_CHIPS - EP_CHIP, 1 .. EPOCH_CHIPS
  logic  [CIW-1:0]             to_wrap_q;  // CODE_LEN - CP_IDX, 1 .. CODE_LEN
  logic  [    L:1][    MW-1:0] mul_q;  // n * CODE_STEP

  logic  [    L:1][    AW-1:0] acc;  // A[n]
  logic  [    L:0][STEP_W-1:0] cn;  // c[n], n = 0 .. L
  logic  [    L:1]             hit;  // c[n] reaches REM
  logic                        rem_near;
  logic                        wrap_near;
  logic                        wrap;
  step_t                       r_pos;
  logic  [SIW-1:0]             sec_inc;
  logic                        sec_cur;
  logic                        sec_nxt;
  logic  [    L:0][   CIW-1:0] idx_inc;  // CP_IDX + k
  logic  [    L:0][   CIW-1:0] idx_wrp;  // CP_IDX + k - CODE_LEN
  logic  [    L:0][   CIW-1:0] tw_dec;  // CODE_LEN - CP_IDX - k
  logic  [    L:0][   CIW-1:0] tw_wrp;  // 2 CODE_LEN - CP_IDX - k
  logic  [    L:0][   EPW-1:0] ep_inc;  // EP_CHIP + k
  logic  [    L:0][   EPW-1:0] rem_dec;  // REM - k
  logic  [ NW-1:0]             cp_frac_d;
  logic  [CIW-1:0]             cp_idx_d;
  logic  [CIW-1:0]             to_wrap_d;
  logic  [SIW-1:0]             sec_idx_d;
  logic  [EPW-1:0]             ep_chip_d;
  logic  [EPW-1:0]             rem_d;

  // ------------------------------------------------------------------------------------------
  // Phases of the word's samples
  // ------------------------------------------------------------------------------------------
  for (genvar n = 1; n <= L; n++) begin : g_phase
    assign acc[n] = AW'(cp_frac_q) + AW'(mul_q[n]);
    assign cn[n]  = acc[n][AW-1:NW];
  end
  assign cn[0]    = '0;

  // Boundary: c grows by at most one a sample, so c[r] = REM exactly.
  assign rem_near = (rem_q <= EPW'(L));
  for (genvar n = 1; n <= L; n++) begin : g_hit
    assign hit[n] = rem_near && (cn[n] >= step_t'(rem_q));
  end

  always_comb begin
    r_pos = step_t'(L);
    for (int n = L; n >= 1; n--) begin
      if (hit[n]) begin
        r_pos = step_t'(n);
      end
    end
  end

  assign bnd_o  = hit[L];
  assign m_o    = r_pos;
  assign cadv_o = hit[L] ? step_t'(rem_q) : cn[L];

  always_comb begin
    cp_frac_d = acc[L][NW-1:0];
    for (int n = 1; n <= L; n++) begin
      if (r_pos == step_t'(n)) begin
        cp_frac_d = acc[n][NW-1:0];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Per-sample outputs
  // ------------------------------------------------------------------------------------------
  assign wrap_near = (to_wrap_q <= CIW'(MAX_STEP));

  always_comb begin
    for (int n = 0; n < L; n++) begin
      chip_adv_o[n] = cn[n];
      frac_top_o[n] = (n == 0) ? cp_frac_q[NW-1-:FRAC_TOP_W] : acc[n][NW-1-:FRAC_TOP_W];
      // The prompt passes the code end when P + c[n] >= CODE_LEN.
      sec_chip_o[n] = (wrap_near && (cn[n] >= step_t'(to_wrap_q))) ? sec_nxt : sec_cur;
    end
  end

  // Secondary index after a code wrap: SEC_LEN code 0 means 128.
  assign sec_inc = (8'(sec_idx_q) + 8'd1 == ((sec_len_i == '0) ? 8'd128 : 8'(sec_len_i))) ?
      '0 : sec_idx_q + 1'b1;
  assign sec_cur = sec_en_i && sec_code_i[sec_idx_q];
  assign sec_nxt = sec_en_i && sec_code_i[sec_inc];

  // ------------------------------------------------------------------------------------------
  // State after the word
  // ------------------------------------------------------------------------------------------
  for (genvar k = 0; k <= L; k++) begin : g_cand
    assign idx_inc[k] = cp_idx_q + CIW'(k);
    assign idx_wrp[k] = idx_inc[k] - code_len_i;
    assign tw_dec[k]  = to_wrap_q - CIW'(k);
    assign tw_wrp[k]  = tw_dec[k] + code_len_i;
    assign ep_inc[k]  = ep_chip_q + EPW'(k);
    assign rem_dec[k] = rem_q - EPW'(k);
  end

  assign wrap = wrap_near && (cadv_o >= step_t'(to_wrap_q));

  always_comb begin
    cp_idx_d  = idx_inc[0];
    to_wrap_d = tw_dec[0];
    ep_chip_d = ep_inc[0];
    rem_d     = rem_dec[0];
    for (int k = 1; k <= L; k++) begin
      if (cadv_o == step_t'(k)) begin
        cp_idx_d  = wrap ? idx_wrp[k] : idx_inc[k];
        to_wrap_d = wrap ? tw_wrp[k] : tw_dec[k];
        ep_chip_d = ep_inc[k];
        rem_d     = rem_dec[k];
      end
    end
    if (hit[L]) begin
      ep_chip_d = '0;
      rem_d     = epoch_chips_i;
    end
  end

  assign sec_idx_d     = wrap ? sec_inc : sec_idx_q;

  assign nxt_cp_frac_o = cp_frac_d;
  assign nxt_cp_idx_o  = cp_idx_d;
  assign nxt_sec_idx_o = sec_idx_d;
  assign nxt_ep_chip_o = ep_chip_d;
  assign cp_idx_o      = cp_idx_q;

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (ld_i) begin
      cp_frac_q <= ld_cp_frac_i;
      cp_idx_q  <= ld_cp_idx_i;
      sec_idx_q <= ld_sec_idx_i;
      ep_chip_q <= ld_ep_chip_i;
      mul_q[1]  <= MW'(ld_code_step_i);
    end else if (prep_i) begin
      rem_q     <= epoch_chips_i - ep_chip_q;
      to_wrap_q <= code_len_i - cp_idx_q;
    end else if (adv_i) begin
      cp_frac_q <= cp_frac_d;
      cp_idx_q  <= cp_idx_d;
      sec_idx_q <= sec_idx_d;
      ep_chip_q <= ep_chip_d;
      rem_q     <= rem_d;
      to_wrap_q <= to_wrap_d;
    end
  end

  // Step multiples: powers of two by shift, the others by one add (3, 5, 6) or one
  // subtract (7) of two shifted copies.
  for (genvar n = 2; n <= L; n++) begin : g_mul
    logic [MW-1:0] mul_d;
    if ((n & (n - 1)) == 0) begin : g_pow2
      assign mul_d = mul_q[1] << $clog2(n);
    end else if (n == 7) begin : g_seven
      assign mul_d = (mul_q[1] << 3) - mul_q[1];
    end else begin : g_two_bits
      // n has two set bits: the highest and the lowest.
      localparam int unsigned HI = $clog2(n + 1) - 1;
      localparam int unsigned LO = $clog2(n - (1 << HI));
      assign mul_d = (mul_q[1] << HI) + (mul_q[1] << LO);
    end
    always_ff @(posedge clk_i) begin
      if (prep_i) begin
        mul_q[n] <= mul_d;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_rem_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adv_i |-> (rem_q != '0))
  else $error("acg_code_nco: EP_CHIP at or past EPOCH_CHIPS");

  // Cover points
  cp_code_wrap_in_word :
  cover property (@(posedge clk_i) disable iff (!rst_ni) adv_i && wrap && (cadv_o != '0));

  cp_sec_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      adv_i && wrap && (sec_inc == '0) && (sec_idx_q != '0));

  // c grows by at most one chip a sample, so a word has at most one boundary.
  for (genvar n = 1; n <= L; n++) begin : g_step_check
    a_sample_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        adv_i |-> ((cn[n] == cn[n-1]) || (cn[n] == cn[n-1] + 1'b1)))
    else $error("acg_code_nco: more than one chip a sample");
  end
`endif

endmodule
