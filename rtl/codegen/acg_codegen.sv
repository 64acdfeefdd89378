// acg_codegen: lane code generator (doc/units/codegen.rst).
// Function: two context banks (acg_code_ctx: active and next) and the three-cycle replica
//   pipeline of lane stage 1. C0: code NCO of the word's context (boundary, advance, state
//   after the word). C1: window advance by c' chips (LFSR or memory reader), the chip of
//   each of the 16 delay-line positions at each sample, secondary chip and BOC(1,1)
//   subcarrier. C2: finger combiner (acg_code_comb). The two banks share one memory-code
//   RAM client port, the active bank first.
// Latency: a word entering with adv_i in cycle t leaves on rep_o with rep_valid_o in t + 3;
//   wb_code_o in that cycle holds the state after it (after r samples for a boundary word)
//   and keeps it until the next word leaves. No stall.
// Handshakes: nxt_valid_i presents a context; the generator takes it (registers it) in the
//   first cycle in which a bank is free and no other next context is held, and raises
//   nxt_ready_o when the context is prepared; nxt_ready_o stays high until swap_i. The
//   lane holds the context until nxt_ready_o, and nxt_valid_i is low in the cycle after
//   swap_i unless a new context is presented. swap_i only with nxt_ready_o; adv_i only
//   with an active context or with swap_i. The RAM client holds a request until granted.
module acg_codegen
  import acg_codegen_pkg::*;
#(
    parameter  acg_pkg::acg_cfg_t CFG      = acg_pkg::ACG_CFG_MAIN,
    parameter  type               state_t  = acg_pkg::acg_lane_state_t,
    parameter  type               cfg_t    = acg_pkg::acg_lane_cfg_t,
    parameter  type               finger_t = acg_pkg::acg_finger_t,
    parameter  type               wb_t     = acg_codegen_pkg::acg_cg_wb_t,
    localparam int unsigned       L        = CFG.lane_smp,
    localparam int unsigned       F        = CFG.num_fingers,
    localparam int unsigned       ADDR_W   = $clog2(CFG.code_slots * CFG.code_chips / MEM_WORD_W)
) (
    // Clock and reset
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Next context (from the lane's context assembly)
    input  logic                                           nxt_valid_i,
    output logic                                           nxt_ready_o,
    input  state_t                                         nxt_state_i,
    input  cfg_t                                           nxt_cfg_i,
    // Word stream (lockstep with the lane)
    input  logic                                           swap_i,
    input  logic                                           adv_i,
    // Replica output, 3 cycles after adv_i
    output logic                                           rep_valid_o,
    output logic signed [         F-1:0][L-1:0][REP_W-1:0] rep_o,
    output logic        [         L-1:0]                   mask_o,
    output logic                                           close_o,
    output logic        [    STEP_W-1:0]                   bpos_o,
    // End-of-slot state, with rep_valid_o
    output wb_t                                            wb_code_o,
    // Memory-code RAM client
    output logic                                           mem_req_o,
    output logic        [    ADDR_W-1:0]                   mem_addr_o,
    input  logic                                           mem_gnt_i,
    input  logic                                           mem_rvalid_i,
    input  logic        [MEM_WORD_W-1:0]                   mem_rdata_i
);

  import acg_pkg::*;

  if (!acg_pkg::cfg_ok(CFG) || (L > MAX_STEP)) begin : g_cfg_check
    $error("acg_codegen: invalid configuration");
  end
  if ((CFG.code_chips % MEM_WORD_W) != 0) begin : g_chips_check
    $error("acg_codegen: code_chips must be a multiple of 64");
  end

  localparam int unsigned CIW = CODE_IDX_W;
  localparam int unsigned SIW = SEC_IDX_W;
  localparam int unsigned EPW = EPCHIP_W;
  localparam int unsigned NW = NCO_W;
  localparam int unsigned OFS_W = 10;  // B >> 27: -224 .. 287
  localparam int unsigned JW = 6;  // window index arithmetic, signed

  typedef logic [STEP_W-1:0] step_t;

  // ------------------------------------------------------------------------------------------
  // Banks
  // ------------------------------------------------------------------------------------------
  acg_cg_bank_e [    1:0]                                 bank;
  logic         [    1:0]                                 take;
  logic         [    1:0]                                 swap_in;
  logic         [    1:0]                                 swap_out;
  logic         [    1:0]                                 c0_adv;
  logic         [    1:0]                                 c1_adv;
  logic         [    1:0][         L-1:0][    STEP_W-1:0] b_chip_adv;
  logic         [    1:0][         L-1:0][FRAC_TOP_W-1:0] b_frac_top;
  logic         [    1:0][         L-1:0]                 b_sec_chip;
  logic         [    1:0]                                 b_bnd;
  step_t        [    1:0]                                 b_m;
  step_t        [    1:0]                                 b_cadv;
  logic         [    1:0][        NW-1:0]                 b_cp_frac;
  logic         [    1:0][       CIW-1:0]                 b_cp_idx;
  logic         [    1:0][       SIW-1:0]                 b_sec_idx;
  logic         [    1:0][       EPW-1:0]                 b_ep_chip;
  logic         [    1:0][     WIN_W-1:0]                 b_win;
  logic         [    1:0][           1:0][    LFSR_W-1:0] b_lfsr_state;
  logic         [    1:0][           1:0][    LFSR_W-1:0] b_lfsr_cnt;
  logic         [    1:0][           2:0]                 b_spacing;
  logic         [    1:0]                                 b_boc_en;
  finger_t      [    1:0][         F-1:0]                 b_finger;
  logic         [    1:0]                                 b_cfg_err;
  logic         [    1:0]                                 b_mem_req;
  logic         [    1:0][    ADDR_W-1:0]                 b_mem_addr;
  logic         [    1:0]                                 b_mem_gnt;
  logic         [    1:0]                                 b_mem_rvalid;

  logic                                                   act_q;  // bank of the active context
  logic                                                   act_valid_q;
  logic                                                   rdy_idx;
  logic         [    1:0]                                 rdy;
  logic                                                   holding;  // a next context is held
  logic                                                   take_idx;
  logic                                                   take_ok;
  logic                                                   sel0;  // bank of the word in C0
  logic                                                   mem_pick;
  logic                                                   mem_rd_bank_q;

  // ------------------------------------------------------------------------------------------
  // Pipeline registers
  // ------------------------------------------------------------------------------------------
  logic                                                   c1_valid_q;
  logic                                                   c1_bank_q;
  logic         [  L-1:0][    STEP_W-1:0]                 c1_chip_adv_q;
  logic         [  L-1:0][FRAC_TOP_W-1:0]                 c1_frac_top_q;
  logic         [  L-1:0]                                 c1_sec_chip_q;
  logic                                                   c1_bnd_q;
  step_t                                                  c1_m_q;
  step_t                                                  c1_cadv_q;
  logic         [ NW-1:0]                                 c1_cp_frac_q;
  logic         [CIW-1:0]                                 c1_cp_idx_q;
  logic         [SIW-1:0]                                 c1_sec_idx_q;
  logic         [EPW-1:0]                                 c1_ep_chip_q;

  logic         [  L-1:0][   NUM_POS-1:0]                 c1_pos;  // r[k][n] at [n][k]
  logic         [  L-1:0][   NUM_POS-1:0]                 c1_half;  // h of position k at sample n
  logic         [  L-1:0]                                 c1_mask;

  logic                                                   c2_valid_q;
  logic                                                   c2_bank_q;
  logic         [  L-1:0][   NUM_POS-1:0]                 c2_pos_q;
  logic         [  L-1:0]                                 c2_mask_q;
  logic                                                   c2_bnd_q;
  step_t                                                  c2_m_q;
  logic         [ NW-1:0]                                 c2_cp_frac_q;
  logic         [CIW-1:0]                                 c2_cp_idx_q;
  logic         [SIW-1:0]                                 c2_sec_idx_q;
  logic         [EPW-1:0]                                 c2_ep_chip_q;
  logic signed  [  F-1:0][         L-1:0][     REP_W-1:0] c2_rep;
  wb_t                                                    c2_wb;

  logic                                                   out_valid_q;
  logic signed  [  F-1:0][         L-1:0][     REP_W-1:0] rep_q;
  logic         [  L-1:0]                                 mask_q;
  logic                                                   close_q;
  step_t                                                  bpos_q;
  wb_t                                                    wb_q;

  // ------------------------------------------------------------------------------------------
  // Bank control: take, ready, swap
  // ------------------------------------------------------------------------------------------
  for (genvar b = 0; b < 2; b++) begin : g_bank_state
    assign rdy[b] = (bank[b] == BANK_READY);
  end

  assign holding  = (bank[0] inside {BANK_PREP, BANK_FFWD, BANK_FILL, BANK_MFILL, BANK_READY}) ||
      (bank[1] inside {BANK_PREP, BANK_FFWD, BANK_FILL, BANK_MFILL, BANK_READY});
  assign take_idx = (bank[0] == BANK_FREE) ? 1'b0 : 1'b1;
  assign take_ok = nxt_valid_i && !holding && ((bank[0] == BANK_FREE) || (bank[1] == BANK_FREE));
  assign rdy_idx = rdy[1];
  assign nxt_ready_o = |rdy;
  assign sel0 = swap_i ? rdy_idx : act_q;

  for (genvar b = 0; b < 2; b++) begin : g_bank_ctl
    assign take[b]     = take_ok && (take_idx == 1'(b));
    assign swap_in[b]  = swap_i && rdy[b];
    assign swap_out[b] = swap_i && (bank[b] == BANK_ACTIVE);
    assign c0_adv[b]   = adv_i && (sel0 == 1'(b));
    assign c1_adv[b]   = c1_valid_q && (c1_bank_q == 1'(b));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_q       <= 1'b0;
      act_valid_q <= 1'b0;
    end else if (swap_i) begin
      act_q       <= rdy_idx;
      act_valid_q <= 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Memory-code RAM client: the active bank's reader first. A granted read returns its word
  // in the next cycle to the reader that was granted.
  // ------------------------------------------------------------------------------------------
  assign mem_pick   = b_mem_req[act_q] ? act_q : !act_q;
  assign mem_req_o  = |b_mem_req;
  assign mem_addr_o = b_mem_addr[mem_pick];

  for (genvar b = 0; b < 2; b++) begin : g_mem
    assign b_mem_gnt[b]    = mem_gnt_i && (mem_pick == 1'(b));
    assign b_mem_rvalid[b] = mem_rvalid_i && (mem_rd_bank_q == 1'(b));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_rd_bank_q <= 1'b0;
    end else if (mem_req_o && mem_gnt_i) begin
      mem_rd_bank_q <= mem_pick;
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_ctx
    acg_code_ctx #(
        .CFG     (CFG),
        .state_t (state_t),
        .cfg_t   (cfg_t),
        .finger_t(finger_t)
    ) u_ctx (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .take_i       (take[b]),
        .state_i      (nxt_state_i),
        .cfg_i        (nxt_cfg_i),
        .swap_in_i    (swap_in[b]),
        .swap_out_i   (swap_out[b]),
        .bank_o       (bank[b]),
        .c0_adv_i     (c0_adv[b]),
        .c0_chip_adv_o(b_chip_adv[b]),
        .c0_frac_top_o(b_frac_top[b]),
        .c0_sec_chip_o(b_sec_chip[b]),
        .c0_bnd_o     (b_bnd[b]),
        .c0_m_o       (b_m[b]),
        .c0_cadv_o    (b_cadv[b]),
        .c0_cp_frac_o (b_cp_frac[b]),
        .c0_cp_idx_o  (b_cp_idx[b]),
        .c0_sec_idx_o (b_sec_idx[b]),
        .c0_ep_chip_o (b_ep_chip[b]),
        .c1_adv_i     (c1_adv[b]),
        .c1_steps_i   (c1_cadv_q),
        .win_o        (b_win[b]),
        .lfsr_state_o (b_lfsr_state[b]),
        .lfsr_cnt_o   (b_lfsr_cnt[b]),
        .spacing_o    (b_spacing[b]),
        .boc_en_o     (b_boc_en[b]),
        .finger_o     (b_finger[b]),
        .cfg_err_o    (b_cfg_err[b]),
        .mem_req_o    (b_mem_req[b]),
        .mem_addr_o   (b_mem_addr[b]),
        .mem_gnt_i    (b_mem_gnt[b]),
        .mem_rvalid_i (b_mem_rvalid[b]),
        .mem_rdata_i  (mem_rdata_i)
    );
  end

  // ------------------------------------------------------------------------------------------
  // C0 -> C1: the C0 results of the word's bank (swap_i selects the next bank only at the
  // output of both banks' NCOs, so it is not on the adder path).
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= adv_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv_i) begin
      c1_bank_q     <= sel0;
      c1_chip_adv_q <= b_chip_adv[sel0];
      c1_frac_top_q <= b_frac_top[sel0];
      c1_sec_chip_q <= b_sec_chip[sel0];
      c1_bnd_q      <= b_bnd[sel0];
      c1_m_q        <= b_m[sel0];
      c1_cadv_q     <= b_cadv[sel0];
      c1_cp_frac_q  <= b_cp_frac[sel0];
      c1_cp_idx_q   <= b_cp_idx[sel0];
      c1_sec_idx_q  <= b_sec_idx[sel0];
      c1_ep_chip_q  <= b_ep_chip[sel0];
    end
  end

  // ------------------------------------------------------------------------------------------
  // C1: delay-line positions. B / 2^27 = frac[31:27] + (8 - k) * 2^(5 - SPACING);
  // o = B >>> 32 and h = B[31]; the chip is W[8 + c[n] + o].
  // ------------------------------------------------------------------------------------------
  logic [WIN_W-1:0] c1_win;
  logic [      2:0] c1_spacing;
  logic             c1_boc_en;

  assign c1_win     = b_win[c1_bank_q];
  assign c1_spacing = b_spacing[c1_bank_q];
  assign c1_boc_en  = b_boc_en[c1_bank_q];

  for (genvar k = 0; k < NUM_POS; k++) begin : g_pos
    logic signed [OFS_W-1:0] ofs;  // (8 - k) * 2^(5 - SPACING)

    assign ofs = OFS_W'(POS_PROMPT - k) <<< (3'(SPC_MAX + 1) - c1_spacing);

    for (genvar n = 0; n < L; n++) begin : g_smp
      logic signed [OFS_W-1:0] bsum;
      logic signed [   JW-1:0] widx;
      logic                    half;

      assign bsum = $signed({{(OFS_W - FRAC_TOP_W) {1'b0}}, c1_frac_top_q[n]}) + ofs;
      assign half = bsum[FRAC_TOP_W-1];
      assign c1_half[n][k] = half;
      assign widx = JW'(WIN_PROMPT) + $signed({2'b00, c1_chip_adv_q[n]}) + JW'(bsum >>> FRAC_TOP_W);
      assign c1_pos[n][k] = c1_win[widx[4:0]] ^ c1_sec_chip_q[n] ^ (c1_boc_en && half);

`ifndef SYNTHESIS
      a_win_index :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          c1_valid_q |-> ((widx >= JW'(1)) && (widx <= JW'(WIN_HEAD))))
      else $error("acg_codegen: window index outside 1 .. 24");
`endif
    end
  end

  // Samples before the boundary sample belong to the closing epoch.
  for (genvar n = 0; n < L; n++) begin : g_mask
    assign c1_mask[n] = (step_t'(n) < c1_m_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_valid_q <= 1'b0;
    end else begin
      c2_valid_q <= c1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c1_valid_q) begin
      c2_bank_q    <= c1_bank_q;
      c2_pos_q     <= c1_pos;
      c2_mask_q    <= c1_mask;
      c2_bnd_q     <= c1_bnd_q;
      c2_m_q       <= c1_m_q;
      c2_cp_frac_q <= c1_cp_frac_q;
      c2_cp_idx_q  <= c1_cp_idx_q;
      c2_sec_idx_q <= c1_sec_idx_q;
      c2_ep_chip_q <= c1_ep_chip_q;
    end
  end

  // ------------------------------------------------------------------------------------------
  // C2: finger combiner and end-of-word state. The bank's window and LFSR registers hold
  // the state after this word: its C1 advance was applied at the last edge, and the next
  // word's advance applies at the coming one.
  // ------------------------------------------------------------------------------------------
  acg_code_comb #(
      .CFG     (CFG),
      .finger_t(finger_t)
  ) u_comb (
      .pos_i   (c2_pos_q),
      .finger_i(b_finger[c2_bank_q]),
      .rep_o   (c2_rep)
  );

  always_comb begin
    c2_wb           = '0;
    c2_wb.cp_frac   = c2_cp_frac_q;
    c2_wb.cp_idx    = c2_cp_idx_q;
    c2_wb.sec_idx   = c2_sec_idx_q;
    c2_wb.ep_chip   = c2_ep_chip_q;
    c2_wb.chip_win  = b_win[c2_bank_q];
    c2_wb.lfsr1     = b_lfsr_state[c2_bank_q][0];
    c2_wb.lfsr2     = b_lfsr_state[c2_bank_q][1];
    c2_wb.lfsr1_cnt = b_lfsr_cnt[c2_bank_q][0];
    c2_wb.lfsr2_cnt = b_lfsr_cnt[c2_bank_q][1];
    c2_wb.cfg_err   = b_cfg_err[c2_bank_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= c2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c2_valid_q) begin
      rep_q   <= c2_rep;
      mask_q  <= c2_mask_q;
      close_q <= c2_bnd_q;
      bpos_q  <= c2_m_q;
      wb_q    <= c2_wb;
    end
  end

  assign rep_valid_o = out_valid_q;
  assign rep_o       = rep_q;
  assign mask_o      = mask_q;
  assign close_o     = close_q && out_valid_q;
  assign bpos_o      = bpos_q;
  assign wb_code_o   = wb_q;

  // Assertions
`ifndef SYNTHESIS
  a_swap_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) swap_i |-> nxt_ready_o)
  else $error("acg_codegen: swap_i without a next context taken and ready");

  a_adv_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adv_i |-> (swap_i || (act_valid_q && (bank[act_q] == BANK_ACTIVE))))
  else $error("acg_codegen: adv_i without an active context");

  a_one_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rdy[0] && rdy[1]))
  else $error("acg_codegen: two next contexts ready");

  a_one_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !((bank[0] == BANK_ACTIVE) && (bank[1] == BANK_ACTIVE)))
  else $error("acg_codegen: two active contexts");

  // Cover points
  for (genvar n = 0; n < L; n++) begin : g_cp_roll
    cp_epoch_rollover_pos :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        c1_valid_q && c1_bnd_q && (c1_m_q == step_t'(n + 1)));
  end

  for (genvar s = 0; s <= SPC_MAX; s++) begin : g_cp_spacing
    cp_spacing :
    cover property (@(posedge clk_i) disable iff (!rst_ni) c1_valid_q && (c1_spacing == 3'(s)));
  end

  logic cp_half_early;
  logic cp_half_late;
  always_comb begin
    cp_half_early = 1'b0;
    cp_half_late  = 1'b0;
    for (int n = 0; n < L; n++) begin
      cp_half_early |= |c1_half[n][POS_PROMPT-1:0];
      cp_half_late |= |c1_half[n][NUM_POS-1:POS_PROMPT+1];
    end
  end

  cp_boc_half_chip :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      c1_valid_q && c1_boc_en && cp_half_early && cp_half_late);

  a_mem_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_gnt_i |-> mem_req_o)
  else $error("acg_codegen: memory grant without a request");
`endif

endmodule
