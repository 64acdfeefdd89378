// acg_code_nco: cycle C0 of a lane code generator (code NCO of the word's context).
// Function: from the NCO registers of the word's context bank: A[n] = CP_FRAC + n *
//   CODE_STEP (n = 1 .. L) from the step multiples; c[n], the top fraction bits and the
//   secondary chip of every sample; the boundary position r (first n with c[n] >= EPOCH_CHIPS
//   - EP_CHIP), the advance c' and the NCO state after the word (doc/formats.rst, Code NCO).
//   The remaining chips to the epoch end (REM) and to the code end (CODE_LEN - CP_IDX) are
//   registers of the bank, so the compares are on 4-bit values; the next indices are
//   selected from candidates computed in parallel with the phase adders. One instance
//   serves both banks of a generator.
// Latency: combinational; the bank of the word loads the state after the word with adv_i.
// Handshakes: none (clk_i, rst_ni and adv_i serve the assertions and cover points only).
module acg_code_nco
  import acg_codegen_pkg::*;
#(
    parameter  acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       L   = CFG.lane_smp,
    localparam int unsigned       CIW = acg_pkg::CODE_IDX_W,
    localparam int unsigned       SIW = acg_pkg::SEC_IDX_W,
    localparam int unsigned       EPW = acg_pkg::EPCHIP_W,
    localparam int unsigned       NW  = acg_pkg::NCO_W,
    localparam int unsigned       MW  = NW + 3                  // n * CODE_STEP, n <= 8
) (
    // Clock and reset (assertions)
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // NCO registers of the word's context
    input  logic [        NW-1:0]                 cp_frac_i,
    input  logic [       CIW-1:0]                 cp_idx_i,
    input  logic [       SIW-1:0]                 sec_idx_i,
    input  logic [       EPW-1:0]                 ep_chip_i,
    input  logic [       EPW-1:0]                 rem_i,          // EPOCH_CHIPS - EP_CHIP
    input  logic [       CIW-1:0]                 to_wrap_i,      // CODE_LEN - CP_IDX
    input  logic [           L:1][        MW-1:0] mul_i,          // n * CODE_STEP
    // Configuration of the word's context
    input  logic [       CIW-1:0]                 code_len_i,
    input  logic [       EPW-1:0]                 epoch_chips_i,
    input  logic [       SIW-1:0]                 sec_len_i,
    input  logic [SEC_CODE_W-1:0]                 sec_code_i,
    input  logic                                  sec_en_i,
    // A word enters C0 (assertions)
    input  logic                                  adv_i,
    // C0 results of the word
    output logic [         L-1:0][    STEP_W-1:0] chip_adv_o,     // c[n]
    output logic [         L-1:0][FRAC_TOP_W-1:0] frac_top_o,     // frac[n][31:27]
    output logic [         L-1:0]                 sec_chip_o,     // SEC_EN and SEC_CODE[s[n]]
    output logic                                  bnd_o,          // boundary word
    output logic [    STEP_W-1:0]                 m_o,            // r, or L without boundary
    output logic [    STEP_W-1:0]                 cadv_o,         // c'
    // NCO registers after the word
    output logic [        NW-1:0]                 nxt_cp_frac_o,
    output logic [       CIW-1:0]                 nxt_cp_idx_o,
    output logic [       SIW-1:0]                 nxt_sec_idx_o,
    output logic [       EPW-1:0]                 nxt_ep_chip_o,
    output logic [       EPW-1:0]                 nxt_rem_o,
    output logic [       CIW-1:0]                 nxt_to_wrap_o
);

  localparam int unsigned AW = NW + STEP_W;  // A[n]
  localparam int unsigned IW = $clog2(L);  // k - TO_WRAP after a wrap, 0 .. L - 1

  if (!acg_pkg::cfg_ok(CFG) || (L > MAX_STEP)) begin : g_cfg_check
    $error("acg_code_nco: invalid configuration");
  end

  typedef logic [STEP_W-1:0] step_t;

  logic  [ NW-1:0]             cp_frac_q;
  logic  [CIW-1:0]             cp_idx_q;
  logic  [SIW-1:0]             sec_idx_q;
  logic  [EPW-1:0]             ep_chip_q;
  logic  [EPW-1:0]             rem_q;
  logic  [CIW-1:0]             to_wrap_q;
  logic  [    L:1][    MW-1:0] mul_q;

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
  logic  [    L:0][   CIW-1:0] idx_wrp;  // CP_IDX + k - CODE_LEN = k - TO_WRAP (0 .. L - 1)
  logic  [  L-1:0][   CIW-1:0] len_dec;  // CODE_LEN - j, j = 0 .. L - 1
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
  for (genvar j = 0; j < L; j++) begin : g_len_dec
    assign len_dec[j] = code_len_i - CIW'(j);
  end

  // With a wrap TO_WRAP <= k, so the index after it is the small k - TO_WRAP (computed
  // modulo L) and the chips to the next wrap CODE_LEN - (k - TO_WRAP): no adder of two
  // register values.
  for (genvar k = 0; k <= L; k++) begin : g_cand
    logic [IW-1:0] wrp_idx;  // k - TO_WRAP, modulo L

    assign wrp_idx    = IW'(k) - IW'(to_wrap_q);
    assign idx_inc[k] = cp_idx_q + CIW'(k);
    assign idx_wrp[k] = CIW'(wrp_idx);
    assign tw_dec[k]  = to_wrap_q - CIW'(k);
    assign tw_wrp[k]  = len_dec[wrp_idx];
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
  assign nxt_rem_o     = rem_d;
  assign nxt_to_wrap_o = to_wrap_d;

  // The register names of the bank, for the expressions above.
  assign cp_frac_q     = cp_frac_i;
  assign cp_idx_q      = cp_idx_i;
  assign sec_idx_q     = sec_idx_i;
  assign ep_chip_q     = ep_chip_i;
  assign rem_q         = rem_i;
  assign to_wrap_q     = to_wrap_i;
  assign mul_q         = mul_i;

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
